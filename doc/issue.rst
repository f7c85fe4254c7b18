Issue and commit (nvp_issue, nvp_trap)
======================================

nvp_issue keeps every instruction between dispatch and release in a window of
16 entries, in program order. Each instruction gets the tag {phase, slot} of
the entry it takes, and the tags of live entries are ordered by
``nvp_older``. Every functional unit has a queue of its own window slots, and
the head of that queue is offered to nvp_vrf one element group at a time as
soon as the scoreboard allows that group. nvp_trap keeps a cleared mask per
tag, the commit horizon and the in-order commit.

======================== ==========================================================
File                     Contents
======================== ==========================================================
nvp_issue.sv             Window, dispatch, group requests, release
nvp_issue_queue.sv       Slots of one unit in program order
nvp_issue_scoreboard.sv  One ready bit per register and group
nvp_trap_commit.sv       Cleared masks, horizon and commit
nvp_trap.sv              Commit side and trap control (see "Trap taking and resume")
======================== ==========================================================

Dispatch and release
--------------------

An instruction is taken when ``disp_valid_i`` and ``disp_ready_o`` are both
high. ``disp_ready_o`` is low when the window holds 16 entries and during a
squash. A SYNC waits until the window is empty and ``lsu_quiet_i`` is high. In
the handshake cycle ``dispatched_o`` carries the tag, the group count and
``may_trap``, which is set for loads and stores and for binary32 instructions
whose mode has ``trap_ovf`` or ``trap_inv`` set.

An instruction with no group to issue is done at dispatch and never reaches a
unit. That is every control instruction, and a resumed instruction whose
resume element is at or above VL (see "Trap taking and resume", section
"Resume"). Others go to the unit port of ``uop.unit`` (MAC, FMA, ROT, PERM,
LSU) and are done when ``done_i`` reports their tag. Entries are
released from the oldest end once they have both committed and reported done.
Every entry that qualifies at the end of a cycle is released at that edge, so
the window holds exactly the instructions from the oldest one that is not yet
committed and done up to the youngest. ``busy_o`` is high while the window is
not empty.

Scoreboard rules
----------------

The scoreboard has one ready bit per register and group, all set at reset. A
group g of an instruction issues (its request is valid on ``rdreq_o``) only
when all of the following hold:

1. Every older instruction in the window has issued group g or has fewer than
   g+1 groups.
2. The ready bits of group g of every source register (``rd_vs1``,
   ``rd_vs2``, ``rd_vs3``) and destination (VD when ``wr_vd``, VD+1 mod 32 when
   ``wr_vd1``) are set.
3. A ready bit set by ``wrdone_i`` counts from the cycle after the write, so a
   read of that word is granted one cycle after the write reaches the bank at
   the earliest. nvp_vrf reports a write on ``wrdone_i`` in the cycle it
   reaches the bank, which is one cycle after its grant (see "Register file",
   section "Timing").

The destination bits of the group are cleared in the cycle ``rd_issued_i``
pulses, and a write sets its bit again in the cycle it reaches the bank.

The element operand (SRC 2) is read with the first group the instruction
issues. It comes from register ``VS2 + ADDR[7:6]``, group ``ADDR[5:3]``,
lane ``ADDR[2:0]``. Rules 1 and 2 apply to that group as well: every older
instruction must have issued the group index and its ready bit must be set. We
also count an instruction that has not read its element yet as pending at the
element group, so a younger writer of that group waits for the read. An
instruction that starts at group 0 already orders younger ones behind it, so
the rule only matters for an instruction resumed above group 0.

For example, take VLD v4 with VL 64 followed by VMAC with its scalar taken from
v4 element 21 (group 2, lane 5) and VL 8. The VMAC issues its only group once
the load has issued group 2 and the write of v4 group 2 has reached the bank.
A younger VADD that writes v4 with VL 24 can issue group 0 only after the VMAC
has issued, and so it cannot overwrite group 2 before the VMAC has read it.

Group requests
--------------

``rdreq_o[f]`` shows the oldest instruction of unit f that still has groups to
issue, with the group it is at. The request holds unchanged until
``rd_issued_i[f]``, and the next group (or the next instruction of the unit) is
shown in the following cycle, so a unit gets one group per cycle when nothing
stalls it. ``grp.first`` is set on the first group, ``grp.last`` on the last,
and ``grp.mask`` is all ones except on the last group, where it is
``last_mask``. The element fields are valid only with ``elem_en``, which is set
on the first group only.

