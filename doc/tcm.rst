TCM and AXI slave
=================

The TCM is 128 KiB of SRAM in 16 word-interleaved banks. Word w (byte address
4w) sits in bank w mod 16 at row w / 16, and each bank is two
RM_IHPSG13_1P_1024x32_c2_bm_bist macros, the top row bit choosing the macro.
Sixteen consecutive words therefore fall in sixteen different banks, which is
what lets both the load-store unit and the AXI slave move a whole burst of
words in one cycle. The macros sit behind ``nvp_ram_1p``, whose bit mask we
use for AXI byte strobes. Core writes are always whole words.

The frame
---------

A free-running two-bit counter (``phase_q`` in ``nvp_tcm``) divides time into
frames of four cycles that are the same on every bank. Phase 0 belongs to the
AXI slave and phases 1 to 3 to the core, whether the owner uses its cycles or
not. Because the core never competes with DMA for a cycle, its timing never
depends on DMA traffic, and nvp_lsu can schedule its bank queues as if the AXI
port did not exist. The AXI slave, on its side, needs a buffer to cover the
three cycles in which it cannot reach the banks.

Every input pin of every macro is driven from a flop of nvp_tcm, either
directly or through one select between flops whose select lines are flops
as well (see "Macro pins" below). The core's requests come from the bank
queues of nvp_lsu, in another unit, and a path from there into the macro
pins would have to cross the unit boundary and the select in the same cycle.
So both sides work a cycle ahead of the bank access. nvp_tcm grants a core
request in the cycle before the access and loads it into a register stage of
its own, per bank: one enable per macro (``core_en_q``), a write bit and a
read bit, the macro address and the write data. The banks are driven from
that stage in the next cycle, and read data comes back in the cycle after the access, two cycles
after the grant. A grant is given only in a cycle whose next cycle is a core
phase, so nothing is granted in phase 3 and the AXI slot stays free on every
bank. The slave likewise plans each slot one cycle ahead:

======= ============================= ====================================
Phase   Core                          Slave
======= ============================= ====================================
3       Bank access granted in phase  Plan: choose the beats for the slot
        2. No grant                   and register, per bank, the enable
                                      of each macro, read or write, row and
                                      write entry
0       Grant for phase 1. Read data  Slot: the banks are driven from the
        of the access in phase 3      plan registers
1       Bank access, grant for        Capture: read data is taken from the
        phase 2                       macro outputs into the read buffer
2       Bank access, grant for        Nothing
        phase 3
======= ============================= ====================================

The slot select is a flop per bank (``core_slot_q``), set for phases 1 to 3,
which picks the core stage or the plan registers for the enables and the
address of the bank's two macros. It drives 14 selects (two macro enables,
the write and read bits and ten address bits), and one shared flop would
drive 224, so each bank has its own copy. The copies carry a keep
attribute, because synthesis would otherwise merge flops with the same input
into one.

Macro pins
----------

The table lists where each input pin of a bank's macros comes from. The
enables and the address are 2-to-1 selects on ``core_slot_q``. The write data
and the bit mask are chosen by the bank's ring entry mask from the plan
(``entry_q`` in ``nvp_tcm_axi``), which is one-hot in the slot of a written
bank and zero in every other cycle, so the core's word is the default and
one 9-to-1 select covers both owners.

=============== ============================== ==================================
Pin             Phases 1 to 3 (core)           Phase 0 (AXI slot)
=============== ============================== ==================================
A_MEN           ``core_en_q``, one per macro   ``enable_q``, one per macro
A_WEN           ``core_we_q``                  ``write_en_q``
A_REN           ``core_re_q``                  ``read_en_q``
A_ADDR          ``core_addr_q``                low ten bits of ``row_q``
A_DIN           ``core_wdata_q``               bank's half of the entry's
                                               ``data_q`` (``core_wdata_q`` if
                                               the bank is not written)
A_BM            all ones                       bank's four strobes of the
                                               entry's ``strb_q``, each for
                                               eight bits (all ones if the bank
                                               is not written)
A_CLK           ``clk_i``                      ``clk_i``
A_DLY           1                              1
A_BIST_*        0                              0
=============== ============================== ==================================

