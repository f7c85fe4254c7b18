Fixed-point unit (nvp_mac)
==========================

nvp_mac runs every UNIT 1 instruction, one element group per cycle. Each lane
has a 32x32 signed multiplier made of the four products of its 16-bit halves,
one ALU for the element operations, eight 80-bit accumulator entries with one
adder, and one readout stage that shifts, rounds and saturates. A Q15 pair goes
through the same logic as a Q31 element, with the carries cut between the
halves. All lanes share one control pipeline, so a group moves through the
unit as a whole. We keep the accumulators in flops rather than RAM because the
accumulate stage reads, adds and writes an entry in one cycle.

=================== ============================================================
File                Contents
=================== ============================================================
nvp_mac.sv          Decode, second operand choice, stage control, skid register,
                    M2 queue control, lane control words, write request,
                    ``done_o`` and ``sat_set_o``
nvp_mac_pkg.sv      Control words handed to the lanes
nvp_mac_lane.sv     Data registers of one lane, the M2 queue entries, the
                    accumulate adder and the accumulator entries
nvp_mac_mul.sv      Products of the halves (M1) and their sum (M2)
nvp_mac_booth.sv    Radix-4 Booth rows in a Dadda tree, for one product or the
                    sum of two
nvp_mac_alu.sv      Add, subtract, compares, min, max and logic on one Q31
                    element or one Q15 pair
nvp_mac_round.sv    Right shift with rounding, then saturation or wrap
nvp_mac_add.sv      Brent-Kung adder used by all of the above
=================== ============================================================

Pipeline
--------

============ ===================================================================
Stage        Work
============ ===================================================================
OP           Operands a, b and c of the accepted group. b is already chosen
             (VS2, S0 or the element operand)
M1           Three Booth trees for the products of the halves, or the ALU
             result in their place
M2           Sum of the products into the 64-bit product, written into a
             queue of five entries
AC           Takes the head of the M2 queue once the horizon allows it, reads
             the accumulator entry, adds, and writes the entry back for lanes
             in the mask
RS           Readout of the AC value to a Q31 element or a Q15 pair, held as
             the register write request until ``wr_gnt_i``
============ ===================================================================

A group accepted in cycle t is checked against the horizon in cycle t+3 and
asks for its register write in cycle t+5 when nothing stalls. ``done_o``
follows one cycle after the last group's write is granted. A group without a
register write (VMAC and its kind without WB) still passes RS, so ``done_o``
always comes in program order.

Each stage loads when the next one is empty or moving on, so a bubble closes
up behind a stall. The chain starts at ``wr_gnt_i`` and at the horizon check
in front of AC. A skid register in front of OP takes the group that arrives
while OP is stuck, and ``opnd_ready_o`` is simply the skid register being
empty. This keeps ``wr_gnt_i`` and ``horizon_i`` off the path into the
register file's read grants. After a stall that reaches OP, one cycle is lost
while the skid register drains.

M2 queue
--------

The horizon check is made on the head of the M2 queue. While the head waits,
M1 keeps pushing groups in behind it, so the multiply stages and
``opnd_ready_o`` keep going. Once the horizon moves, AC takes one group per
cycle from the head. At full rate the queue holds one group, and a hold of up
to four cycles leaves ``opnd_ready_o`` high. A longer hold fills the queue and
stalls M1.

The groups taken in during a hold stay in the queue until a bubble in the
input lets it empty, so the hold turns into extra latency rather than lost
cycles. This matters in the Q31 FIR kernel, where each VMAC is younger than the
load that follows it and reaches the horizon check a few cycles before that
load has cleared. Without the queue the unit would refuse its input for those
cycles on every tap.

The queue is a ring of five entries with one-hot read and write pointers. An
entry loads only from M1, and the head reaches AC through one AND-OR select
on the read pointer, so ``horizon_i`` drives load enables and never a data
select. A push is allowed in the cycle the head leaves, even with the queue
full, and then goes into the slot being read. A lane's entry holds the 64-bit
value and the c operand (VSHR puts its b operand there, because it has no c).

Multiplier
----------

The operands are split into 16-bit halves. A low half gets a seventeenth bit
that is its sign in Q15 format and zero in Q31 format, so that it counts as
unsigned in a Q31 product. M1 forms three sums of products, each in its own
tree, and registers them.

=================== ========================= =================================
Tree                Q31                       Q15 pair
=================== ========================= =================================
high x high         Weight 2^32               High half product
low x low           Weight 1                  Low half product
high x low plus     Weight 2^16               Not used (set to zero)
low x high
=================== ========================= =================================

In Q31 format high x high and low x low do not overlap, so M2 only adds the
cross sum, shifted by 16, to their concatenation. For a Q15 pair the two
products already are the two halves. Every value leaves M2 as a 64-bit field,
a sign-extended Q31 product or two sign-extended 32-bit halves, and AC widens
it to the accumulator layout.