``grp.disp`` carries only the fields of the dispatch record that the unit of
the port reads, and every other field is 0. The window keeps the whole record,
but sending all of it to all five ports would cost more than the rest of the
unit. The fields are chosen by ``nvp_unit_view`` in nvp_pkg, which nvp_vrf uses
as well. Every port carries ``uop.unit``, ``uop.func``, ``uop.vd``,
``uop.src``, ``uop.q15``, ``uop.scalar0`` and ``uop.wr_vd``, and in addition:

===== ==============================================================================
Port  Further fields
===== ==============================================================================
MAC   ``uop.acc``, ``uop.rnd_en``, ``uop.rnd``, ``uop.sat_en``, ``uop.sat``,
      ``uop.shift``, ``uop.wb``, ``mode``, and the element address (``uop.rd_elem``,
      ``uop.vs2``, ``addr[7:0]``)
FMA   ``uop.rnd_en``, ``uop.rnd``, ``mode``, ``resume`` and the element address
ROT   ``uop.log2n``, ``uop.wr_vd1``
PERM  ``uop.imm``, ``uop.sat_en``, ``uop.sat``, ``uop.wr_vd1``, ``mode``,
      ``groups``, ``last_mask``
LSU   ``uop.amode``, ``uop.circ``, ``addr``, ``base``, ``length``, ``resume``
===== ==============================================================================

A unit that starts to read another field needs it added to ``nvp_unit_view``
first, or it reads 0.

The decoder gives VS3 reads to MAC, FMA and rotator instructions only, element
operands to MAC and FMA only, and a second destination (VD+1) to the rotator
and the permute unit only. nvp_issue relies on this and leaves the other ready
bit checks and clears out, and assertions at dispatch check it.

Horizon and commit
------------------

nvp_trap sets the cleared mask of a new tag to all ones unless ``may_trap`` is
set, in which case only the bits at and above the group count are set. Each
``clear_i`` port sets one bit per cycle. A clear with ``fault`` set does not set
the bit, so the instruction stays at the horizon, where nvp_trap_ctrl takes the
trap (see "Trap taking and resume").

The horizon (``horizon_o``) is the oldest live tag whose mask is not all ones,
with that mask. ``horizon_o.valid`` is low when no live tag has a bit clear.
The oldest live tag commits when its mask is all ones, at most one per cycle,
with a pulse on ``commit_o.valid``. A dispatch and a commit can take place in
the same cycle. ``busy_o`` is high while any tag is live.

Squash and resume
-----------------

