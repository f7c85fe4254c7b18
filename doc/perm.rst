Permute unit (nvp_perm)
=======================

nvp_perm runs every UNIT 4 instruction. Unlike the other units, an output
group of a permute instruction can need input groups other than its own (a
slide down needs the next group, a reduction needs all of them). We therefore
keep the input elements that some output will read in a staging buffer of 64
entries, and gather output groups from it through one 64-to-8 crossbar, one
per cycle, in whatever order their inputs allow. Every kept element is read by
exactly one output, and its entry is freed when that output is picked. This is
how VZIP, VUNZIP and VBFLY, which read two whole vectors, fit into a buffer of
one. Once an instruction has all its inputs in, its remaining outputs can move
to a drain while the next instruction's groups come in. Reductions run beside
the buffer in a pipelined tree.

=================== ============================================================
File                Contents
=================== ============================================================
nvp_perm_pkg.sv     The instruction record, the need rule (highest input group
                    of each output group), the source rule (where each output
                    element comes from) and the rule of kept elements
nvp_perm.sv         Input handshake, pending outputs, drain, pick, gather,
                    write stage, VMVS clears and value queue, squash
nvp_perm_buffer.sv  Staging buffer slots, taken bits, slot choice, the map from
                    source group to slot, read crossbar
nvp_perm_reduce.sv  Reduction tree, running value, saturation or wrap
=================== ============================================================

Ports
-----

The operand and write ports follow nvp_mac.

==================== ===== ==========================================================
Port                 Dir   Meaning
==================== ===== ==========================================================
``opnd_valid_i``     in    An operand group from nvp_vrf is offered
``opnd_grp_i``       in    Its tag, group, first and last flags, lane mask and the
                           dispatched instruction
``opnd_data_i``      in    VS1 in slot 0, VS2 in slot 1 (slot 2 is not used)
``opnd_ready_o``     out   The group is taken
``wrreq_o``          out   Register write request, held with ``wr_data_o`` until
                           ``wr_gnt_i``
``wr_gnt_i``         in    The write reaches the bank this cycle
``horizon_i``        in    The horizon, for ``nvp_may_write``
``squash_i``         in    Squash at a trap point
``commit_i``         in    The instruction committing this cycle
``clear_o``          out   A group of a VMVS has cleared (clear port
                           ``NVP_CP_PERM``)
``done_o``           out   One pulse per instruction once all its effects are done
``result_push_o``    out   A VMVS commits, and ``result_data_o`` goes into the
                           result FIFO
``sat_set_o``        out   A saturated VREDSUM group was written
``busy_o``           out   Work is held in the unit
==================== ===== ==========================================================

Operation
---------

The instruction's groups arrive in group order, each with VS1 and VS2 of that
group, and are written into the buffer at the group's place. The first group
of an instruction also loads the instruction record (function, VD, VL, slide
amount clipped to VL, butterfly distance, element index, S0) and a need table
with one entry per output group: the highest input group that the output
needs. Outputs of VD are entries 0 to 7 and outputs of VD+1 are entries 8 to
15, and each has a pending bit.

Every cycle we pick the lowest pending output whose need is below the count
of groups that have arrived, or the lowest output in the drain when it holds
any (see below). Each of its eight lanes works out its source
element from the source rule and reads it from the staging buffer through the
crossbar (or takes S0, zero or the reduction result), and the group goes to
the write stage. The write stage asks for the register write once ``nvp_may_write``
allows it and holds the request until it is granted. A pick needs a free write
stage, so one output group leaves per cycle when grants come every cycle.

The need of an output group is never below the group itself. An output is
therefore written only after its own group has arrived, which means that
nvp_issue has issued that group and cleared the destination ready bits of VD
and VD+1 for it. The pending bit makes sure each output group is written
exactly once.

================ ===============================================================
Function         Highest input group needed by output group o
================ ===============================================================
VMV, VINS,       o
VSPLAT
VSLUP            o, or the group of VS2 element ``VL-s+i`` for the highest i
                 below s in the group, when the group starts below s
VSLDN            The group of element ``min(8o+7+s, VL-1)``
VZIP             The group of sequence element ``(8o+7)/2`` (VD) or
                 ``(8o+7+VL)/2`` (VD+1), at least o
VUNZIP           The group of the highest element of VS1 followed by VS2 that
                 the output reads, at least o
