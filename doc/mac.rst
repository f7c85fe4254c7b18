Fixed-point unit (nvp_mac)
==========================

nvp_mac runs every UNIT 1 instruction, one element group per cycle. Each lane
has a 32x32 signed multiplier made of four 16x16 products, an ALU for the
element operations, eight 80-bit accumulator entries and a readout stage that
shifts, rounds and saturates. All lanes share one control pipeline, so a group
moves through the unit as a whole. We keep the accumulators in flops rather
than RAM because the accumulate stage reads, adds and writes an entry in one
cycle.

=================== ============================================================
File                Contents
=================== ============================================================
nvp_mac.sv          Decode, second operand choice, stage control, skid register,
                    M2 queue control, write request, ``done_o`` and
                    ``sat_set_o``
nvp_mac_lane.sv     Data registers of one lane, the M2 queue entries, the
                    accumulate adder and the accumulator entries
nvp_mac_mul.sv      Partial products (M1) and their sum (M2)
nvp_mac_alu.sv      Add, subtract, shifts, compares, min, max, abs and logic on
                    one Q31 element or one Q15 half
nvp_mac_round.sv    Right shift with rounding, then saturation or wrap
=================== ============================================================

Pipeline
--------

============ ===================================================================
Stage        Work
============ ===================================================================
OP           Operands a, b and c of the accepted group. b is already chosen
             (VS2, S0 or the element operand)
M1           Four partial products, and the ALU result beside them
M2           Sum of the partial products into the product, or the ALU result,
             written into a queue of five entries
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

The queue is a shift register with the head at entry 0, which feeds AC
directly, so AC sees no extra logic. An entry takes the next entry's group when
that one is valid and the group from M1 otherwise. The data selects therefore
come from the valid bits, and only the load enables depend on ``horizon_i``. A
push is allowed in the cycle the head leaves, even with the queue full, and
the chain from the horizon check still ends at the skid register.

Multiplier
----------

The operands are split into 16-bit halves, and each half gets a seventeenth
bit. For the high halves it is the sign. For the low halves it is the sign in
Q15 format and zero in Q31 format. The four 17x17 signed products are used as
follows.

============ ============================== ====================================
Product      Q31                            Q15 pair
============ ============================== ====================================
high x high  Weight 2^32                    High half product
high x low   Weight 2^16                    Not used
low x high   Weight 2^16                    Not used
low x low    Weight 1                       Low half product
============ ============================== ====================================

M2 adds the Q31 product into 64 bits. Every value leaves M2 in the
accumulator layout, sign-extended to 80 bits for Q31 or as two 40-bit halves
for a Q15 pair.

Accumulators
------------

Element 8g+l of accumulator vector a is entry (a+g) mod 8 of lane l. The
entry number is the 3-bit sum of ACC and the group index, worked out at
decode. For example, group 6 of vector 3 is entry 1, and at VL 8 vector a is
entry a only. A Q15 pair uses bits 39:0 for the low element and 79:40 for the
high element.

The AC adder is two 40-bit adders. For Q31 the carry runs from the low to the
high half. For a Q15 pair it is cut, and a subtraction gives each half its
own carry-in of one. The adder input is chosen by the function:

================ ================= =====================
Function         Base              Added
================ ================= =====================
VMAC             Entry             Product
VMSU             Entry             Minus the product
VMACS            Zero              Product
VMACR            c times 2^F       Product
VMSUR            c times 2^F       Minus the product
VRDACC           Entry             Zero
Others           Zero              Product or ALU result
================ ================= =====================

The entries are architectural data and are not reset.

Readout and element operations
------------------------------

RS shifts its value right by F + SHIFT for VMUL, VRDACC and a WB readout, by
k for VSHR, and by zero for every other element operation. The ALU sign-extends
its results to the accumulator width, so VADD, VSUB, VSHL and VABS saturate in
the same logic as a readout. Compares, min, max and logic results always fit.

The shifter works on the value with one zero guard bit appended, so the bit
just below the result (the half bit) comes out of the same shifter. An OR of
the bits below it gives the sticky bit. The increment for each rounding mode
is listed below.

============ ======================================================
Rounding     Increment
============ ======================================================
Floor        0
Half up      half
Half even    half and (sticky or the result is odd)
Toward zero  value negative and (half or sticky)
============ ======================================================

