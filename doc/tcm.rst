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

The slave plans each slot one cycle ahead:

======= ================================================================
Phase   Slave
======= ================================================================
3       Plan: choose the beats for the slot and register, per bank, the
        enable, read or write, row and write source
0       Slot: the banks are driven from those registers
1       Capture: read data is taken from the macro outputs into the read
        buffer
2       Nothing
======= ================================================================

Read data has to be captured in phase 1, because a core read in that phase
replaces the macro's output in the next cycle.

Within a frame the AXI access to a word comes first, so a core read in phases
1 to 3 sees an AXI write of the same frame. Seen from the ports the order of a
core access and an AXI access to the same word is free, because the master
cannot tell which frame carries its beat.

AXI slave
---------

``nvp_tcm_axi`` holds a read side (``nvp_tcm_axi_read``), a write side
(``nvp_tcm_axi_write``) and the slot plan. Each side serves one burst at a
time and has an address generator (``nvp_tcm_axi_addr``) that steps through
FIXED, INCR or WRAP addresses one beat per cycle. The generator also marks the
beats that are refused: every beat of a burst the slave cannot serve, and any
beat at or above 128 KiB. A refused beat needs no bank. On the read side it
still passes through the plan so that it returns in order, with zero data and
SLVERR, and on the write side it is accepted and dropped, and only sets the
error bit that BRESP reports.

Each buffer is a ring of eight 64-bit entries, 64 bytes in all, with three
pointers: the head (oldest entry), the plan pointer (oldest entry not yet
planned) and the tail (next entry to fill).

Read side. The generator fills a free entry with the next beat's address in
every cycle. At the plan the slave takes a run of unplanned entries from the
plan pointer, the banks read them in phase 0, and in phase 1 each entry takes
its 64-bit word from its bank pair. R returns entries from the head as they
fill. The first beat of a burst waits until four beats, or the whole burst,
are in the ring, because the first plan can catch fewer beats than the next
plan needs to arrive in time. After that the ring runs without gaps.

Write side. Each W beat takes the tail entry with its 64-bit word address, its
strobes cut to the beat's byte lanes, and its data. A beat of the same 64-bit
word as the newest entry merges into it, bytes by strobe, as long as it adds
no word half to the entry and the banks are not writing the entry in this
cycle. This is what keeps narrow and FIXED bursts at full rate: four one-byte
beats of one word become a single bank write. B is sent once the last beat is
in and the ring is empty.

Plan. The plan looks at the two runs of waiting entries, each oldest first.
One side has priority and takes its whole run. The other side takes its run up
to the first entry that needs a bank the priority side uses, and priority
swaps at every slot. The write run also stops at a bank it already uses,
which happens only when a narrow WRAP burst comes back to a word it has not
written yet. A run of at most eight consecutive beats of one burst never needs
one bank at two rows, so one row per bank is enough. Several read beats may
share one bank read, as the beats of a FIXED or narrow read burst do.

Rate
----

In steady state the read side plans four beats per slot and the write side
writes four, so a burst alone runs at one beat per cycle. The read pipeline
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
FIXED read, 64 beats of 2 bytes                    64
INCR read and INCR write together, 256 beats of 8  260 each
bytes each, same bank alignment
================================================== =====================

The last figure depends on how the two bursts fall against the slots. Started
in another phase, the same pair took 317 cycles for the read and 288 for the
write.

Reset
-----

The slave's control flops take the unit's internal reset. Its ready outputs
are the AND of the internal reset and the slave's state, so no channel takes a
transfer in reset and the first address handshake can happen in the first
cycle after it. The bank enables of the slot are gated with reset too, because
a simulation that starts in reset has no reset edge and the plan flops keep
their random start values until the first clock. A reset in the middle of a
burst drops it, and the master has to be reset with the unit.

Checks
------

The read and write sides carry assertions on every channel handshake: valid
held until ready, payload stable while waiting, WLAST on the last beat, R and
B only inside a burst and one B per burst. The plan asserts that a bank is
read or written but not both, that no bank is needed at two rows, and that
the banks are enabled only in phase 0.

``unit-tcm`` (``dv/unit/tcm``) drives the slave from its own AXI master and
checks it against a byte-level memory model, with core traffic in another
region checked against the same model. It covers random bursts, sizes, strobes
and IDs, backpressure on every channel, WRAP and FIXED, refused beats and
refused bursts, exclusive accesses, a core write and an AXI write to one word,
the measured rates above, a reset in the middle of a read and a write burst,
and address handshakes in the first cycle after that reset.

Timing
------

Most of the unit's cells are in ``nvp_tcm_axi``. Core read data leaves the
unit late in the cycle, most of the delay being the macro's access time, so
nvp_lsu has only part of the period for it.
