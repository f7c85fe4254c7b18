Nyssa-VPU architecture
======================

Nyssa-VPU runs vector instructions that a host core pushes into its command
port. Each instruction works on up to 64 elements of 32 bits, eight at a time
(an element group), one group per lane set per cycle. The unit keeps its own
128 KiB of tightly coupled memory (TCM), which a DMA engine on the SoC reaches
through an AXI4 slave. This page is the map for a new colleague. The exact
behaviour at the ports is in the interface specification.

Units
-----

.. code-block:: text

   host command port           APB                 AXI4 (DMA)
          |                     |                      |
      nvp_cmdq ---- registers --+                      |
          |  decoded instructions                      |
      nvp_loop  (loop buffer, address registers)       |
          |  one instruction per cycle                 |
      nvp_issue (window, scoreboard) ---- nvp_trap (horizon, commit)
          |  group read requests
      nvp_vrf   (4 banks x 8 lanes)
          |  operand groups        ^ write-back
     +----+----+------+------+-----+
   nvp_mac nvp_fma nvp_cordic nvp_perm nvp_lsu ---- nvp_tcm (16 banks)

============ ===================================================================
Unit         Job
============ ===================================================================
nvp_cmdq     Command port, decode, the 16-entry command FIFO, result FIFO and
             port, APB registers, host interrupt
nvp_loop     Fetch from the FIFO or the 64-entry loop buffer, three loop levels,
             address registers and modes ahead of commit, and their committed
             copies
nvp_issue    16-entry dispatch window, ready bit per register and group, group
             issue to the five units
nvp_vrf      Four banks per lane, age-ordered read and write arbiters, operand
             collection per unit
nvp_mac      Q31 and Q15-pair multiply-accumulate with 80-bit accumulators,
             fixed-point arithmetic and logic
nvp_fma      binary32 fused multiply-add, add, multiply, compares, min, max
             and Q31 conversions
nvp_cordic   Four pipelined rotators, each serving two lanes
nvp_perm     Slides, reductions, interleave, butterfly exchange, moves, through
             a vector-wide staging buffer
nvp_lsu      Address generation, whole-group checks, bank queues, store buffer
nvp_tcm      16 word-interleaved banks and the AXI4 slave
nvp_trap     Clearance, horizon and commit, trap taking, resume, halt and abort
nvp_count    Utilization counters, counted from dispatch and from the operand
             handshake of each unit
============ ===================================================================

How an instruction flows
------------------------

nvp_cmdq decodes each command into the package's ``nvp_uop_t`` and queues it.
nvp_loop takes it, applies its effect on loops, address registers and modes to
the run-ahead copies, and hands it on as an ``nvp_dispatch_t`` that carries the
modes and the address register value it needs. nvp_issue gives it a tag (its
window slot plus two phase bits) and tells nvp_trap whether it can trap. One
phase bit would order two live tags, but a squash at the window tail must also
be ordered against the oldest entry, which is 16 tags behind it when the window
is full.

Each unit then works through the instruction's groups in order. For every group
nvp_issue checks the scoreboard and asks nvp_vrf for the operands. Once all of
them are granted the group has issued. The unit computes the result and asks
nvp_vrf to write it, and the write sets the ready bit again so that a dependent
instruction can read that group in the next cycle. This is how a load and a
MAC chain at group grain: the MAC starts on group 0 as soon as the load has
written it.

Three rules keep chaining safe. Groups of the same index issue in program
order, a group issues only when its sources and destinations are ready, and a
ready bit is set in the cycle the write reaches the bank. Together they remove
read-after-write, write-after-read and write-after-write hazards at group grain
without comparing addresses.

Commit and the horizon
----------------------

An instruction that cannot trap is cleared at dispatch. A load or store clears
group by group as its addresses pass their checks, a binary32 instruction
with traps enabled clears at its rounding stage, and a VMVS clears once the
permute unit has read its element. The horizon is the oldest
instruction that has not cleared. Every architectural write waits for it: a
group may write once its instruction is older than the horizon, or is the
horizon and has cleared that group. Instructions older than the horizon commit
in order, one per cycle, and nvp_loop copies their loop, address and mode
effects into the committed state.

This is why a MAC behind a load does not slow the FIR down. The MAC clears at
dispatch, so the next load never waits for it, and the MAC only waits for the
load in front of it to pass its address checks.

Memory
------

Word w of the TCM sits in bank w mod 16. Each bank gives cycle 0 of every four
to the AXI port, used or not, so the core's timing never depends on DMA
traffic. nvp_lsu makes the eight addresses of a group in one cycle, checks all
of them before any data moves, and queues the words per bank. Stores wait in a
store buffer until the horizon lets them drain, and a load that may overlap a
waiting store holds until it has drained.

Loops
-----

The first iteration of a loop body runs from the command FIFO and is copied
into the loop buffer. Later iterations replay from the buffer, and the branch
back costs no cycle. A LOOP that starts a new outermost body waits until every
instruction fetched from the buffer has committed, because a squash may still
have to fetch them again. Commands stay in the FIFO until they commit for the
same reason.

Where to look next
------------------

The interface specification defines every instruction, register and rule that
the tests check. The design review lists the faults found in the plan and the
test that covers each.
