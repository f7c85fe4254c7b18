Load-store unit and TCM
=======================

nvp_lsu runs the element groups of VLD and VST, one group per cycle, against
the 128 KiB TCM in nvp_tcm. A group gets its eight addresses, is checked as a
whole, and only then moves data. Loads go straight into per-bank queues and
come back through a return buffer that writes the register file in program
order. Stores wait in a store buffer until the horizon lets them write, and
then drain into the same queues.

Pipeline
--------

============== ================================================================
Stage          Work
============== ================================================================
Accept         Lane offsets (lane times stride, or the index vector), buffer
               end ``BASE + LENGTH`` and eight times the stride
Address        Group base plus offsets, circular wrap, running group base
Check          Alignment, range, regions, circular bound, watchpoints, word
               range of the group. The result goes out on ``clear_o``
Queue entry    A load group reserves room in the bank queues and takes a
               return slot. A store group takes a store buffer entry
Bank           Each bank offers its oldest word to nvp_tcm every cycle
TCM            nvp_tcm holds the granted word in its register stage, drives
               the macro from there, and returns load data a cycle later
Return         The oldest return slot writes the register file
============== ================================================================

A load that is never stalled asks for its register write seven cycles after
its operands were accepted, two of them in nvp_tcm. Stages hold their group while the next one is busy,
so ``opnd_ready_o`` falls only when the check stage cannot empty.

Address generation
------------------

We keep a running group base per instruction. The first group starts at X
(``disp.addr``), and each later group starts eight strides further on, so an
element address is one add of the group base and a lane offset. Indexed groups
always use X as the base. Non-circular addresses wrap modulo 2^32.

With CIRC the sum is wrapped once into ``[BASE, BASE+LENGTH)``. Because the
bound requires ``8 * |stride| <= LENGTH`` and X inside the buffer, one
conditional subtraction or addition of LENGTH is always enough, for the
elements and for the next group base alike. For example, with BASE 0x1000,
LENGTH 32, stride 4 and X 0x1010, group 0 reads 0x1010 to 0x101C and then
0x1000 to 0x100C, and group 1 starts again at 0x1010.

The wrap is chosen before the sum is known. We subtract the group base from
the buffer end and from BASE once per group, and each lane compares its
offset with these two distances. The lane then adds the group base, its
offset and either minus LENGTH, LENGTH or zero in one three-input add, which
is also the whole address of a non-circular lane.

Checks
------

Every active lane (below VL) is checked. A lane fails protection when its
address is misaligned, at or above 0x20000, inside an enabled region that
denies this kind of access, or when the circular bound does not hold. The
circular bound is a property of the instruction, so when it fails every active
lane fails. A lane hits a watchpoint when the watchpoint is enabled for this
kind of access and ``((A ^ ADDR) & MASK) == 0``.

Alignment and range win over a region or a watchpoint in every lane, so the
region and watchpoint compares only need to be right for an aligned word
inside the TCM. Each lane therefore compares only its word address (A[16:2])
with bits 16 to 0 of BASE and LIMIT and bits 16 to 2 of ADDR and MASK, and
the other register bits are folded in once per region or watchpoint. For
example, a region whose BASE is 0x20000 or more can never refuse a lane, and
one whose LIMIT is 0x20000 or more refuses every word from BASE up.

The report names the lowest failing lane. In that lane protection wins over a
watchpoint, and the detail is the first of these that applies:

======== =========================
Priority Detail
======== =========================
1        ``NVP_FAULT_ALIGN``
2        ``NVP_FAULT_RANGE``
3        ``NVP_FAULT_REGION``
4        ``NVP_FAULT_CIRCULAR``
======== =========================

A group with a fault moves on with only the lanes below the failing one. They
wait behind the horizon and land once the trap has been taken. We drop every
later group of that instruction without a report. The checked groups wait in
a queue of eight in front of the bank queues and the store buffer, and the LSU
gives nvp_issue a credit for it (``issue_space_o``): a group issues only while
the groups in the collector, the address stages and this queue number fewer
than eight. The check stage therefore never waits for older stores to land,
and every issued group clears a few cycles after it issued, which keeps trap
entry short.

A squash holds the pipeline for one cycle and cuts the address and check
stages, the checked-group queue, the store buffer and the return slots with
``nvp_squash_mask``. Load words of squashed lanes that are already in the bank
queues are dropped there (see below), and a return slot with no lane left
retires without a write. A resumed
instruction starts at a later group, and the address stage finds its group
base by stepping from X once per skipped group. A watchpoint hit at the resume
element is dropped when ``disp.resume.suppress_watch`` is set.