The read and write bits are flops of their own, rather than an AND of the
enable and one write bit inside ``nvp_ram_1p``, and the macro ignores them
while A_MEN is low, so the core stage loads them on every cycle whether or
not the bank is granted. Write-through (A_WEN and A_REN both high) is never
used, which the model in ``nvp_ram_1p`` asserts. The data select is written
as a case with the ``parallel_case`` attribute, so that synthesis gets one
level of select in place of a chain of eight, and it relies on the one-hot
entry mask that ``OneEntryPerBank`` asserts.

Read data has to be captured in phase 1, because a core read in that phase
replaces the macro's output in the next cycle. The core's phase-1 access is
granted in phase 0 and still reaches the macro in phase 1, so the register
stage leaves the capture where it was. Core read data of a phase-3 access is
returned in phase 0 of the next frame, before the slot's own read replaces
the output at the end of that cycle.

Within a frame the AXI access to a word comes first, so a core read in phases
1 to 3 sees an AXI write of the same frame. This is true of the bank accesses.
A core read granted in phase 0 may therefore see an AXI write of that same
cycle. Seen from the ports the order of a
core access and an AXI access to the same word is free, because the master
cannot tell which frame carries its beat.

AXI slave
---------

``nvp_tcm_axi`` holds a read side (``nvp_tcm_axi_read``), a write side
(``nvp_tcm_axi_write``) and the slot plan. Each side has an address generator
(``nvp_tcm_axi_addr``) that holds one burst and steps through its FIXED, INCR
or WRAP addresses one beat per cycle. The generator also marks the beats that
are refused: every beat of a burst the slave cannot serve, any beat at or
above 128 KiB, and every beat of an INCR burst from a carry out of bit 31 on.
The carry sets a flop (``carried_q``) that stays set to the end of the burst,
because the wrapped address would otherwise point into the bottom of the TCM.
An INCR burst of two 8-byte beats at 0xFFFFFFF8, for example, has its second
beat at 0x0 after the carry, and that beat is refused like the first. A
refused beat needs no bank. On the read side it still passes through the plan
so that it returns in order, with zero data and SLVERR, and on the write side
it is accepted and dropped, and only sets the error bit that BRESP reports.

Beside the generator each side has one register (``next_q``) for an accepted
burst that has not started. An address goes straight into the generator when
the generator is free or steps the last beat of its burst in that cycle, and
otherwise into ``next_q``. AWREADY and ARREADY come from flops of their own
(``awready_q`` and ``arready_q``) that load ``!next_valid_d``, the value
``next_valid_q`` will have after the edge. They therefore equal
``!next_valid_q`` in every cycle but the first one after reset, and ``next_q``
serves as the skid register that lets the port take an address in every
cycle in which the one before went straight into the generator. When the
generator steps a last beat it loads the next burst in the same cycle, so the
first beat of the next burst follows in the next cycle and a stream of short
bursts looks to the buffer like one long burst.

Each buffer is a ring of eight 64-bit entries, 64 bytes in all, with three
pointers: the head (oldest entry), the plan pointer (oldest entry not yet
planned) and the tail (next entry to fill).

Read side. The generator fills a free entry with the next beat's address and
its burst's ID in every cycle. At the plan the slave takes a run of unplanned
entries from the plan pointer, the banks read them in phase 0, and in phase 1
each entry takes its 64-bit word from its bank pair. R returns entries from
the head as they fill, with the ID of each entry. After a pause R starts again
only once four beats, or the rest of the burst, are in the ring, because the
first plan can catch fewer beats than the next plan needs to arrive in time.
At a burst boundary R runs straight on if the next burst's first beat is
already in. Since every burst has at least one entry, the ring holds at most
eight bursts, which with the generator and ``next_q`` makes ten open bursts.

Write side. Each W beat takes the tail entry with its 64-bit word address, its
strobes cut to the beat's byte lanes, and its data. A beat of the same 64-bit
word as the newest entry merges into it, bytes by strobe, as long as it adds
no word half to the entry and the banks are not writing the entry in this
cycle. This is what keeps narrow and FIXED bursts at full rate: four one-byte
beats of one word become a single bank write. The merge works across bursts
too, which is harmless because the later bytes win either way.