VBFLY            o, except VD+1 at a distance of 8 or more when bit d of 8o is
                 clear: group ``o + d/8`` (capped at the last group)
Reductions       The last group, and the reduction must have finished
================ ===============================================================

For example, VSLUP with s = 1 at VL 64 writes groups 1 to 7 as their inputs
arrive, and group 0 (which takes VS2 element 63) right after group 7. VSLDN
with s = 9 writes group 0 once group 2 is in.

When nothing stalls, a group accepted in cycle t can be picked in cycle t+1 and
asks for its write in cycle t+2. VMV, slides, VZIP, VUNZIP and VBFLY at VL 64
write one group per cycle once their inputs are in. The paired functions write
16 groups from 8 inputs, so their later input groups may wait for free slots.
With no stalls such a wait never delays a write (see "Staging buffer"), and
the unit testbench checks that their writes come in consecutive cycles.

The first group of the next instruction is taken when the current
instruction has picked every output and, for a VMVS, sent its clears and its
done. It is also taken when the current instruction has all its input groups
in and is neither a VMVS nor a reduction, the incoming one is not a
reduction, and the drain is empty. The current instruction's record and
pending outputs then move to the drain, and the buffer keeps a copy of its map
for them. Every output in the drain is ready, and the drain is picked ahead of
the new instruction, so writes to a register stay in program order. A
reduction's first group is taken only when the drain is empty, because its
first write would otherwise wait behind the drain's writes. This is decided
from registers only, so that ``opnd_ready_o`` does not depend on ``wr_gnt_i``
or the horizon.

For example, a VSLUP by 9 at VL 64 still has groups 0 and 1 to write after its
last input arrives. The next instruction's first group is taken in the next
cycle, the two outputs go to the drain, and they are written while the next
instruction's first inputs come in. In the unit testbench, back-to-back VMV,
slide, VZIP, VUNZIP and VBFLY instructions at VL 64 leave at most one idle
write cycle between the last write of one and the first write of the next.

A reduction and any instruction after one therefore wait until everything
before them has been picked. A VMVS can itself take over from a writing
instruction, whose outputs may still be in the drain when the VMVS has sent
its clears and its done. The next instruction is then taken beside the drain,
unless it is a reduction. For example, when a VMV whose last two writes are
held by grant stalls is followed by a VMVS and a VREDSUM, the two outputs move
to the drain as the VMVS starts, and the VREDSUM's first group waits until
both have been picked.

Staging buffer
--------------

The buffer has eight slots of one group (eight entries) each. An input group
keeps only the elements that some output reads, and each entry has a taken bit
that is set when the element is written and cleared when the output that
reads it is picked. A slot is free when none of its entries is taken.

================ ======================== ====================================
Function         VS1 element j is kept    VS2 element j is kept
================ ======================== ====================================
VMV, VINS        j below VL               Never
VSLUP            j+s below VL             j+s at or above VL, j below VL
VSLDN            j from s to VL-1         j below s
VZIP, VUNZIP     j below VL               j below VL
VBFLY            j below VL               j below VL, and bit d of j set or
                                          j+d below VL
Others           Never                    Never
================ ======================== ====================================

Slides, VMV and VINS keep at most one of VS1[j] and VS2[j], so their group
takes one slot, and each lane holds whichever element is kept. VZIP, VUNZIP
and VBFLY are paired functions. Their group takes two slots, one for VS1 and
one for VS2.

Even slots are written from one bus and odd slots from the other, so every
entry has a single write source. A paired group takes the lowest free even
slot and the lowest free odd slot, with VS1 in the even one for an even group
and in the odd one for an odd group. The alternation matters for VBFLY at
distance 32, which holds VS2 of groups 0 to 3 until groups 4 to 7 arrive. With
VS2 always on one side those four would fill it. A group of any other function
takes the lowest free even slot, or the lowest free odd one when no even slot
is free. With the group, we write its slot numbers into a map indexed by source
and group, and each lane of a pick looks its element up through the map.

An input group waits until its slots are free (two, one on each side, when
paired). Functions without kept elements never wait. For example, VUNZIP at VL
62 holds VS2 elements 0 and 1 until the last group arrives, because the output
group that takes VS1 elements 48 to 60 also takes VS2 element 0, and meanwhile
the other slots turn over as their outputs are written.

