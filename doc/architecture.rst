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
nvp_vrf      Four banks per lane behind a row of bank registers, an age-ordered
             read arbiter, a write arbiter that serves binary32 writes first and
             the other ports by age, operand collection per unit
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

Timing between units
--------------------

Every unit is laid out on its own and timed with the port budgets of the
interface specification ("Port timing"), a quarter of the period at each input
and at each output. A path from a flop in one unit through its output logic
into the input logic of the next unit may therefore use up to three quarters of
the period on each side, and the unit layouts together do not show that it
fits in one. Such paths are seen whole only in the timing that ``make synth``
runs on the synthesized netlist of nvp_top, at the slow corner, with ideal
clocks and without wires.

For every ordered pair of units that a path connects, ``make synth`` reports
the setup paths from a flop or SRAM macro of the first unit to one of the
second (``crossings.rpt``, with the full paths in ``crossing_paths.rpt`` and
``margin_paths.rpt``). A path through a third unit counts for the units at its
two ends and names the one it passes. Every step into a unit from a cell
outside it is counted as a hop, so a path from nvp_trap into nvp_issue that
goes out to nvp_vrf and back has three. A gain buffer that the timing script
puts at the top level counts with the unit whose net it buffers, and the top
level's own logic belongs to no unit. Top-level ports are left out, because
their budgets come from the SDC. A path that leaves a unit and comes back into
it through another unit is not reported.

The netlist has no wires, so every such path must keep enough slack for the
route between the placed units. We call this the wire allowance and estimate it
from the size of the die and the delay of a buffered route. The synthesized
design contains 11.71 mm\ :sup:`2` of standard cells and 6.32 mm\ :sup:`2` of
SRAM macros (18.03 mm\ :sup:`2` in the flow's synthesis report, to which the
gain buffers add 2.2 %). At the 40 % utilization of the layout configuration
the core is 45.1 mm\ :sup:`2`, a square of 6.7 mm side. We take a route between
units to be one side long, which is the distance between the centres of two
units in opposite quadrants. A long route runs on Metal4 and Metal5, and Metal4
is the slower of the two in the platform's RC table (0.63 ohm and 0.17 fF per
um). OpenSTA, with the slow Liberty and that RC distributed along the wire,
times a chain of sg13g2_buf_8 repeaters every 1.6 mm at 0.45 ns a stage, or
0.28 ns per mm, and the figure stays within 0.01 ns per mm for spacings from
1.2 to 2 mm. One side of the die then takes 1.9 ns, and we round the allowance
up to 2.0 ns (``WIRE_ALLOWANCE`` in the Makefile).

A path with several hops has a route for each of them, so the allowance is
charged once per hop. We call the slack that is left after the charges the
margin of the path, and ``make synth`` fails when any pair has a path with a
negative margin. For example, a path from nvp_trap into nvp_issue through
nvp_vrf with 5.0 ns of slack keeps a margin of -1.0 ns after its three hops.

The path with the least slack of a pair is not always the one with the least
margin, because a path with more hops and a little more slack can fall shorter.
The timing script therefore searches every pair twice. The first search gives
the path with the least slack. Before the second, every net step that counts as
a hop is annotated with a wire delay equal to the allowance, so the slack of
each path becomes its margin and the same search returns the path with the
least margin. Both are listed per pair. In ``margin_paths.rpt`` each charge
is added to the delay of the first cell of a unit, and the slack printed there
is the margin. The report reader checks that the charges found on each path
equal its hops.

The allowance covers one route of one die side on the upper layers. A route
from corner to corner is twice as long, and a route on Metal2 and Metal3 (the
platform's average signal RC) takes 0.44 ns per mm, 2.9 ns across the die. The
floorplan must therefore place the units of the paths with the least margin
next to each other. Wires inside the units, clock skew between units and hold
are not part of the allowance.

Where to look next
------------------

The interface specification defines every instruction, register and rule that
the tests check. The design review lists the faults found in the plan and the
test that covers each.