When the last beat of a write burst is taken, the burst joins an eight-place
response queue with its ID, its error bit and the number of entries then in
the ring. That number counts down by the entries written at each slot, and
the burst's B is due when it reaches zero, since by then every entry that was
ahead of the burst's end has been written. B comes from the head of the queue,
so responses stay in order. A full queue holds back the last beat of the next
burst, which bounds the open write bursts at ten (eight in the queue, one
taking beats and one in ``next_q``).

For example, with 1-beat writes at consecutive addresses and every ready
high, a burst's beat is planned within four cycles of arriving and written in
the next slot, and its B follows a few cycles after the beat. The back-to-back
part of ``unit-tcm`` had at most seven write bursts open at once.

WREADY comes from a flop as well (``wready_q``). A beat can be taken when a
burst is in the generator and the beat has somewhere to go: it is refused, it
merges, or the ring has a free entry, and a last beat also needs a place in
the response queue. Instead of gating these conditions onto the port, we work
them out for the state the write side will have after the edge
(``wready_d``) and register the result. That needs the generator's next beat
(``next_beat_o``), the ring and queue pointers after the edge, and the merge
test against the entry that will then be the newest. The flop thus holds
exactly what a gate on the current state would give, which the assertion
``WReadyAhead`` checks in every simulation, and W keeps one beat per cycle
without a skid register. The first beat of a burst can be taken at the edge
after its AW handshake at the earliest. Only the write side needs the next
beat, so the read side's generator is built with ``NextBeat`` cleared and
leaves that logic out.

A beat may not merge into an entry that the banks write in the same cycle.
The phase counter never stops, so the cycle after the plan is always the slot,
and the merge test after the edge asks whether the plan at this edge takes
the newest entry. Asked through the pointers, that is the plan pointer after
the edge (the old pointer plus the count of planned beats) against the tail
after the edge, and it puts the plan's adder in front of the WREADY flop. We
ask instead whether the plan takes every waiting beat and no new entry comes
in at this edge. The plan hands its answer over as ``all_planned_i``, the
take mask equal to the mask of waiting beats, which needs no adder. The two
forms agree because the plan always takes a run from the oldest waiting
entry, and the assertion ``NewestPlannedAhead`` checks that they do in every
simulation.

Plan. The plan looks at the two runs of waiting entries, each oldest first.
One side has priority and takes its run, and priority swaps at every slot.
A beat is taken only together with every beat before it, so the plan tests
each beat on its own against the banks of all earlier waiting beats, taken or
not (``read_fits`` and ``write_fits``). A run then ends at the first beat that
fails, and only that AND runs along the ring into ``read_take`` and
``write_take``. Testing against the taken beats alone would give the same
takes, but each beat would then wait for the take of the one before it.

A write beat fails on a bank that an earlier beat uses, which happens when a
narrow WRAP burst comes back to a word it has not written yet, or when a later
burst writes the same banks. A run of at most eight consecutive beats of one
burst never needs one bank at two rows, but beats of two bursts can, so a read
beat fails where an earlier beat uses its bank pair at another row. That
comparison is made on the bank pair alone, ignoring which half of the pair a
narrow beat needs, which costs rate only for unusual address patterns.
Several read beats may share one bank read, as the beats of a FIXED or narrow
read burst do.

For example, take four waiting write beats in bank pairs 0, 1, 0 and 2. The
third beat fails against the first, and the fourth passes its own test but is
not taken, because the run ended at the third. The plan writes the first two
beats, and the other two wait for a later slot.

The other side takes its run up to the first entry that needs a bank of any
waiting entry of the priority side. This includes the entries behind a stop
of the priority run, which the priority side does not take in this slot, so
the other side is held off more banks than the slot uses. That costs rate
only in slots where the priority run stops early, and it keeps the mask a
plain OR over the waiting entries.

The plan registers, for every bank, the enable of each macro, the read and
write bits, the row and, for a written bank, the ring entry of its beat as a
one-hot mask (``entry_q``). The mask is cleared at the end of the slot, and in
the slot each bank picks its 32 data bits and four strobes straight from that
entry (see "Macro pins"). A three-bit index into the entries rotated to the
head of the ring would drive up to 144 mux selects of one bank's data and
strobe select from each of its bits. The layout of an earlier tree with such
an index listed 57 max slew violations in the flow's report after global
routing, the worst on ``u_axi/source_q[9]`` (3.61 ns against 2.51 ns). With
the one-hot entry each flop drives the 36 gates of one entry, and no rotation
to the head is needed. That costs 80 flops and saves far more gates than it
adds (see Timing).