Each tree takes radix-4 Booth digits of b. A digit picks 0, a or 2a and may
negate it, so a 17-bit b gives nine rows instead of seventeen. A negated row is
the inverted row plus one, and the one is a bit of its own in the row's lowest
column. The top bit of each row is inverted and one constant is added for all
rows, which spares the sign extension of the rows. The bits are then counted
by column and brought down to two rows by Dadda's method, where a column only
takes a full or half adder when it is above the height of the step (down
through 9, 6, 4, 3 and 2). The adders are worked out by constant functions from the widths, so
the tree is a plain netlist for both simulation and synthesis.

We write every adder of the unit as a Brent-Kung tree (``nvp_mac_add``)
because the flow maps ``+`` to a Kogge-Stone adder, which takes more cells and
is not needed at 64 MHz. Where a Q15 pair shares an adder with a Q31 value, a
spare bit position between the halves either passes the carry (1 and 0) or cuts
it and gives the high half its own carry-in (the carry-in on both inputs). The
ALU, the AC adder and the rounding increment use this.

Element operations
------------------

The ALU works on a and b in M1 and leaves its result in place of the products.
It has one 32-bit adder with a spare pair of bits between the halves, for VADD,
VSUB and the compares. The sign of a - b with one bit more is the signed
less-than, which also picks the result of VMIN and VMAX. Results are
sign-extended like products, so VADD and VSUB saturate in the same logic as a
readout, and compares, min, max and logic results always fit.

Three operations use the datapath differently.

========= =====================================================================
Function  Done as
========= =====================================================================
VSHL      The product of a and -2^k, negated in AC. -2^k is a run of ones from
          bit k up (per half for Q15) and is in range for every k, where 2^31
          and 2^15 are not. For example, a = 3 and k = 2 give -12 in M2 and 12
          after AC
VABS      a as it is, negated in AC for each half whose value is negative
VSHR      a as it is. AC takes the shift from the lane's own b operand
========= =====================================================================

Accumulators
------------

Element 8g+l of accumulator vector a is entry (a+g) mod 8 of lane l. The
entry number is the 3-bit sum of ACC and the group index, worked out at
decode. For example, group 6 of vector 3 is entry 1, and at VL 8 vector a is
entry a only. A Q15 pair uses bits 39:0 for the low element and 79:40 for the
high element.

The AC adder is one 81-bit adder with the spare bit at position 40. A
subtraction inverts the added value and sets the carry-in of each half. The
adder input is chosen by the function.

================ ================= ==========================================
Function         Base              Added
================ ================= ==========================================
VMAC             Entry             Product
VMSU             Entry             Minus the product
VMACS            Zero              Product
VMACR            c times 2^F       Product
VMSUR            c times 2^F       Minus the product
VRDACC           Entry             Zero (the ALU gives zero for it)
VSHL             Zero              Minus the product
VABS             Zero              The value, or minus it where negative
Others           Zero              ALU result
================ ================= ==========================================

The entries are architectural data and are not reset.

Readout
-------

RS shifts its value right by n = F + SHIFT for VMUL, VRDACC and a WB readout,
by k for VSHR, and by zero for every other element operation. SHIFT is signed,
so n runs from 0 to 62 in Q31 and from 0 to 46 in Q15. For example, a Q2.30
coefficient times a Q31 sample is read out with SHIFT -1, which gives n = 30.
Decode rejects a readout with n below 0, so the unit never sees one. Both
decode and nvp_mac work out n with ``nvp_readout_shift`` from the package,
and nvp_mac sets it to zero for a function that does not read out, where
SHIFT has no effect.

AC works out the shift of each half and registers it with the sum, so the
shifter starts from a register. One 80-bit shifter of six stages serves both
formats. For a Q15 pair each half shifts by its own amount, and the low half
fills with its own sign instead of taking bits from the high half. The unit
carries n in 6 bits from its own decode to RS. It took 7 bits and a seventh
shifter stage while SHIFT was unsigned and n could reach 94. Note that F plus
a zero-extended SHIFT gives the same 6 bits, because every legal n is below
64, so only decode and ``OpndReadoutShiftLegal`` read the sign.

The half bit (the bit just below the result) and the sticky bit (any bit below
that) are picked from the value before the shift, by comparing each bit's
position with the shift. Past the top of the value the half bit is a copy of
the sign. Only a Q15 half can get there, because its n reaches 46 on a 40-bit
half. At n = 0 both bits are zero, so no mode rounds. The increment for each
rounding mode is listed below.

