Trap taking and resume
======================

nvp_trap keeps the horizon and the commit order, and decides when the unit
stops. Its commit side (nvp_trap_commit) holds one cleared mask per window
slot, and its control side (nvp_trap_ctrl) watches the horizon, the host
requests and the issue state, fixes the trap point, squashes everything from
that point on and writes the trap record. The rules it follows are in the
interface specification, section "Traps". This page says how the units carry
them out.

States
------

nvp_trap_ctrl has four states.

=========== ====================================================================
State       Meaning
=========== ====================================================================
Run         Normal operation, idle included
Entry       A cause has been detected and the trap point is being fixed
Stopped     Trapped (cause 1 to 4) or halted (cause 5), waiting for CTRL.RESUME
Abort       One cycle in which the command FIFO, the results and the loop
            state are thrown away
=========== ====================================================================

In Run we look every cycle for a fault at the horizon (the horizon slot has a
fault report and every lower group of it has cleared), for a sampled
``irq_req_i``, and for the HALT and ABORT pulses from the APB registers. Any of
them moves us to Entry in the next cycle, and ``freeze_o`` rises in the
detection cycle itself, so nvp_loop dispatches nothing more and nvp_issue
raises no new request for an instruction that can trap.

Entry
-----

The trap point is found from state that we already keep. For a fault it is
known at once. For an interrupt, halt or abort we look at the horizon
instruction H. nvp_issue exports the issued group count of every window slot
(``next_o``), and the commit side has H's cleared mask, so H's issued groups
have all cleared when every group below its count is marked. A request that
already holds some of its register file grants must still be allowed to
finish, since the collector has opened an entry for it, so nvp_vrf exports
``rd_started_o`` and we only decide while H has no started request. If a
fault turns up among those groups it wins. If H has issued every group it
clears, the horizon moves on, and we look again. With no uncleared
instruction left, the trap point is the window's tail tag, the next
instruction to dispatch.

A VMVS is the one horizon instruction that cannot fault. It is stopped at
element 0 whatever it has issued, so that the resume runs it whole, and we
fix the point at it as soon as it is the horizon, without waiting for its
issued groups. nvp_perm reads the element of a VMVS only after all the permute
work queued ahead of it, so behind a VREDMAX of eight groups the first clear
can come more than 20 cycles after detection. Once the element is read, nvp_perm
clears the remaining groups, issued or not, and the VMVS would then commit
past a point fixed at it. From the first entry cycle until the squash,
nvp_trap_ctrl therefore raises ``vmvs_hold_o`` for every VMVS slot, and
nvp_trap_commit ignores the clears of those slots. The search stops at the
first VMVS it meets, so every VMVS still uncleared during the entry is the
trap point or younger and is squashed anyway. The hold is made of the entry
state and the VMVS flag of each slot, both flops, because the path from the
clear ports to the registered horizon is the longest one in nvp_trap.

Once the point is fixed, ``hold_o`` stops every new read request, and we wait
until every older instruction has committed (the commit head equals the trap
tag) and no request is half granted. Older instructions are cleared, so they
commit at one per cycle and this takes at most 16 cycles. In the cycle after
that we raise ``squash_o`` for exactly one cycle with the trap tag, the trap
group and the lanes to keep, and write the record. The assertion
``EntryBounded`` checks that this happens within 31 cycles of detection, so
STATUS changes within 32, and ``PointNeverCommits`` checks that the
instruction at a fixed point does not commit before its squash.

The squash
----------

Every unit reacts to the single squash cycle with ``nvp_squash_mask``. Older
instructions keep everything, the trapping instruction keeps its groups below
the trap group and the kept lanes of that group, and the rest is dropped.

================== =============================================================
Unit               What the squash does
================== =============================================================
nvp_trap_commit    Cuts the window back to the trap tag. Everything older has
                   committed, so the window is empty and the horizon is
                   invalid, which lets the kept lanes write
nvp_issue          Cuts its window back to the trap tag. Entries of older
                   instructions that have not finished stay and leave as usual.
                   Squashed slots left in the unit queues are popped without a
                   request