Rate
----

In steady state the read side plans four beats per slot and the write side
writes four, so a burst alone runs at one beat per cycle, and so do bursts
sent back to back, which the generators chain without a gap. The read pipeline
has no slack at that rate: a beat consumed in cycle t frees its entry, the
generator refills it in t + 1, the next plan takes it at most four cycles
later and its data is ready three cycles after the plan, eight cycles after
the entry was freed. A ninth entry would add slack, but eight are enough.

Measured in ``unit-tcm`` with valid and ready held high and core traffic in
the other phases:

================================================== =====================
Burst                                              Cycles, first to last
                                                   beat
================================================== =====================
INCR write, 256 beats of 8 bytes                   256
INCR read, 256 beats of 8 bytes                    256
INCR read, 256 beats of 4 bytes, unaligned start   256
INCR write, 256 beats of 1 byte, unaligned start   256
WRAP write and WRAP read, 16 beats of 8 bytes      16 each
FIXED write, 16 beats of 1 byte                    16
FIXED read, 16 beats of 2 bytes                    16
INCR read and INCR write together, 256 beats of 8  260 each
bytes each, same bank alignment
128 INCR writes of 1 beat back to back, any size   128
128 INCR reads of 1 beat back to back              128 to 131
64 INCR writes of 2 beats back to back, any size   128
64 INCR reads of 2 beats back to back              128 to 129
32 INCR bursts of 4 beats, 8 of 16 beats, back to  128
back, reads or writes, any size
================================================== =====================

The read and write pair depends on how the two bursts fall against the slots.
Started in another phase, the same pair took 317 cycles for the read and 288
for the write in ``unit-tcm`` on an earlier tree (recorded at commit
5b3d2b7). In the top-level case axi_rates (``make
test``), a read and a write of 256 beats of 8 bytes sent together through
nvp_top moved beats 8 to 255 in 308 cycles for the read and 278 for the
write.

The extra cycles of the back-to-back reads are all before the fifth beat,
while the first plans catch only a few one-beat bursts.

Reset
-----

The internal reset reaches only the asynchronous clears of the unit's
flops, and no gate. Every ready output is a flop that the reset clears.
AWREADY and ARREADY set at the first edge after the reset ends, and WREADY
at the edge of the first AW handshake at the earliest, which gives the edges
of the first handshakes in the specification's "Reset" section.

The assertion of the reset is not timed. At the top level the SDC cuts
``rst_ni``, and recovery and removal cover only the release of the
synchronized reset, so the clears land across the unit with the skew of the
reset tree. The TCM keeps its contents over a
reset, and a clear that reached an address, data or select flop ahead of the
enables of a busy bank would let a clock edge in between write a wrong word
to a wrong row. The rule is therefore that the assertion of the reset may
change only A_MEN of a macro. No other input pin, and no select in front of
one, takes the reset, so each can change only at a clock edge. The register
file and the loop buffer are outside this rule, because the specification
gives no promise for their contents over a reset.

Of the flops in front of the macro pins, only the enables take the
asynchronous clear:

============================================= ========== ====================
Flops                                         Reset      Loaded
============================================= ========== ====================
``core_en_q``                                 cleared    every cycle
``enable_q``                                  cleared    at the plan
``core_slot_q``                               none       every cycle
``core_we_q``, ``core_re_q``                  none       every cycle
``core_addr_q``, ``core_wdata_q``             none       every cycle
``entry_q``                                   none       every cycle, zero
                                                         but at the plan
``read_en_q``, ``write_en_q``, ``row_q``      none       at the plan
``data_q`` and ``strb_q`` of the write ring   none       with a W beat
============================================= ========== ====================