============ ======================================================
Rounding     Increment
============ ======================================================
Floor        0
Half up      half
Half even    half and (sticky or the result is odd)
Toward zero  value negative and (half or sticky)
============ ======================================================

Only the low 32 (or 16) bits get the increment. The result fits when the bits
above it are copies of its sign after the increment's carry. With a carry that
means all of them but the lowest are set, so the maximum plus one does not fit
and the minimum minus one does, because the increment brings it back to the
minimum. For example, a Q31 readout of -2^31 - 0.5 LSB with half up gives
exactly -2^31 and sets no flag.

Outputs
-------

================ ===============================================================
Output           Behaviour
================ ===============================================================
``wrreq_o``      Valid while RS holds a group that writes VD. Tag, VD, group
                 and the lane mask, stable with ``wr_data_o`` until granted
``done_o``       One pulse per instruction, in the cycle after its last group
                 leaves RS
``sat_set_o``    One pulse in the cycle after a granted write in which a lane
                 of the mask saturated
``busy_o``       Any stage, M2 queue entry, the skid register or a pending
                 pulse is valid
================ ===============================================================

Every accumulator update and register write of a group waits for
``nvp_may_write`` on its tag and group, checked once in front of AC. Because
permission never goes away, RS does not check it again. In a squash cycle the
stages up to M2 stand still and their groups are cut in place with
``nvp_squash_mask``. The squash keeps the oldest groups, so the surviving M2
entries still run from the read pointer, and the write pointer moves back to
the slot after the last of them. AC and RS only hold groups that passed the
horizon.

Assertions
----------

============================ ===================================================
Assertion                    Meaning
============================ ===================================================
``WrReqStable``              A write request and its data hold until granted
``WrReqAllowed``             No write request ahead of the horizon
``AccWriteAllowed``          No accumulator update ahead of the horizon
``GntOnlyOnRequest``         No grant without a request
``SquashKeepsAcRs``          A squash never cuts a group in AC
``M2NoOverflow``,            The M2 queue is never pushed when full without a
``M2NoUnderflow``            pop, and never popped when empty
``M2PointersOneHot``,        The pointers are one-hot, the write slot is free
``M2WriteSlotFree``,         unless the queue is full, the head is valid
``M2HeadFirst``,             whenever any entry is, and the pointers meet only
``M2PointersMeet``           when the queue is empty or full
``M2HeadStable``             A waiting head does not change
``SkidNoOverwrite``,         The skid register is never overwritten and holds
``SkidStable``               while OP is stuck
``OpndIsMac``,               Every accepted group is a defined fixed-point
``OpndFuncKnown``,           instruction, and the decoder's ``wr_vd`` agrees
``OpndSrcDefined``,          with the unit's own idea of which functions write
``OpndWriteMatchesDecode``   VD
``OpndReadoutShiftLegal``    No readout arrives with F + SHIFT below 0
``Q31ShiftsAgree``           Both halves shift alike for a Q31 value
``SaturateOnlyWhenEnabled``  The flag is set only when saturating
============================ ===================================================

Unit test
---------

``make unit-mac`` runs ``dv/unit/mac/tb_mac.sv`` against a model written from
the specification. The model works on 128-bit signed numbers. It forms the
exact product, keeps the accumulators as 80-bit fields, and rounds from the
definitions in the rounding table (for example half up as floor((x + 2^(n-1))
/ 2^n)). The readout shift is n = F + SHIFT with SHIFT read as a signed
field, and the model stops the run if a readout ever comes with n below 0.
Before the run it checks itself against 52 hand-worked answers, such as the
ties 1.5, 2.5, -1.5 and -2.5 under the rounding modes, -1.0 squared, the
readout of an accumulator holding -1 LSB, readouts at n = 0 and at n = 62 and
46, and the Q2.30 coefficient 1.5 times 0.5 read out with SHIFT -1 as 0.75.

Operands lean on full scale, -1.0, zero, powers of two (which give exact ties)
and their Q15 versions. Tags are given out in program order, with at most 15
live. Now and then the testbench inserts a load tag that becomes the horizon
for up to 120 cycles, so younger MAC groups must wait. The seed is fixed, and
``+seed=<hex>`` on the simulator command line picks another.

==================== ===========================================================
Phase                Contents
==================== ===========================================================
Set up               VMACS at VL 64 in both formats, so every entry is known
Full rate            16 instructions of 8 groups with no stalls. The test fails
                     if ``opnd_ready_o`` ever drops
Horizon hold         Three instructions of 8 groups at full rate, in both
                     formats, for holds of one to four cycles. A load ahead of
                     the middle instruction (a VMAC with WB) holds the horizon
                     for that many cycles from its first group's horizon check.
                     The test fails if ``opnd_ready_o`` drops or if that
                     group's write request is not delayed by exactly the hold