During a trap entry ``freeze_i`` withdraws the request of every instruction
that can trap, even one that already holds some of its grants
(``rd_started_i``). No further group of an uncleared instruction issues from
the detection cycle on, as the specification requires ("Traps", "Interrupt
rule"). nvp_vrf drops the grants of a withdrawn request, ``rd_started_i``
falls one cycle later, and nvp_trap then finds the trap point from the groups
that have issued. ``hold_i`` then stops every new request, while a request of
another instruction that already holds some grants may finish, because its
collector entry waits for it. Such an instruction has cleared, so the rule does
not stop it.

An instruction that can trap loses that mark when it commits. This matters only
for a VMVS, which clears groups it has not read yet and can commit with reads
still to issue. Those reads must go ahead while the unit is trapped, or
STATUS.QUIESCENT would never rise. A squash cuts the window back
to the trapping instruction, and squashed slots left in the unit queues are
popped without a request. ``resume_i`` empties the window and every unit queue
and sets every ready bit. nvp_top also drives it with nvp_trap's
``restart_o``, which ends the drain after an abort once the unit is quiescent
(see "Trap taking and resume", section "Abort"). Until then ``freeze_i`` is
held high, so no squashed slot or tag is taken again while its old work is still around. A
resumed instruction starts at the group of its resume element with the lanes
below it masked. Tags continue from the last one dispatched.

Element numbers always have eight lanes to a group, as in the specification,
nvp_loop and nvp_trap, even when the ``Lanes`` parameter is smaller (the
formal harness runs nvp_issue at two lanes). An element operand at ADDR 9 is
group 1, lane 1, and a resume at element 9 starts at group 1 with lane 0
masked.

Assertions
----------

=========================== ===========================================================
Assertion                   Meaning
=========================== ===========================================================
``GroupOrder``              At issue of group g, no older live entry still has group g
``ElementGroupOrder``       The same for the element group, including older element
                            reads not yet done
``SourceReady``,            At issue, the ready bits of the sources, the element and
``ElementReady``,           the destinations are set
``DestReady``,
``SecondDestReady``
``RequestStable``           A valid request holds until ``rd_issued_i``, unless a
                            trap entry withdraws it
``StartedKept``             A request with grants stays valid, except at a squash or
                            while ``freeze_i`` is high
``ThirdSourceUnit``,        At dispatch, VS3 reads, element reads and a second
``ElementUnit``,            destination belong to units that have them
``PairWriteUnit``
``IssueOnRequest``          No ``rd_issued_i`` without a valid request
``WindowNoOverflow``,       The window never holds more than 16 entries and dispatch
``DispatchIntoFreeSlot``    only takes a free slot
``SyncOnEmptyWindow``       SYNC dispatches only into an empty window with
                            ``lsu_quiet_i``
``DoneOnce``,               ``done_i`` for a live tag only once, and only after every
``DoneAfterIssue``          group has issued. A done for a tag that the squash cut
                            from the window is ignored
``CommitInOrder``           ``commit_i`` only for the oldest uncommitted live tag
``WriteToPendingGroup``     ``wrdone_i`` only sets a bit that issue cleared
``ClearReadyGroup``,        Issue only clears set bits, once per cycle
``ClearOnce``
``ClearOnce``               nvp_trap: ``clear_i`` for a live tag only on an uncleared
(nvp_trap_commit)           group
``ClearPortsDiffer``        nvp_trap: the two clear ports never name the same group
                            of the same tag
``CommitBehindHorizon``     nvp_trap: a committing tag is older than the horizon
=========================== ===========================================================

Area
----

``make synth UNIT=nvp_issue`` counts 51,787 cells, 4,611 of them flops.

=========================== ======
Part                        Cells
=========================== ======
Scoreboard                   8,727
Unit queues, five            2,179
Window, requests, release   40,881
=========================== ======

Most of the window's share is the dispatch record of 16 entries and the five
read ports that pick a unit's head entry from it. Each port reads only the
fields of its unit (see "Group requests"), which keeps it to about a third of
the record.

Unit test
---------

``make unit-issue`` runs ``dv/unit/issue/tb_issue.sv``, which connects nvp_issue
and nvp_trap as in nvp_top. Around them sit a register file model that grants a
valid request with a set probability per cycle and lands each write on its
bank (one per bank per cycle) after a random latency, and unit models that
finish groups after random delays, send clears for loads, stores and trapping
binary32 groups, and report done once every effect of the last group has
landed. Every write waits for ``nvp_may_write`` on the horizon. A few percent
of the clears are first sent with ``fault`` set and sent again later.

The checker works from the rules above, not from the RTL. Every cycle it
predicts ``rdreq_o[f].valid`` for each unit from its own window, issue counts
and ready bits, and compares the whole request with the instruction it
expects. It also predicts ``disp_ready_o``, both ``busy_o`` outputs,
``horizon_o`` and ``commit_o``, and checks that each new tag is younger than
every live tag. Each register group in the model holds a token of the last
instruction that wrote it, and every operand read is compared with the token
of the youngest older writer in program order, so a read that sees the wrong
producer fails even when the ready bits agree. After each stream the whole file
must equal the program-order result.

========= ============ =====================================================================
Stream    Instructions Traffic
========= ============ =====================================================================
Seed 1    3,000        Mixed units, 15% control, grants and writes 70% of cycles
Seed 2    3,000        Four-register pool, grants and writes 50%, latencies up to 20
Seed 3    4,000        Fast register file and units, no stalls from the models
Seed 4    3,000        60% element operands, 30% control with 10% of them SYNC
Seed 5    400          Alternating independent MAC and PERM, VL 64, no stalls
Squash    3            Load issued with its writes held and a reader waiting on it,
                       squash, then the reader again
Interrupt 1            Load of four groups with groups 0 and 1 issued and cleared and
                       group 2 holding some grants when an interrupt is detected
========= ============ =====================================================================

Each request is also compared with the testbench's own list of the fields its
port carries, and the random instructions fill the fields that only some units
read.

In the interrupt case the register file model would grant the rest of group 2
in every cycle after the detection, and drops the grants it gave once the
request is withdrawn. Group 2 must not issue, and by the interrupt rule the
trap is taken at the load, element 16, with cause 4.

With seed 5, each unit must issue one group in every cycle from its first group
to its last. The test fails when any of these never happens: a full window,
SYNC, an element read, a two-destination issue, a faulting clear, a dispatch
and a commit in one cycle, several entries released at once, and a horizon
with some groups cleared.