At an edge near the assertion a macro thus sees the access that was in
flight, or the same pins with A_MEN low. A flop without reset may load a
wrong value at such an edge from logic whose flops are clearing, but the
macro samples that value at the next edge, by which A_MEN is low. This rests
on two points. First, A_MEN low makes the macro ignore every other pin (the
operation table of the datasheet, with A_BIST_EN tied low). A_WEN and A_REN only choose the
operation while A_MEN is high, and the macro's timing checks treat them like
the address, so they are held as well. Second, we assume that the skew of
the reset tree is far below the 15.625 ns period, so that every enable is low
at the second edge after the reset starts to assert. No tool checks that
skew. A clear that lands in the setup and hold window of A_MEN leaves the
access in flight at its own row undefined, and the datasheet does not say
what it does to the other bytes of that word.

A flop without reset must not matter until it is loaded. Nothing reads
``read_en_q``, ``write_en_q`` or ``row_q`` while ``enable_q`` is clear, and
the plan loads them together with it. The core stage's bits are read only
with ``core_en_q``, which is clear after reset. ``core_slot_q`` and
``entry_q`` load in every cycle, reset included. Because the phase counter is
held at 0 in reset, the slot select loads as if a core phase followed and is
set in the first cycle after reset. That cycle is a phase 0 with no plan
behind it and the core stage clear, so it carries no access.

A simulation that starts in reset without a reset edge leaves the enables
random until the first clock edge, so ``unit-tcm`` makes a reset edge before
its first clock and the top-level harness gives one clock edge in reset
before anything else. A bank write that random flops make at such a first
edge lands in memory whose contents are undefined after power-up anyway. A
reset drops every open burst, the one in ``next_q`` and those in the
response queue included.

Checks
------

The read and write sides carry assertions on every channel handshake: valid
held until ready, payload stable while waiting, WLAST on the last beat, R only
from a filled entry, B only once its entries are written. The plan asserts
that a bank is read or written but not both, that no bank is needed at two
rows, that each bank has at most one macro enabled and one write entry, that
the write entry is set in the slot alone and only for an enabled bank, and
that the plan sets the read bit exactly for an enabled bank that is not
written. The read and write bits are checked only for an enabled bank,
because they have no reset and hold stale values until the first plan.
nvp_tcm asserts that nothing is granted in phase 3, that every request is
granted in the other phases, that the slot select of each bank follows the
phase counter in every cycle but the first after reset, that both enables
are clear in that cycle and that the core stage holds an access only for a
core phase. ``NoReadyInReset`` and
``NoBankInReset`` check the cycle after every edge at which the reset is
asserted, which includes the cycle after the edge at which it ends.

``BAfterItsEntries`` does not look at the countdown that drives BVALID.
Simulation-only counters count ring entries in at the tail and out at the
slot, the count in is recorded at each WLAST handshake, and a B may only be
valid once the count out has reached the record of its burst. A copy of the
RTL outside the tree, with a deliberate test bug that enters each burst into
the response queue with one entry fewer ahead of it, made this assertion fire
in ``unit-tcm`` during the first fill of the TCM.

``make elab`` checks on the flattened shipped build that no AXI4 input of
``nvp_top`` reaches an AXI4 output through gates alone. It also reads nvp_tcm
as its own top, with the macros as black boxes from their liberty files, and
fails when any input port but ``clk_i`` reaches an input pin of a macro
through gates alone, following the cone from the inputs through gates and
asynchronous memory read ports up to flops and macros. A copy of the tree
outside the repository whose macro address came from ``core_row_i`` made
this check fail on all 32 macros.

A second check walks back from the same pins to the flops. It fails when
that cone holds a cell other than a multiplexer or a flop, when a
multiplexer takes an input from another multiplexer, when an input port is
in the cone, when A_CLK is not ``clk_i`` or when A_DLY or a BIST pin is not a
constant. Before it runs, a multiplexer with a constant 0 or 1 input is
turned into the AND or OR gate it stands for, so that such a gate fails as
well. Only two-input multiplexers are rewritten, so the A_BM select keeps
its constant default of all ones and passes.
Copies of the tree outside the repository, each with one fault, failed as
listed below, and a copy without a fault passed.

=============================== =============================================
Test that failed                Fault
=============================== =============================================
Multiplexers only               A_WEN as ``en_i && we_i`` in ``nvp_ram_1p``
Multiplexers only               ``en_i`` of the wrapper as ``core_slot_q ?
                                core_en_q[m] : 1'b0``