Readout              Every legal SHIFT of both formats (n from 0 to 62 in Q31
                     and 0 to 46 in Q15), each with every rounding mode and
                     saturation on and off, taken in turn by VMUL, VRDACC and
                     the MAC forms with WB. Rounding and saturation come from
                     the instruction or from the mode, and the other source
                     holds the opposite choice
Accumulator vectors  64 instructions at VL 8 on all eight vectors
Random               4,000 instructions of every function and format, random
                     VL, operand source, WB, SHIFT, bubbles, grant stalls and
                     horizon periods. A readout takes a legal SHIFT, often -1
                     to -3, and any other function takes any SHIFT from -32
                     to 31, which must not change its result
Squash               1,500 random instructions with loads holding the horizon,
                     and in any cycle with a load in the window a 4% chance of
                     a squash
Contents             Readouts of all entries with floor rounding and wrap, at
                     n = 0, 32 and 48 in Q31 and n = 0, 16 and 24 in Q15, which
                     together show every bit
==================== ===========================================================

Every granted write is compared with the model (tag, register, group, mask and
each lane's data), and the testbench checks that it is allowed by the horizon
and that an ungranted request does not change. ``done_o`` must come in order,
after the instruction's last write. A saturation pulse must follow a write with
a saturated lane within two cycles, and none may come otherwise. ``busy_o``
must be high while a write or a done is owed. The run fails when a function
and format pair, a rounding mode, a saturation choice, an operand source or
an accumulator vector at VL 8 is never used, or when there are too few
saturations, partial groups, grant stalls or horizon waits. It also fails
when a legal n of either format is never read out, when a readout kind
(VMUL, VRDACC or WB) never gets a negative SHIFT under one of the rounding
modes with saturation on or off, or when a readout kind misses n = 0 or the
largest n in either format.

In the squash phase the squash point is drawn at random behind the oldest load:
that load or a younger instruction, and for a fixed-point instruction one of
its groups up to the next one to be sent, with random lanes kept in half of the
cases. Every group accepted before the squash was behind the load, so none of
the dropped ones can have reached AC. The model drops the expected writes and
done pulses at or past the point, cuts the write of the squashed group to its
kept lanes, and puts back every accumulator entry that a dropped group changed,
from a log kept per group and lane. Older groups must still write and finish as
before. As after a trap, nothing new is sent until every kept group has landed,
and then all entries are read in Q31 at n = 0, 32 and 48 and in Q15 at n = 15,
so a dropped group that changed an entry shows at once. The run fails with
fewer than 120 squashes, or too few that dropped accepted groups, dropped four
or more, kept part of a group, or had older writes still owed.

As a check of the testbench itself, 23 one-line faults were put into copies of
the RTL of an earlier tree (rounding, entry mapping, Q15 carry cut, horizon
gating, element operand, lane mask, skid register, flag mask, done and busy)
and run against this test. 22 were caught, the horizon fault by the
``WrReqAllowed`` assertion and the others by the testbench. The one that
passed moved the VSHL shift inside the widening cast, which was equivalent.
These faults were not run on this tree. Two deliberate faults of the signed
SHIFT were run on copies of the RTL of this tree. A Q15 high half that loses
its sign as the half bit past its top fails the readout phase, and a SHIFT
read as unsigned stops the run at ``OpndReadoutShiftLegal``.

Area
----

``make synth UNIT=nvp_mac`` counts 150,925 cells (12,970 flops). The unit's
budget is in the README under "Measured results". A lane takes about 18,400 of them and the shared control
3,733. The same command counted 151,618 cells with the unsigned SHIFT, so the
six-stage shifter and the narrower shift amounts save 693 cells. The table
gives lane 0.

==================================== =========
Part of one lane                     Cells
==================================== =========
Booth trees (cross, high, low)       5,273
Their final adders and the M2 adder  1,040
M1 registers (nvp_mac_mul)           644
Lane registers, M2 queue entries,    7,516
accumulator entries and selects
AC adder                             609
ALU with its adder                   966
Readout with its increment           2,406
==================================== =========

Before this design the same command counted 256,035 cells. Most of the
difference came from the multiplier, where the flow had built four 17x17
products and three 64-bit adds from ``*`` and ``+`` in 13,524 cells per lane,
from the three ALUs and three readout shifters that were built side by side,
and from the M2 queue, whose entries each took a two-way select and were 125
bits wide.

Limitations
-----------

- AC (entry select and 80-bit add) and RS (80-bit shifter, increment and
  saturation) are expected to be the longest paths. The whole-design ``make
  synth`` has not been run on this version of the unit, and layout has not
  been run.
- The testbench squashes only groups that wait behind a load, as the trap
  unit does. A squash of a group in AC would break ``SquashKeepsAcRs`` and is
  never tried.