Bank queues
-----------

Each of the 16 banks has a queue that holds four words. A group enters only
when every bank it touches has room for all of its words, counted against a
depth of eight, which is why that depth equals the lane count: with a stride
of 64 bytes all eight words land in one bank and must still fit an empty
queue. The group reserves this room in the cycle it enters, and then every
bank writes one word per cycle at its tail, so that each entry has a single
write port. A group that puts more than one word into a bank, or meets a bank
that already holds four words, keeps the rest in a spill register and writes
them over the next cycles, lowest lane first. When an indexed store writes
the same word from two lanes, the higher lane therefore lands last. While the
spill register is busy no other group enters.

Only one group per cycle enters the queues. A store drain goes first, since
the store buffer only holds work older than the group in the check stage.
nvp_lsu counts the words per bank of both candidates once, for the room
check, and hands the counts of the group that enters to the bank queues.

A unit-stride group covers eight consecutive words, so it touches eight
different banks and the next group touches the other eight. Each bank then
needs a word every other cycle and gets three cycles in four, and the stream
runs at one group per cycle without using the spill register.

Each bank offers its oldest word to nvp_tcm. A read also needs a port of the
return buffer, which has one per lane for each half of the banks (0 to 7 and
8 to 15). Of the banks in one half whose oldest words are reads for the same
lane, only the lowest sends its request, and the others wait a cycle. The two groups of a unit-stride stream that can meet at the
banks sit in different halves, so such a stream never waits here.

A load word whose lane has been squashed is dropped when it reaches the head
of its queue, in one cycle and without a TCM access. The bank looks the lane
up in the return slot of the word, which is safe because a slot is kept
until every word of its group has been dropped or has returned its data.

A granted read comes back two cycles after its grant, so the bank queues keep
the return tag of each granted read for two cycles, in ``sent_tag_q`` and
then ``ret_tag_o``, and hand it to the return buffer with the data.

Load return
-----------

A load group takes one of eight return slots when it enters the queues. Every
word request carries its slot and lane. Each lane of the return buffer has two
write ports, one for each half of the banks, and the data of a read goes
through the port of its bank's half straight into its slot and lane. The
oldest slot raises ``wrreq_o`` once all its lanes are in, each of its words
has returned or been dropped and ``nvp_may_write`` allows the group, and holds
it until ``wr_gnt_i``. A lane that was squashed after its read was granted
therefore holds the slot until that read is back, and no read is ever in
flight to a slot that has been reused. The grant of the last group of a load gives ``load_done_o`` in
the next cycle.

Store buffer and memory order
-----------------------------

A checked store group takes one of four entries with its data, lane mask, word
addresses and word range. The oldest entry drains when ``nvp_may_write``
allows its group and the bank queues have room. Entries drain in order.

Program order between loads and stores comes from two rules. A store drains
only after every older load group has entered the queues, because those loads
passed the check stage first and each bank serves its queue in order. A load
group whose word range meets any entry still in the store buffer waits in the
check stage until that entry has drained, and then queues behind its words.

The range compare is conservative. A widely scattered indexed store can hold
up loads that do not really overlap, which costs time but never correctness.

When the last group of a store drains, we note for every bank how many words
are queued up to and including it, and count these down as words leave the
banks.
The counts reach zero in the cycle after the TCM has taken the last word,
which is the cycle in which nvp_tcm writes it, and ``store_done_o`` is
registered from there. It therefore comes in the cycle after the words of
that store, and of everything queued before it, have landed. Stores report
done in program order. Up to four stores can wait for done at once.

A store word in the register stage of nvp_tcm has been taken but has not
landed. The bank queues remember each store word they were granted for one
cycle (``write_sent_q``) and count as empty only without one, so that
``quiet_o``, and with it STATUS.QUIESCENT, waits for the write itself.

``quiet_o`` is high when no group is in the pipeline, the bank queues and the
spill register are empty and no store word is on its way to a bank, no return
slot is live, and the store buffer and the done tracking are empty. ``busy_o`` is its inverse. Words of squashed loads
leave the bank queues at one per cycle and bank, so after a squash
``quiet_o`` rises at most eight cycles after all other work has landed.

TCM
---

Each bank is built from two 1024x32 macros. Word w is in bank ``w mod 16`` at
row ``w / 16``, and row bit 10 selects the macro. The testbench reaches word w
as ``g_bank[w % 16].g_macro[(w / 16) / 1024].u_ram.mem_q[(w / 16) % 1024]``.