Multiplexers only               Address select on ``phase_q != 2'd0`` in
                                place of ``core_slot_q``
No multiplexer feeding another  A second multiplexer on ``axi_we`` in front
                                of the address select
No input port in the cone       Core write data from ``core_wdata_i`` in
                                place of ``core_wdata_q``, in a copy
                                without the first check, which fails on it
                                first
BIST and delay pins constant    A_BIST_EN from ``en_i``
A_CLK is ``clk_i``              A_CLK as ``clk_i && en_i``
=============================== =============================================

A third check covers the reset rule. It takes the cone back from every macro
input pin but A_CLK and A_MEN, stopping at flops and macros like the other
two, and fails when the cone holds a flop with an asynchronous clear, set or
load (a ``$adff``, ``$aldff`` or ``$dffsr`` cell of any variant). It also
requires such flops in the cone of A_MEN, so that it cannot pass on an empty
selection. A clear on the slot select, the core stage's pin flops,
``read_en_q``, ``write_en_q``, ``row_q``, ``entry_q`` or the write ring makes
it fail and lists the flop.

``unit-tcm`` (``dv/unit/tcm``) drives the slave from its own AXI master and
checks it against a byte-level memory model, with core traffic in another
region checked against the same model. The core checks follow the frame
counter of the specification: no grant in phase 3, every request granted in
the other phases, a store written at the end of the cycle after its grant and
read data exactly two cycles after the grant. It covers random bursts, sizes, strobes
and IDs, backpressure on every channel, WRAP and FIXED, refused beats and
refused bursts (FIXED of 17 and 256 beats among them), exclusive accesses, a
core write and an AXI write to one word, and the measured rates above. A
pipelined part sends random bursts with the addresses running ahead of the
data and responses, checks the handshake rules of the specification at every
cycle, and reaches ten open bursts in each direction. The reset case hits a
read and a write burst in the middle, each with one more burst accepted
behind it, holds AW, W and AR through the reset and checks that
nothing is taken at the first edge after it, that AW and AR are taken at the
second and that W is taken at the third. When ``rst_ni`` falls, every macro
must have A_MEN low and its other input pins at the values of the last clock
edge.
INCR bursts that
carry out of bit 31 come both as directed cases (two 8-byte beats and four
4-byte beats at 0xFFFFFFF8, sixteen 1-byte beats at 0xFFFFFFFA, 256 8-byte
beats at 0xFFFFFC00) and now and then among the random bursts, and a read of the
bottom 1 KiB of the TCM afterwards shows that none of them wrote there. The
handshake checks include the ready rules in cycles in which the valid is low.

Timing
------

``make synth UNIT=nvp_tcm`` gives 50,072 cells, 3,050 of them flops, beside
the 32 macros:

======================================== =======
Part                                     Cells
======================================== =======
nvp_tcm itself (core stage, selects)     17,017
nvp_tcm_axi itself (plan)                10,967
nvp_tcm_axi_read with its generator      12,869
nvp_tcm_axi_write with its generator     9,155
nvp_ram_1p wrappers                      96
======================================== =======

The write data select is the largest part of nvp_tcm itself. It is one
parallel case of the eight ring entries with the core's word as default,
which the flow's ABC area script maps into NAND gates and inverters, about
ten cells for each of the 576 selected bits. The standard cells take
554,470 um2 (the chip area of ``synth_stat.txt`` less the 32 macros). In the
whole design ``make synth`` counts the unit's cells under "Measured results"
of the README.

No path runs from an input of nvp_tcm to a macro pin in one cycle. The
requests of nvp_lsu reach only the grant gates and the core stage, and the
grant goes back to nvp_lsu through one AND gate per bank.

Core read data leaves the unit late in the cycle, most of the delay being the
macro's access time, so nvp_lsu has only part of the period for it. In ``make
synth`` a macro takes 7.14 ns from its clock to ``A_DOUT``, and the worst path
from a macro into the load return registers of nvp_lsu had +6.400 ns of setup
slack at the slow corner, before placement and with no wires. The figure is
from an earlier tree without the core register stage, which is not on this
path.
