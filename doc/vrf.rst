Register file (nvp_vrf)
=======================

The register file holds 32 registers of eight element groups in every lane.
Each lane has four banks, and each bank is one ``nvp_ram_2p`` of 64 words of
32 bits with one read port and one write port. Group g of register r is placed
in bank (r+g) mod 4 at word 2r + g/4. All lanes read and write the same bank
word in the same cycle, so one read arbiter and one write arbiter serve the
whole file. For example, group 5 of v3 is in bank 0 at word 7, and group 6 of
v3 is in bank 1 at the same word.

Both arbiters work on the requests of the current cycle, and what they grant
is held for one cycle in a row of bank registers before it reaches the RAMs.
Every input pin of every macro is driven straight from one of these flops. The
macros ask for 0.83 to 0.94 ns of hold on their pins, and we keep that hold
repair off the same-cycle paths that run from the request ports to
``wr_gnt_o`` and ``rd_issued_o``.

=================== =============================================================
File                Contents
=================== =============================================================
nvp_vrf.sv          Banks (``g_lane[l].g_bank[b].u_ram``), bank registers,
                    ``wrdone_o``, the two arbiters, the five collectors and the
                    read/write conflict check
nvp_vrf_read.sv     Read arbiter and the record of operands already granted
nvp_vrf_collect.sv  Operand collector of one unit (three group entries), sized
                    for the operands and fields of that unit
nvp_vrf_write.sv    Write arbiter and lane write enables
=================== =============================================================

Reads
-----

A request from ``rdreq_i[f]`` has up to four operand reads: VS1, VS2, VS3 and
the element operand. The element operand is read only when ``elem_en`` and
``grp.first`` are both set. Every bank gives its read port to the oldest unit
that still needs an operand from it, using ``nvp_older`` on the request tags.
When two operands of one request sit in the same bank they go in the order
VS1, VS2, VS3, element, one per cycle. Different banks are granted in the same
cycle, so a request whose operands are in different banks and that meets no
older request issues in one cycle.

The arbiter remembers which operands of the current request have been granted.
``rd_issued_o[f]`` pulses in the cycle the last one is granted, and the
record is cleared for the next request, which nvp_issue presents in the
following cycle. A request with no operand reads issues as soon as its unit
has room for one more group.

A request may be withdrawn after some of its grants but before it issues. This
happens only during a trap entry, when nvp_issue stops an instruction that can
trap (see "Issue and commit", section "Squash and resume"). The arbiter then
drops the grants it recorded, and the collector gives back the entry the request had
taken. ``rd_started_o[f]`` falls in the cycle after the withdrawal, and a later
request starts again from its first operand.

Collectors
----------

Each unit has a collector with three entries. A request takes an entry with
its first grant, and the bank data of every grant is written into that entry
when it leaves the RAM. Each operand place has one bank select in front of the
entries, which all of them share.

The collectors only hold what their unit can use. The decoder gives VS3 reads
to MAC, FMA and rotator instructions alone, and element operands to MAC and FMA
alone, so the permute and load/store collectors keep two operands and the
rotator collector keeps three without an element. Their other operand outputs
read 0. An instruction that reads an element operand never reads VS2, so the
element's whole bank row lands in the VS2 place of the entry and the lane is
picked on the way out. ``opnd_data_o[f][1]`` of such a group therefore shows
that row, which the unit does not use. Each entry also keeps only the fields of
``grp.disp`` that nvp_issue sends to that unit (see "Issue and commit",
section "Group requests"). The entry becomes valid on ``opnd_valid_o[f]`` once
its last operand has landed (see "Timing") and stays there, unchanged, until
``opnd_ready_i[f]`` takes it.

A unit without a free entry gets no grants for a new request, so read data
always has a place to land. A request that already holds an entry keeps
competing while its unit stalls. An entry that the unit takes in the current
cycle counts as free, because data granted now lands only after that edge.
This is what lets an always-ready unit issue one group per cycle with three
entries: one group waits at the output while the two issued after it are on
their way. With two entries such a unit would get two groups every three
cycles. It also means that ``opnd_ready_i`` reaches the grant logic and
``rd_issued_o`` in the same cycle, so units should drive ``opnd_ready_o`` from
a register or from a short path.