A two-bit phase counter starts at 0 after reset and counts every cycle. Phase 0
of every four belongs to the AXI slave on every bank, whether it is used or
not. A core access is granted one cycle ahead of the bank access, so
``core_gnt_o`` is low in phase 3 and equals ``core_req_i`` in phases 0 to 2.
nvp_tcm registers the granted access and drives the macro from that register
in the next cycle, so a write lands at the end of the cycle after its grant,
and a read returns ``core_rvalid_o`` and ``core_rdata_o`` two cycles after its
grant. The AXI4 slave and its use of phase 0 are described in "TCM and AXI
slave".

Sizes
-----

================================ =====
Resource                         Size
================================ =====
Bank queue room, per bank        8
Bank queue words held, per bank  4
Return slots                     8
Store buffer entries             4
Stores waiting for done          4
================================ =====

Verification
------------

``make unit-lsu`` runs ``tb_lsu`` with nvp_lsu and nvp_tcm together. The
testbench keeps its own window and horizon, clears groups as they are
reported (holding some back for up to 40 cycles), stalls the write grant at
random, and compares every register write, every report and the final TCM
image against a model that runs the instructions in program order. Streams
mix unit-stride, strided (including strides of 0 and 64 bytes), indexed
(including repeated addresses) and circular accesses in both directions, with
many stores followed closely by loads of the same words. Store and load pairs
whose word ranges share only one end word check the edges of the overlap
compare.

The testbench also tracks the work it has handed in and checks ``busy_o`` and
``quiet_o`` every cycle: busy while any group or store is outstanding, quiet
once everything has finished and the input has been idle for four cycles. A
store word counts as outstanding until the end of the cycle after its grant,
when it lands, and ``store_done_o`` may come only after that. Every TCM cycle
is checked for the grant pattern (none in phase 3) and for read data exactly
two cycles after each read grant.

No load may ask for its register write sooner than the specified seven cycles
after its operands, and a directed case starts a lone load group once in each
phase of the TCM frame. Three of the four must ask after exactly seven cycles,
and the one whose words reach the TCM in phase 3 after eight. A
directed case holds a store in the buffer behind an older load and checks that
a younger load with masked lanes whose words all lie above the store still
reads the TCM during the hold, while a load that overlaps the store does not.

Squash phases run clean random traffic and squash at a random point drawn
from the testbench's seeded generator. The point is the horizon instruction,
at a group above every group it has cleared, with a random number of kept
lanes, and sometimes only the younger instructions go. The testbench takes
back the squashed stores from its memory model, youngest first, drops the
squashed register writes, reports and completions, reuses the squashed tags,
and counts kept lanes as cleared. It then waits until the unit is quiet and
checks that no squashed load read the TCM from the squash cycle on and that
the busy and quiet status followed the work. The TCM image and every register
write are compared as in the other phases.

Random squashes seldom land while load words wait in a bank queue, so a
directed case runs after all the random phases. It loads with a stride of 64
bytes, which keeps each group in one bank for about 12 cycles, and squashes a
few cycles after the first report. Half of the trials squash only this load
behind an older one that holds its clears, and the other half squash the held
load itself from group 0 on with its lower lanes kept. The dropped words must
never reach the TCM.

Fault scenarios cover every detail, watchpoints, protection over a
watchpoint in the same lane, a watchpoint in a lower lane than a protection
fault, and faults in lanes and groups other than 0. Two of them check the
register bits above the TCM: a region whose LIMIT lies past the TCM beside
one wholly above it, and a watchpoint that masks out the upper address bits
beside one that compares them and must never hit. Each ends with a check
that nothing of the faulting group or of younger instructions landed, and a
reset in the middle of that traffic. Before the TCM image is compared, the
older store words must all have landed. The alignment and range faults run
once more at the end with a refusing region over the failing word, so that
its lane always has more than one cause. The AXI slot is checked on every
cycle.

The streams below run with no operand gaps, no write stalls and no held
clears, and the testbench fails if they take longer than the limit.

============================================= ========== ==========
Unit-stride stream of 96 groups               Limit      Measured
============================================= ========== ==========
Loads                                         96 cycles  96 cycles
Stores                                        96 cycles  96 cycles
Loads and stores, alternating instructions    104 cycles 96 cycles
============================================= ========== ==========

The measured figures come from ``make unit-lsu``. The mixed stream can lose a
cycle when a store drain and a load group want the queues in the same cycle.