nvp_vrf            Marks squashed collector entries, which then leave unseen.
                   No request is half granted in the squash cycle
nvp_mac            Holds its stages up to M2 for the cycle and cuts them in
                   place. AC and RS only hold groups past the horizon
nvp_lsu            Holds its pipeline for the cycle and cuts the address and
                   check stages, the store buffer (whose tail moves back) and
                   the return slots. A squashed load whose words are already in
                   the bank queues still reads them, and its slot then retires
                   without a write
nvp_loop           Drops the dispatch stage and the effect records and reloads
                   the run-ahead state from the committed copies
nvp_cmdq           Sets the FIFO fetch pointer back to the commit pointer and
                   frees the result slots of squashed instructions
================== =============================================================

A load or store whose group fails its check sends the lanes below the failing
lane on with the group's tag. They wait behind the horizon like any other
uncleared group, and they land once the squash has emptied the window.

Outputs from flops
------------------

Every unit that writes reads the horizon, and the freeze, the commit and the
squash go to nvp_issue, nvp_loop and nvp_lsu, from where some paths come back
through the arbiters of nvp_vrf in the same cycle. Every step from one unit
into another is charged the wire allowance ("Nyssa-VPU architecture", section
"Timing between units"), so these outputs leave nvp_trap from flops.

nvp_trap_commit works out the horizon, the commit and the fault check of the
horizon for the window as it will be after the cycle, with this cycle's
commit, clears, dispatch and squash applied, and registers them. The values
are exactly those that the search over the registered window would give in
the next cycle, so no cycle is added. The fault check is the detection of
Run, a fault report at the horizon with every group below the faulting one
cleared. For it nvp_trap_ctrl hands over its fault reports as they stand after
this cycle's clears, and a dispatch starts its slot without a report.

The dispatch handshake settles late in the cycle. The search for the oldest
slot that is live and not fully cleared therefore leaves out the dispatch
slot, and the slot is weighed afterwards as one more candidate, once without
and once with the dispatch. The handshake picks one of the two results just
before the flops.

The squash comes one cycle after its condition, from a flop that is set in the
cycle in which the head reaches the trap point with no read request half
granted. Taken in the same cycle, ``rd_started_o`` of nvp_vrf would run
through the squash into the operand ready of nvp_lsu and back into the read
arbiter of nvp_vrf. ``hold_o`` is already high in the cycle of the condition,
so no request without a grant is offered then and nothing starts, and the
condition still holds in the squash cycle.

=============== ================================================================
Output          Driven by
=============== ================================================================
``horizon_o``   Flops of nvp_trap_commit, set from the next window
``commit_o``    The commit flag of nvp_trap_commit, set from the next window,
                and the head
``freeze_o``    The state, the sampled interrupt, the registered fault check
                and the HALT and ABORT pulses, which come from flops of
                nvp_cmdq
``hold_o``      The state and the found flag
``squash_o``    The squash flag and the trap point of nvp_trap_ctrl
=============== ================================================================

Stopped and quiescent
---------------------

While stopped, ``freeze_o`` stays high, so nothing is fetched or dispatched.
Work older than the trap point keeps landing. STATUS.QUIESCENT comes from
nvp_top's ``quiescent``: the LSU is quiet, the MAC, binary32, rotator and
permute units are idle, the issue window is empty, which it becomes as the
older instructions report done, and no register write waits in the bank
registers of nvp_vrf. A unit reports done one cycle after its last write
grant, when that write is still in the bank registers, and the window lets
the instruction go at the end of that cycle. The term of nvp_vrf keeps
QUIESCENT low even if a unit reported done in the grant cycle itself.

Resume
------

A RESUME pulse while stopped sets a pending flag, and the resume takes effect
in the first cycle in which the flag is set and ``quiescent_i`` is high. That
cycle raises ``resume_o``. nvp_issue empties its window and sets every ready
bit, and nvp_loop reloads the run-ahead state from the committed copies, which
already hold any MODE written while stopped, and marks its next dispatch as the
resumed one. That dispatch carries ``disp.resume`` with the record's element
and taken flags. When the record holds a saved element operand, nvp_loop also
turns the instruction's SRC 2 into SRC 1 with the saved value as S0, so the
unit computes the same thing without reading the register again. Post-modify
still follows the stage's original source.