==================== ==================================================
Operands of a group  Cycles from the request to ``rd_issued_o``
==================== ==================================================
All in other banks   1, when no older request needs those banks
Two in one bank      2
No operand reads     1, when the unit has room
==================== ==================================================

A squash marks every entry whose group loses all its lanes, including entries
whose reads are still on their way, and a marked entry leaves without showing
``opnd_valid_o`` once it is full and at the head. A withdrawn request gives its
entry back at once. Its reads may still land in that entry after the
withdrawal, but the next request cannot start before the cycle after it, so
its own reads land later and overwrite what it uses.

Timing
------

The table counts cycles from a grant in cycle 0. Reads and writes both take
one cycle in the bank registers.

===================================================== =====
Event                                                 Cycle
===================================================== =====
Read grant, and ``rd_issued_o`` with the last one     0
Read at the RAM pins (A_MEN, A_REN, A_ADDR)           1
Read data leaves the RAM                              2
``opnd_valid_o``, counted from the last read grant    3
``wr_gnt_o``                                          0
Write at the RAM pins (B_MEN, B_WEN, B_ADDR, B_DIN)   1
``wrdone_o``                                          1
===================================================== =====

``wr_gnt_o`` is a same-cycle answer to ``wrreq_i``, and so is
``rd_issued_o`` to ``rdreq_i`` and ``opnd_ready_i``. ``wrdone_o`` comes from
the bank registers, with no path from any input. It reports a write in the
cycle the write is at the RAM pins, and the register and group are worked out
from the bank and the word held there. ``wr_busy_o`` is high while a granted
write is held in the bank registers. nvp_top counts it as work in flight for
STATUS.QUIESCENT and STATUS.IDLE. A reset clears the bank register enables, so
a write granted in the cycle before a reset may be lost, like every request
that the reset drops.

Bank registers
--------------

=================== ============ ===============================================
Register            Reset        Drives
=================== ============ ===============================================
``rd_en_q[b]``      0            A_MEN and A_REN of the eight macros of bank b
``rd_word_q[b]``    none         A_ADDR of bank b
``wr_en_q[b]``      0            ``wrdone_o[b].valid`` and ``wr_busy_o``
``wr_word_q[b]``    none         B_ADDR of bank b, ``wrdone_o[b]`` register and
                                 group
``wr_lane_en_q``    0            B_MEN and B_WEN, one per bank and lane
``wr_data_q``       none         B_DIN, one word per bank and lane
=================== ============ ===============================================

The other macro pins are tied (A_WEN and B_REN low, A_DIN to 0, A_DLY and B_DLY
high) or are the clock. The word and data registers load every cycle, and they
hold 0 when nothing is granted.

Writes
------

Each bank takes one write per cycle. The binary32 port wins every bank it
asks for, and otherwise the oldest of the ``wrreq_i`` ports that target the
bank wins. ``wr_gnt_o[p]`` is high in the granting cycle, and ``wrdone_o[b]``
reports the register and group when the write reaches the RAM. Only lanes
whose ``mask`` bit is set are written. The two rotator ports carry the same
tag but write neighbouring registers of one group, which always sit in
different banks. Where tags are equal the lower port index wins, only to keep
the order total.

The binary32 port goes first because of trap entry. A binary32 instruction
with a trap enabled clears each group as it enters the WR queue of nvp_fma,
the groups behind a full queue wait unchecked, and a trap entry waits for
every issued group of the horizon to pass its checks. Under age order an older
rotator instruction, which writes two registers every other cycle, can take
the bank of the binary32 head on every second cycle and halve the binary32
rate for as long as it runs. For example, a rotator writing v7 and v8 at
group g while a VFADD into v6 writes group g+2 meets it again two cycles
later at the next bank. The entry bound of 32 cycles has no room for the
delay this adds to the last clears. With the binary32 port first, the WR head
waits only for the horizon, and the other units absorb the stall in their own
output queues. The binary32 stream takes one bank per cycle at most, so the
other ports keep the other three banks, and a write into the bank that the
binary32 stream holds waits until the stream moves on. A stream stays in one
bank only while its instructions are one group long and write registers that
share that bank, and a register is written again only after its last write
has set its ready bit, so such a run is short. No test measures the longest
wait.