``python3 dv/unit/perm/schedule.py`` is a schedule model of the buffer, run by
hand and not part of ``make test``. It copies the need, source and kept rules
from nvp_perm_pkg.sv and goes through every function at every VL, slide amount
and butterfly distance. It checks that the kept elements are exactly the ones
that outputs read, each once, and that the need rule covers every source. It
also checks that no input group waits for ever under random input gaps and
write stalls, and that with no stalls the outputs are picked in the same
cycles as with a buffer of two whole vectors. All 4,928 cases pass.

Reductions
----------

Every input group of a reduction also enters the reduction pipeline. A lane
value has a 40-bit field (the Q31 element, or the high Q15 half) and a 24-bit
field (the low Q15 half), which hold the exact sum of 64 elements. Lanes past
VL take the identity of the operation (0, the most negative or the most
positive value).

============ ===================================================================
Stage        Work
============ ===================================================================
1            Eight lane values to four (pairwise sum, maximum or minimum)
2            Four to two
3            Two to one
4            The group's value folded into the running value
============ ===================================================================

Each stage has one 40-bit adder or comparator in its path. The result is
saturated or wrapped to 32 bits, or per Q15 half, on its way into the
crossbar, and a clamped VREDSUM writes with its saturation flag. The first
output of a reduction asks for its write five cycles after the last input group
is accepted.

VMVS
----

VMVS writes no register. Its element goes to the result port at its commit, in
program order with GETA and RET. nvp_issue dispatches it as an instruction
that can trap, so it stays uncleared and cannot commit until nvp_perm has read
the element and cleared its groups through ``NVP_CP_PERM``. The value waits in
a queue of eight entries (one per result slot, since every VMVS holds one).
When ``commit_i`` names the tag at the head of the queue, ``result_push_o``
moves the value into the result FIFO, in the slot that nvp_loop allocated at
dispatch. An element at or above VL gives 0.

The groups clear in this order: groups below the element's group as they
arrive, then, once the element has been read, the later groups from the top
down, and the element's group last. Until the element is read, every cleared
group is an arrived one. A host interrupt that stops at the VMVS puts its
trap point at element 0 (``dispatched_o.whole`` of nvp_issue marks it), and the
resumed VMVS reads the element again. After the element is read, the element's group stays uncleared
until every other group has cleared, so the instruction goes from that state
straight to fully cleared and the trap point can no longer fall past the
element. For example, at VL 64 with element 20, groups 0 and 1 clear as they
arrive, then groups 7, 6, 5, 4 and 3 clear in the cycles after group 2
arrives, whether or not they have issued, and group 2 clears last.

``done_o`` for a VMVS follows once all its groups have arrived and all clears
have been sent. If a write's done falls in the same cycle, the VMVS waits one
cycle.

Squash
------

When ``squash_i.valid`` is set, the current instruction is dropped if it is
the trapping instruction or younger (the only permute instruction that can be
the trapping one is a VMVS, which writes nothing), and the taken bits of its
slots are cleared. The drain is dropped in the same way, together with its
slots. It is older than the current instruction, so it can stay while the
current one is dropped. The group in the write
stage is masked with ``nvp_squash_mask``, and dropped if no lane is left. Value
queue entries of the trapping and younger instructions are dropped, and so is
the operand group offered in the squash cycle if it belongs to one of them.

Groups of a squashed instruction can still be in nvp_vrf's operand collector
after the squash, and a group issued in the squash cycle is offered three
cycles later. We therefore keep the squash tag and take and drop every arriving
group that it would have dropped, until four cycles have passed and no group is
offered, which means the collector is empty. This relies on nothing issuing
between a squash and the resume. ``busy_o`` stays high meanwhile, so
QUIESCENT waits for it. A clear in flight in the squash cycle is still
presented in that cycle.

Assertions
----------

============================ ===================================================
Assertion                    Meaning
============================ ===================================================
``WrReqStable``              A write request and its data hold until granted
``WrReqAllowed``             No write request ahead of the horizon
``GntOnlyOnRequest``         No grant without a request
``NoWriteOfSquashed``        No write of lanes that a squash drops
``InGroupOrder``             Groups of an instruction arrive in order, no gaps
``FirstWhenClosed``,         A new instruction starts only when the last one has
``FirstIntoEmpty``           picked everything, and the buffer is empty then
``ReductionWithoutDrain``    The drain is empty while a reduction is the current
                             instruction