Strided streams are timed group by group at the operand port. Each stream is
24 VL-64 instructions of one stride, loads or stores, and every instruction
starts at the same address modulo 64 bytes, so that every group meets the same
banks. The strides are 1, 2, 3, 4, 8, 16 and 64 words in both directions, and
four more are drawn from -96 to 96 words on every run. The testbench works
out the figure from the banks of the stream's words by the rule in the
interface specification ("Load and store rates"), with 12 cycles for a group
whose eight words share one bank. Every span from the 32nd group on must then
take its group count times the figure to within four cycles, faster or slower.

During these streams the testbench offers a group only while
``issue_space_o`` is high, and the group waiting at the port counts in
``opnd_held_i``, as nvp_issue and the collector would do. We keep the credit
here because without it the unit also fills its store buffer at the start, and
a store stream with a stride of 2 words runs at one group per cycle until
about its 50th group. It then misses the four cycles by about two. With the
credit the worst span over seeds 1 to 60 was 3.67 cycles off, on the same
stores, in runs both with and without the register stage in nvp_tcm, which
adds latency only.

Area
----

``make synth UNIT=nvp_lsu`` counts 108,070 cells (12,815 flops), split as
below. The unit's cell budget is in the README under "Measured results".
These counts are from an earlier tree without the register stage in nvp_tcm,
which adds 128 flops to nvp_lsu_bankq (the second return tag of each bank and
one bit per bank each for a read and a write on their way to the bank), and
``make synth UNIT=nvp_lsu`` was not run on this tree.

==================== =======
Part                 Cells
==================== =======
nvp_lsu_bankq        25,031
nvp_lsu_check        24,717
nvp_lsu_return       23,461
nvp_lsu_agen         20,743
nvp_lsu_sbuf         8,575
nvp_lsu_store_done   1,712
nvp_lsu itself       3,831
==================== =======

The largest array the flow infers is the checked-group queue of nvp_lsu_check
(3,512 bits). The bank queues are registers per bank.

Reduced build
-------------

For layout the unit can also be built with ``Lanes`` set to 2 or 4. A group
then has ``Lanes`` elements, and every lane gets the same address adder,
circular correction, checks and return ports as in the eight-lane build. The
group-wide parts follow the smaller group: the group step is ``Lanes``
strides, the word range tree and the first-failing-lane search cover
``Lanes`` lanes, and the checked-group queue, store buffer entries and return
slots hold ``Lanes`` words. The 16 bank queues keep their room of eight and
their four words, and the return slots, store buffer entries and stores
waiting for done keep their numbers (the table under Sizes). The circular
bound stays at eight strides, which also covers the shorter group step. The
group records keep eight-lane masks, with the lanes past ``Lanes`` clear.

Only the eight-lane build is specified and tested. At two lanes, ``make synth
UNIT=nvp_lsu NVP_PARAMS="Lanes 2"`` counts 49,583 cells (6,723 flops):

==================== =======
Part                 Cells
==================== =======
nvp_lsu_bankq        19,272
nvp_lsu_agen         8,706
nvp_lsu_check        8,215
nvp_lsu_return       7,109
nvp_lsu_sbuf         3,747
nvp_lsu_store_done   1,708
nvp_lsu itself       826
==================== =======

At four lanes the same target with ``NVP_PARAMS="Lanes 4"`` counts 68,355
cells. From two to eight lanes the count grows by about 9,750 cells per lane,
which leaves about 30,000 cells in the parts that do not scale, so the
two-lane build stays above 40,000 cells. The bank queues are most of that
part, with 2,816 of their 3,202 flops in the 64 queue entries.

Limitations
-----------

- A resumed instruction spends one cycle in the address stage per group it
  skips.
- A group with several words in one bank holds the next group for a cycle per
  extra word, and a read waits while a lower bank of its half reads for the
  same lane. Strided and indexed streams with several words in a bank can
  therefore run below one group per cycle where the banks alone would keep up.
  Unit-stride streams are not affected. The rates are given in the interface
  specification under "Load and store rates".
- A group with all eight words in one bank needs the whole room of that bank,
  so it waits until the bank queue is empty and the bank idles for a cycle.
  Such a stream takes 12 cycles per group, where the bank alone would serve
  eight words in about 11.
- The unit testbench squashes but never resumes. Resume is covered at the top
  level by ``unit-trap_top`` and the trap cases (for example ``trap_r3`` and
  ``trap_r4``).