Read and write of one word
--------------------------

The banks return X when the same word is read and written in one cycle. Reads
and writes take the same extra cycle in the bank registers, so a read and a
write meet at a RAM exactly when they were granted in the same cycle. A read
granted one cycle after the write of its word, or later, returns the new data.
The scoreboard rules of nvp_issue never grant both in one cycle, because a
group is read only while its ready bit is set and written only while it is
clear. They also leave one more cycle than the banks need, because the ready
bit is set by ``wrdone_o`` when the write reaches the RAM and counts from the
cycle after that. We check the rule with an assertion on the bank registers in
nvp_vrf, whatever the write mask, and the RAM model checks it again per lane.

Elaboration check
-----------------

``make elab`` reads nvp_vrf once more as its own top, with the macros as black
boxes from their liberty files, and fails when the input cone of any macro
input pin other than the clocks, or of ``wrdone_o``, reaches an input port of
nvp_vrf. The cones stop at flops and at the macros. It also checks that all 32
macros are there. A copy of the RTL with B_DIN driven from the write
arbiter's output made the check fail with ``selection is not empty``,
listing ``wr_data_i`` and ``wrreq_i``.

Area
----

``make synth UNIT=nvp_vrf`` counts 93,777 cells, 13,025 of them flops, which
is 23,777 cells over the unit's budget of 70,000. The 32 bank RAMs are macros
and are not counted. On an earlier tree, without the bank registers and the
third collector entry, the unit had 66,700 cells (7,925 flops).

======================== ====== ===========
Part                     Cells  Before
======================== ====== ===========
Collector, MAC           18,413 12,531
Collector, FMA           18,355 12,521
Collector, rotator       17,447 11,852
Collector, permute       13,048  8,953
Collector, load/store    14,082  9,497
Read arbiter              1,278  1,278
Write arbiter             9,510  9,548
Bank registers and rest   1,644    520
======================== ====== ===========

Nearly all of the growth is the third collector entry. It holds 13 operand
places of 256 bits across the five units, and each stored bit costs about
eight cells: the flop, a hold multiplexer (the library has no flop with an
enable), its share of the output multiplexer and the buffers of the enables.
The entry count grows from two to three, so every collector grows by half. The
bank registers add 1,112 flops.

Output bits that are always 0 each cost one buffer, because the flow drives
every port bit from its own cell. The permute collector has 471 of them, on the
fields and the operand it never uses, since the port list of nvp_vrf keeps
every field for every unit.

Assertions
----------

============================== =====================================================
Assertion                      Meaning
============================== =====================================================
``RequestStable``              A read request with grants holds until
                               ``rd_issued_o`` or is withdrawn, a write request
                               and its data hold until ``wr_gnt_o``
``OutputStable``               A valid operand group holds until it is taken
``GrantValid``, ``IssueValid`` No grant or issue for an invalid request
``OneReadPerBank``,            At most one read and one write per bank and cycle
``OneWritePerBank``
``FmaNeverWaits``              A binary32 write request is granted in its cycle
``NoOverflow``                 A new request starts only when its collector has room
``ReadTagsDistinct``           Two valid read requests never carry the same tag
``SameWordReadWrite``          No read and write of one bank word in one cycle at
                               the bank registers
``ThirdInSet``,                Only MAC, FMA and rotator requests read VS3, only
``ElementInSet``,              MAC and FMA requests read an element, and never
``ElementWithoutSecond``       together with VS2
``UnitFields``                 A request carries only the fields of its unit
``CancelHeld``                 A withdrawn request held a collector entry
``PopHeld``, ``EntryInRange``  A collector only frees entries it holds, and its
                               entry pointers stay below three