``WriteWithRoom``            A group is written only into free slots
``DrainOlder``               The drain holds an older instruction than the
                             current one
``DrainDroppedWithCurrent``  A squash that drops the drain drops the current
                             instruction too
``ReadTaken``, ``ReadOnce``  Every lane of a pick reads a taken entry, and no two
                             lanes read the same one
``PickPending``,             Each pick is a pending output, of a group that has
``PickAfterIssue``,          arrived, inside the instruction
``PickInRange``
``ClearAfterValue``          No clear at or above the element's group before the
                             element is read
``ValueNoOverflow``,         The value queue never overflows, stays packed and
``ValuePacked``,             is popped only at its head's commit
``ValueCommitAtHead``
``OnlyVmvsTraps``            Only a VMVS can be the trapping instruction
============================ ===================================================

Unit test
---------

``make unit-perm`` runs ``dv/unit/perm/tb_perm.sv`` against its own model of
the permute functions, written from the interface specification as loops over
elements (for example VBFLY walks the pairs (i, i+d) with bit d of i clear).
Before the run the model is checked against hand-worked answers. The
testbench feeds groups as nvp_vrf would, models the horizon (which stops at
every VMVS until its clears are done) and commits in program order behind it.
A horizon stop at any other permute instruction stands for an older load or
store that has not cleared yet.

==================== ===========================================================
Phase                Contents
==================== ===========================================================
Functions            Every function at VL 64, at VL 1, 3, 7, 8, 9, 13 and 63,
                     and VZIP and VUNZIP also at VL 2, 6, 10, 40 and 62
Butterflies          Every distance from 1 to 32 at VL 64 and at small VL
Slides               Amounts 0, 1, 7, 8, 9, VL-1, VL, above VL and 127, by IMM
                     and by S0, both directions
Elements             VMVS and VINS with the element below, at and above VL
Reductions           Q31 and Q15, saturating and wrapping, with data at full
                     scale
Rate                 VMV, VSLUP, VSLDN, VZIP, VUNZIP and VBFLY (distances 1,
                     16 and 32) at VL 64 with no stalls. The writes of each
                     instruction must come in consecutive cycles, with at most
                     one idle write cycle between two instructions
Squash               A VMVS squashed at its trap point, and an instruction
                     squashed before its first group, with stale groups after
Horizon holds        24 VMV, VSPLAT, VINS, VZIP and VBFLY instructions (distance
                     1, 2 or 4) at any VL. The horizon stays on each for 12
                     cycles once its first group is in and everything older is
                     done, so its first write waits in the write stage
Random               3,000 instructions at any VL, with input gaps, grant
                     stalls and horizon holds, and a reset in mid-instruction
==================== ===========================================================

Every write is checked for its tag, register, group, mask and data, for being
the first write of that group, for coming after that group has arrived and
for the horizon. Each VMVS clear is checked for its order, ``done_o`` for
coming once after every write and clear, the result at each VMVS commit for
its value, and the saturation flag for following each saturated write within
two cycles. A reduction must ask for its first write within six cycles of its
last input when no grant or horizon stall comes in between.

Area
----

``make synth UNIT=nvp_perm`` counts 66,349 cells (3,717 of them flops):
35,033 in nvp_perm_buffer, 13,667 in nvp_perm_reduce and 17,649 in the rest of
the unit. The buffer's 2,048 data flops and the crossbar make up most of
nvp_perm_buffer.

For layout the unit can also be built with ``Lanes`` set to 2 or 4. A
register is then eight groups of ``Lanes`` elements, and the buffer, crossbar
and reduction tree shrink to match. Only the eight-lane build is specified and
tested, and at fewer lanes a slide amount, butterfly distance, element index
or VL past the smaller register just follows the same index arithmetic. At
two lanes, ``make synth UNIT=nvp_perm NVP_PARAMS="Lanes 2"`` counts 17,588
cells (1,668 of them flops), 5,079 in nvp_perm_buffer and 3,841 in
nvp_perm_reduce.

Limitations
-----------

- Around a reduction or a VMVS, a first group still waits for the previous
  instruction to pick all its outputs, which leaves at least one write cycle
  idle.
- The drop of stale groups after a squash depends on the collector's latency
  in nvp_vrf. A squash input to nvp_vrf would make it unnecessary.