The resumed instruction starts at the group of its element. nvp_issue sets the
issued count to that group and masks the lanes below the element in the first
group, and nvp_trap_commit counts the lower groups as cleared. The LSU finds
the group base by stepping from X once per skipped group in the address stage,
which costs one cycle per group and works for circular buffers too. It also
drops a watchpoint hit at the resume element when ``suppress_watch`` is set.

MODE.VL may have been lowered while stopped so that the element is at or above
the new VL. The instruction then runs no element, and nvp_loop dispatches it
with floor(VL/8) groups, which is never above the element's group. nvp_issue
marks it done at dispatch, nvp_trap_commit enters it fully cleared, and no
unit sees it. Its post-modify and loop effects still take effect at commit.
Take a VST resumed at element 42 after MODE was written with VL 41. With
ceil(41/8) = 6 groups, group 5 would issue with lanes 0 and 1 cut by the
resume mask and lanes 1 to 7 by the last-group mask, so it would carry no
lane. With 5 groups nothing issues.

We remember the resumed instruction's tag from its dispatch until it commits.
If the unit traps again at that instruction, the record keeps the saved operand,
and keeps the taken flags when the element is the same.

Abort
-----

An ABORT while running is an entry like a halt. At its end we go to Abort
instead of Stopped, which empties the command FIFO, drops every result,
clears the committed loop state and forgets the resumed instruction.
``cmd_hold_o`` keeps ``cmd_ready_o`` low from the request until then. An
ABORT while stopped goes to Abort directly.

Unlike a resume, an abort does not wait for QUIESCENT, so we go back to Run
while older work and the kept lanes of T may still be landing. Three things
would go wrong if dispatch went on at once. The squash leaves the destination
ready bits of squashed groups that had issued clear, and only a resume sets
them again. Squashed slots may still wait in a unit queue of nvp_issue behind
an older instruction, and a new instruction in such a slot would be offered a
second time. The next dispatch also takes T's tag again, so a done report or
a second squash meant for T's kept lanes would hit the new instruction.

So the Abort cycle sets ``drain_o``, which nvp_top adds to the freeze of
nvp_loop and nvp_issue. Commands are accepted again as usual, but nothing is
dispatched. In the first Run cycle with ``quiescent_i`` high we raise
``restart_o`` for one cycle and clear ``drain_o``. nvp_top feeds
``restart_o`` to nvp_issue's ``resume_i``, so the empty window starts afresh,
with every unit queue emptied and every ready bit set. A resume also ends the
drain. Entry can start during the drain like from any Run cycle. Its trap
point is then the window tail, which is T's tag, so a squash at a point past
the tail carries group 7 and all lanes kept, and T's kept lanes survive it.

A worked example
----------------

The smoke test in ``dv/unit/trap_top`` runs this program with VL 64 and the
words at 0x1000 holding 100 to 163. Protection region 0 covers the single word
0x1050 (element 20) and denies loads.

.. code-block:: text

   slot 0  SETA  a0, 0x1000
   slot 1  VLD   v1, a0
   slot 2  SETA  a1, 0x2000
   slot 3  VST   v1, a1
   slot 4  RET   0x55

Groups 0 and 1 of the VLD pass their checks and clear. Group 2 fails in lane 4
with the region detail, so the LSU reports the fault and sends lanes 0 to 3 on,
where they wait behind the horizon. The VLD is the horizon, so the fault is
detected at once. Dispatch stops, and the SETA of a1 and the VST, which may
already sit in the window, never get past the horizon. SETA a0 has committed,
so the squash comes in the second cycle after the detection, with tag VLD,
group 2 and keep 0x0F. The VST's groups and the RET's result slot are dropped,
the FIFO fetch pointer goes back to slot 1, and the lanes 16 to 19 of v1 are
written. TRAP_CAUSE reads 0x1431 (cause 1, detail 3, element 20), TRAP_POS
reads 0x100 (slot 1, no loop) and A0 reads 0x1000 while A1 still reads 0.