============================== =====================================================

Unit test
---------

``make unit-vrf`` runs ``dv/unit/vrf/tb_vrf.sv``. The testbench keeps its own
model of the register contents and drives all five read ports and all six
write ports with random requests. Tags are drawn from the 16 live tags above a
base that moves forward once no request holds it. The testbench keeps its
requests legal the way nvp_issue would: a word is reserved from the moment a
write is requested until it is granted, a read may only name words that are
not reserved, and a word stays pinned from the read request until it issues.
A read of a word can therefore be granted in the cycle after its write grant,
one cycle earlier than the scoreboard of nvp_issue allows, which is the closest
spacing the banks accept.
Every register is first written through the write ports, so no read returns X.
Each unit's requests use only the operands and ``grp.disp`` fields of that unit.

Every cycle the testbench checks the write grants exactly against the rule
above, the binary32 port first and otherwise the oldest request per bank. In
the next cycle it expects ``wrdone_o`` to report each granted write and the
bank write port of every lane to carry it, with the lane enables of the mask,
the word and the data, and nothing else. The model takes the write in that
cycle. The read grants are taken from the read arbiter's bank outputs, because
the bank ports show them one cycle later. From
them the testbench works out which operand each grant served and fails if that
is not the first waiting operand of a valid request in that bank, or if an
older request that surely has room also waited for the bank. A request surely
has room when it already has grants or its unit holds no group. A bank that
stays idle while such a request waits is an error, and so is an issue that
does not match the last grant. In the next cycle the read port of the bank
must show the granted word in every lane, and no read where nothing was
granted. Every group handed to a unit is compared with the model contents at
the time it issued. After each phase the whole file is compared with the model
by backdoor. Writes granted in the cycle before the reset of the reset phase
never reach the model, because the reset clears them in the bank registers.

In the squash phases the testbench also squashes at random points and withdraws
requests that hold some of their grants. A squash is drawn only when no request
holds grants, and every request is withdrawn in that cycle, as nvp_issue does.
The trap tag is one of the 16 live tags, the trap group is random and the kept
lanes are the ones below a random lane. The testbench applies the squash to its
own queue of issued groups: older tags keep their groups, the trapping tag keeps
its lower groups and the kept lanes of the trap group, and everything else is
marked squashed. A squashed group must leave its collector without showing
``opnd_valid_o`` when it reaches the head, and a trimmed group must show the
reduced mask.

=========================== =========================================================
Phase                       Traffic
=========================== =========================================================
Fill                        Every group of every register written with all lanes
Random                      20,000 cycles, moderate load, units ready 70% of cycles
Contention                  10,000 cycles, all ports busy, units ready 25% of cycles
Reset                       Reset in mid-traffic, then 5,000 random cycles
Squash, two seeds           10,000 cycles each, squash in 2% and withdrawal of a
                            half-granted request in 3% of cycles
Rate, three banks           MAC alone, VS1 to VS3 in three banks, 200 groups in 200 cycles
Rate, two units             MAC and FMA on disjoint bank pairs, 200 groups each
Rate, one bank              MAC with VS1 and VS2 in one bank, 100 groups in 200 cycles
Binary32 beside rotator     The binary32 port writes a group per cycle while the
                            rotator ports write with an older tag every other cycle,
                            one bank ahead. All 64 binary32 writes must be granted
                            in 64 cycles, where age order would give 32
=========================== =========================================================

The test fails when a coverage count stays at zero: contended banks, requests
issued over several cycles, requests without reads, element reads, two
operands in one bank, a stalled unit, contended write banks, binary32 writes
granted ahead of an older port, masked writes, squashes, squashed groups,
trimmed groups and withdrawn requests.

To keep every bank read traceable to one request, the random traffic never
lets two units wait for the same register group at once. Two operands of one
request may name the same group.