Only the low 32 (or 16) bits get the increment. The result fits when the bits
above are copies of the sign, except that the maximum plus one does not fit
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
``nvp_squash_mask``. AC and RS only hold groups that passed the horizon.

Assertions
----------

============================ ===================================================
Assertion                    Meaning
============================ ===================================================
``WrReqStable``              A write request and its data hold until granted
``WrReqAllowed``             No write request ahead of the horizon
``AccWriteAllowed``          No accumulator update ahead of the horizon
``GntOnlyOnRequest``         No grant without a request
``M2NoOverflow``,            The M2 queue is never pushed when full without a
``M2NoUnderflow``            pop, and never popped when empty
``M2ValidPacked``            The queue's valid bits are filled from the head
``M2HeadStable``             A waiting head does not change
``SkidNoOverwrite``,         The skid register is never overwritten and holds
``SkidStable``               while OP is stuck
``OpndIsMac``,               Every accepted group is a defined fixed-point
``OpndFuncKnown``,           instruction, and the decoder's ``wr_vd`` agrees
``OpndSrcDefined``,          with the unit's own idea of which functions write
``OpndWriteMatchesDecode``   VD
``SaturateOnlyWhenEnabled``  The flag is set only when saturating
``CompareIsMask``            Compares give all ones or zero
============================ ===================================================

Unit test
---------

``make unit-mac`` runs ``dv/unit/mac/tb_mac.sv`` against a model written from
the specification. The model works on 128-bit signed numbers. It forms the
exact product, keeps the accumulators as 80-bit fields, and rounds from the
definitions in the rounding table (for example half up as floor((x + 2^(n-1))
/ 2^n)). Before the run it checks itself against 36 hand-worked answers, such
as the ties 1.5, 2.5, -1.5 and -2.5 under the rounding modes, -1.0 squared and
the readout of an accumulator holding -1 LSB.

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
Readout              VRDACC at every SHIFT from 0 to 63, every rounding mode and
                     both saturation choices, from the instruction and the mode
Accumulator vectors  64 instructions at VL 8 on all eight vectors
Random               4,000 instructions of every function and format, random
                     VL, operand source, WB, SHIFT, bubbles, grant stalls and
                     horizon periods
Contents             Readouts of all entries in Q31 and Q15
==================== ===========================================================

Every granted write is compared with the model (tag, register, group, mask and
each lane's data), and the testbench checks that it is allowed by the horizon
and that an ungranted request does not change. ``done_o`` must come in order,
after the instruction's last write. A saturation pulse must follow a write with
a saturated lane within two cycles, and none may come otherwise. ``busy_o``
must be high while a write or a done is owed. The run fails when a function
and format pair, a rounding mode, a saturation choice, an operand source, a
readout shift or an accumulator vector at VL 8 is never used, or when there
are too few saturations, partial groups, grant stalls or horizon waits.

As a check of the testbench itself, 23 one-line faults were put into copies of
the RTL (rounding, entry mapping, Q15 carry cut, horizon gating, element
operand, lane mask, skid register, flag mask, done and busy) and run against
this test. 22 were caught, the horizon fault by the ``WrReqAllowed`` assertion
and the others by the testbench. The one that passed moves the VSHL shift
inside the widening cast, which is equivalent because a cast sizes its operand
before the shift. The horizon hold phase fails on a single M2 register and on a
queue of four entries, and removing the full check from the push trips
``M2NoOverflow``.

Limitations
-----------

- The unit testbench never squashes. The squash is covered at the top level
  by ``unit-trap_top`` and the trap cases with MACs in flight (for example
  ``trap_chained_consumer`` and ``trap_fir``).
- The ALU and the readout are built once for Q31 and twice for Q15 halves
  rather than shared, which costs area.
- The M2 queue adds four entries of 125 bits to each lane, about 4,000 flops
  in all.
- AC (entry select and 80-bit add) and RS (80-bit shifter, increment and
  saturation) were expected to be the longest paths, about 2 ns over the
  15.6 ns period by a rough single-lane estimate without buffering. In
  ``make synth``, whose nets are buffered by gain before timing, no path of
  the unit is among the ten worst of the design (+0.88 ns and up at the slow
  corner). Layout has not been run.