The handler disables region 0 and writes RESUME. Once QUIESCENT is high, fetch
restarts at slot 1 and the VLD dispatches with resume element 20. Its first
issued group is group 2 with lanes 4 to 7, so elements 0 to 19 are not loaded
again. The SETA, VST and RET then run as before, the words at 0x2000 end up as
100 to 163, and the result port gives 0x55 once.

Verification
------------

``make unit-trap`` runs nvp_trap with the APB registers of nvp_cmdq against a
testbench that plays the issue stage and the units. It keeps a window of
random instructions with planned protection, watchpoint and binary32 faults,
issues their groups in order and clears them a few cycles later, raises
interrupts, halts and aborts at random, and resumes after a random wait for
QUIESCENT. Some of the instructions are VMVS, which clear on the permute port
from the top group down, 1 to 30 cycles after their first group has issued.
A model written from the specification picks the trap point at every squash,
and the testbench checks the squash fields, the record, the taken flags, the
saved operand, the status bits and the entry bound. After
an abort it raises QUIESCENT 1 to 12 cycles later and checks ``drain_o``
every cycle and ``restart_o`` at every edge. The run fails unless it sees a
restart and an entry during a drain. Directed
cases cover a fault winning over an interrupt, the watchpoint after a fixed
protection fault trapping once through an interrupt at the same element, a
halt and an interrupt together, HALT while trapped, irq held high at resume, a
resume waiting for QUIESCENT, abort from halted and from running, reset in
the middle of an entry and of a pending resume with an APB access in the first
cycle after reset, and a VMVS behind eight groups of a cleared reduction. Its
element is read 24 cycles after its first group, and an interrupt, a halt and
an abort are each swept over 40 start cycles of the program. Each sweep must
stop at least once at the VMVS with an issued group still waiting.

``make unit-trap_top`` is the smoke test above, followed by an interrupt and a
halt in a loop of copies, a load faulting in the last pass of a loop with the
next outermost loop waiting behind it, an interrupt behind four 64-word stores
to one bank, an interrupt while the issue window holds a slow load and 15 adds
that have all committed, an interrupt swept over a VMVS that waits behind a
VREDMAX, and an abort of a long loop, with the records and the final TCM
checked against hand-worked values. The VMVS sweep offers SETVL 64, VREDMAX
v15, v29, SETA, VMVS v6 element 2 and twelve NOPs back to back and raises
``irq_req_i`` in each of the first 40 cycles in turn. Every run must raise
``irq_o`` within 32 cycles of detection, return the element exactly once and
leave the maximum of v29 in v15. In one run by hand on an earlier tree, with
the LSU's issue credits switched off, the slow-store case made
``EntryBounded`` fire.

The assertion ``FaultHereMatches`` compares the registered fault check with
the horizon and the stored fault reports in every simulation. The formal
harness checks the registered commit and fault check against the window
(``InvariantTrapRegistered``) and the squash against its condition
(``InvariantTrapSquash``), beside ``HorizonMatches`` for the horizon itself.

The top-level harness takes traps as a driver would and checks every trap
point against the model. Those cases are listed in "Test plan", section
"Traps".

Limitations
-----------

- The entry bound relies on every unit that clears at group grain clearing
  an issued group within a few cycles. The LSU does so through its issue
  credits (see "Load-store unit and TCM") and nvp_fma at its rounding stage,
  which its groups reach in time only because the register file serves
  binary32 writes ahead of older ones (see the vrf notes, "Writes"). nvp_perm
  can hold the clear of a VMVS for more than 20 cycles, which is why
  the search never waits for a VMVS. A new unit that clears later will make
  ``EntryBounded`` fire.
- Squashed loads already in the bank queues still read the TCM. The data is
  dropped, but the reads delay QUIESCENT by up to one bank queue.
