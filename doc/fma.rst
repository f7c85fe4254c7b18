binary32 unit (nvp_fma)
=======================

nvp_fma runs every UNIT 2 instruction, one element group per cycle. Each of the
eight lanes maps its function onto one fused operation ``x * y + z`` with a
single rounding: an add multiplies by 1.0, and a multiply adds a zero of the
product's sign. Compares, min, max, VFABS, VFNEG and the special cases (NaN,
infinity, invalid) are settled at decode and ride down the pipeline as a
finished result. The two Q31 conversions reuse the multiplier's and the
addend's paths. All lanes share one control pipeline, so a group moves through
the unit as a whole.

=================== ============================================================
File                Contents
=================== ============================================================
nvp_fma.sv          Decode, second operand choice, stage control, skid
                    register, WR queue, horizon check, trap check and clear,
                    squash, write request, ``done_o`` and ``flags_set_o``
nvp_fma_lane.sv     Data registers of one lane, partial products, addend
                    alignment, product sum and the add
nvp_fma_unpack.sv   Flush-to-zero, classes, operand mapping, normalization of
                    subnormal x and y, alignment shift, special results
nvp_fma_norm.sv     Leading-zero count and normalizing shift, and the Q31
                    result of VQCVTF
nvp_fma_round.sv    Rounding, overflow, tininess and the result
nvp_fma_pkg.sv      Widths and the structs passed between them
=================== ============================================================

Pipeline
--------

============ ===================================================================
Stage        Work
============ ===================================================================
OP           Operands a, b and c of the accepted group. b is already chosen
             (VS2, S0 or the element operand)
UN           Decode: flush, classify, map onto x, y and z, normalize subnormal
             x and y, work out the alignment shift and the special result
M1           Four 12x12 partial products of the significands, and the addend
             shifted into the 75-bit sum field beside them
M2           Sum of the partial products into the 48-bit product
AD           Product plus or minus the aligned addend, as a magnitude and a
             sign
NM           Leading-zero count and left shift, limited at the subnormal
             range
WR           Rounded elements and flags, a queue of three groups whose head
             waits for the horizon and the register file grant
============ ===================================================================

A group accepted in cycle t asks for its register write in cycle t+7 when
nothing stalls. With TRAP_OVF or TRAP_INV set it asks in cycle t+9, because it
first reports its clear from WR in cycle t+7 and the horizon takes two cycles
to let it through. ``done_o`` follows one cycle after the last group's write is
granted, and ``flags_set_o`` one cycle after each granted write.

Each stage loads when the next one is empty or moving on, so a bubble closes
up behind a stall. The chain starts at ``wr_gnt_i``, and a skid register in
front of OP keeps it off ``opnd_ready_o``, as in nvp_mac. The WR queue is
three entries deep so that a trapping instruction, whose groups each wait two
cycles for their own clear, still takes one group per cycle. A longer hold
fills the queue and stalls NM. nvp_vrf grants binary32 writes ahead of every
other unit, so the WR head waits only for the horizon, and the groups behind
it reach their trap check in a bounded time (see "Register file (nvp_vrf)",
section "Writes").

The second operand follows nvp_mac exactly. With SRC 2 the element operand
comes with the first group and is kept in a register for the later ones.

The fused path
--------------

UN flushes subnormal inputs to signed zeros when MODE.FTZ is set, then maps
the function onto x, y and z:

============== ========= ========= =================================
Function       x         y         z
============== ========= ========= =================================
VFADD          a         1.0       b
VFSUB          a         1.0       -b
VFMUL          a         b         zero with the sign of a * b
VFMA           a         b         c
VFMS           a         b         -c
VFNMA          -a        b         c
============== ========= ========= =================================

Subnormal x and y are normalized (a 24-bit leading-zero count and shift), with
exponents down to -149, so the 48-bit product always has its leading one in
bit 47 or 46. z is not normalized.

The sum field is 75 bits wide. The product sits at bits 48:1, and the addend
starts at bits 74:51 and is shifted right by ``ex + ey - ez + 27`` (unbiased
exponents), which lines it up with the product. Bit 0 is left free for the
sticky bit, the OR of every addend bit shifted below the product's last bit.
Two cases need care:

- A shift above 50 pushes addend bits below the product, and they survive
  only in the sticky bit. Because the product is normalized, the result then
  needs at most one bit of normalization, so the sticky bit rounds the same
  way as the true bits would.
- A negative shift means the addend is so much larger that the product lies
  entirely below its guard bit. The addend stays at the top and the product
  stays at bits 48:1. Its value is then wrong, but it lies in the same open
  interval below the guard bit as the true product, so the rounding is the
  same. A zero product also leaves the addend at the top.

AD computes ``P + C`` for an effective addition. For a subtraction it forms
``P - C`` and, beside it, ``P + ~C``, which is ``P - C - 1``. When ``P - C``
is negative the magnitude is the complement of ``P + ~C`` (that is ``C - P``),
otherwise ``P - C`` itself, so both orders take one adder delay. The field is
wide enough that an addition never carries out of bit 74.

UN also works out a limit: the largest left shift that keeps the exponent at
-126 or above, which is 200 plus the exponent of field bit 0. NM shifts left
by the leading-zero count, but never past the limit, so a subnormal result
comes out already denormalized. When the limit is negative the whole field
lies below the subnormal range, and NM shifts right by the limit instead (at
most 27 places, beyond which everything is sticky). NM passes on 24 result
bits, guard, round and sticky, and the biased exponent less one.

The leading-zero count works on ten 8-bit chunks of the field. Each chunk
counts its own leading zeros, and the count is the index of the first chunk
that is not zero followed by that chunk's count, which keeps the priority
chain ten long instead of 75.

Rounding
--------

The round stage adds the biased exponent less one, shifted to bit 23, the
24-bit significand and the round-up bit in one 33-bit add. A carry out of the
significand, or out of a subnormal into the normal range, then moves the
exponent by itself. A biased exponent of 255 or more after the add is an
overflow.

============ ======================================================
Mode         Round up when
============ ======================================================
RNE          guard and (round or sticky or the result is odd)
RTZ          never
RDN          negative and (guard or round or sticky)
RUP          positive and (guard or round or sticky)
============ ======================================================

Tininess is detected after rounding. A denormalized result is tiny unless it
lies exactly one position short of normal and its 24-bit normalized
significand would itself round up to 2^24. For example, 0x00800001 times
0x3F7FFFFE is 2^-126 (1 - 2^-46). Under RNE it rounds to 0x00800000, inexact
but not tiny, so underflow stays clear. 0x00800000 times 0x3F7FFFFF also
rounds to 0x00800000, but its normalized significand (24 ones) is exact and
stays below 2^-126, so that result is tiny and raises underflow.

=================== ============================================================
Result              Value and flags
=================== ============================================================
Exact zero          Zero with the sign of the two operands when they agree,
                    otherwise +0, or -0 under RDN. No flags
Overflow            Infinity under RNE, the largest finite value under RTZ,
                    and under RDN and RUP whichever of the two lies on the
                    mode's side. Overflow and inexact
Subnormal with FTZ  Zero of the same sign. Underflow and inexact
Other               The rounded value. Inexact when guard, round or sticky
                    is set, underflow when also tiny
=================== ============================================================

Special results and other functions
-----------------------------------

Every NaN result is 0x7FC00000. On the fused path any NaN operand gives it,
and invalid is raised for a signalling NaN, for infinity times zero (even
when z is a quiet NaN) and for infinities of opposite sign that meet in the
add. Otherwise an infinite product or an infinite z gives that infinity with
no flag.

============ ===================================================================
Function     Behaviour
============ ===================================================================
VFMIN        The smaller operand, -0 below +0. A signalling NaN in either
VFMAX        operand gives NaN and invalid. With one quiet NaN the other
             operand is returned, and with two the result is NaN
VFEQ         All ones or zero, invalid only for a signalling NaN
VFLT, VFLE   All ones or zero, invalid for any NaN
VFABS        a with the sign cleared, VFNEG a with the sign inverted. No flags.
             A NaN gives 0x7FC00000
VFCVTQ       The magnitude of a replaces the product (it rides in the two
             multiplier operands), with field bit 0 worth 2^-32, and goes
             through normalization and rounding. Inexact only
VQCVTF       The significand of a goes through the addend shifter with its
             units bit at field bit 27, AD rounds the integer, and NM negates
             and clamps it. A NaN gives 2^31-1, and a magnitude of 2.0 or
             more, an infinity or a rounded value outside [-2^31, 2^31-1]
             gives the clamp. These raise invalid and no inexact
============ ===================================================================

MODE.FTZ applies to every binary32 input, so with it set a subnormal operand
of VFMIN, VFMAX, the compares, VFABS, VFNEG and VQCVTF is read as a zero of the
same sign and comes back as that zero where it is the result.

Traps, resume and squash
------------------------

An instruction with TRAP_OVF or TRAP_INV in its mode is dispatched as
``may_trap`` and must clear every group. A group reports its clear on
``clear_o`` in its first cycle in the WR queue. A lane of the mask that raises
an enabled overflow or invalid makes the clear a fault with cause
NVP_CAUSE_FP and the lowest such lane. That group stays in WR, because the
horizon never lets an uncleared group write, and the later groups of the
same instruction report no clear until a squash.

On resume the dispatch struct names the resumed element. When
``suppress_fp`` is set, that element raises no fault and writes its IEEE
default result with its flags. The other lanes are checked as usual.

``squash_i`` applies ``nvp_squash_mask`` to every group in the unit: the skid
register, each stage, the WR queue and the group arriving in that cycle. A
group left with no lanes becomes a bubble. The trapping instruction is
replayed from its trap point, so a squash also takes the last flag off its
trap group, and the unit reports no done for it. A squash only ever removes the
youngest groups, so the WR queue stays packed.

Outputs
-------

================ ===============================================================
Output           Behaviour
================ ===============================================================
``wrreq_o``      Valid while the WR head holds a group and the horizon let it
                 through one cycle earlier. Tag, VD, group and the lane mask,
                 stable with ``wr_data_o`` until granted
``clear_o``      One report per group of a trapping instruction, in its first
                 cycle in WR, with the fault, cause and lane
``done_o``       One pulse per instruction, in the cycle after its last group
                 is granted
``flags_set_o``  Invalid, overflow, underflow and inexact (bits 0 to 3, as in
                 FLAGS), ORed over the lanes of the mask, in the cycle after
                 each granted write
``busy_o``       Any stage, queue entry, the skid register or a pending pulse
                 is valid
================ ===============================================================

The horizon is sampled into a register for the WR head, so ``horizon_i``
stays off the write request and the grant path. This is safe because
permission never goes away once given.

Assertions
----------

============================ ===================================================
Assertion                    Meaning
============================ ===================================================
``WrReqStable``              A write request and its data hold until granted
``WrReqAllowed``             No write request ahead of the horizon
``GntOnlyOnRequest``         No grant without a request
``WrNoOverflow``,            The WR queue is never pushed when full without a
``WrValidPacked``            pop, and its valid bits fill from the head
``WrHeadHeld``               A waiting head does not change
``WrOneFresh``               At most one group is in its first WR cycle
``WrHasLanes``               No queue entry is valid without a lane
``TrapWriteAfterClear``      A trapping group never asks to write in the cycle
                             it reports its clear
``ClearOnlyWhenTrapping``    Only trapping instructions report clears
``SquashSparesWrite``        A write granted during a squash is one the squash
                             keeps whole
``SkidNoOverwrite``,         The skid register is never overwritten and holds
``SkidStable``               while OP is stuck
``OpndIsFma``, and others    Every accepted group is a defined binary32
                             instruction that writes VD
``ProductNormalized``        A nonzero product beside a nonzero addend has its
                             leading one in the top two bits
``SumNoCarry``               An effective addition never carries out of the
                             field
============================ ===================================================

Unit test
---------

``make unit-fma`` first runs ``dv/unit/fma/make_vectors.py``, which writes the
vectors into ``build/unit/fma/vectors.txt`` with expected results and flags
from SoftFloat (softfloatpy, tininess after rounding). The script applies
flush-to-zero to the inputs and results itself, and maps every NaN result to
0x7FC00000. VFMIN and VFMAX, which SoftFloat does not provide, are built from
its quiet compare with the NaN and zero rules above. Without softfloatpy the
script fails and so does the test. The testbench ``dv/unit/fma/tb_fma.sv``
uses nvp_trap_commit alone for the horizon. The testbench drives the clear
port that nvp_lsu has in nvp_top, in place of the trap logic, to clear the
groups that a squash removed.

==================== ===========================================================
Phase                Contents
==================== ===========================================================
Directed             Every function under every rounding mode (from RND or
                     MODE.FRM), with FTZ off and on, over all pairs of 36
                     special values (zeros, smallest and largest subnormals
                     and normals, one, infinities, quiet and signalling NaNs,
                     conversion edges), all triples of 14 of them for the
                     three-operand functions, and single cases for overflow,
                     exact cancellation, tiny products beside large addends,
                     the tininess boundary and the clamp edges of VQCVTF
Random               Over one million elements on a fixed seed, biased to
                     biased exponents near 0, 22 to 26, 100, 126 to 128, 150
                     to 159, 200 and 252 to 255, with addends set up for
                     cancellation, products below the subnormal range and all
                     three operand sources. One reset is taken in mid-stream
Full rate            400 groups of trapping instructions that raise nothing.
                     The test fails if ``opnd_ready_o`` ever drops
Traps                60 instructions with traps enabled, each between an older
                     and a younger copy without traps. At every fault the
                     testbench checks the clear, squashes, clears the removed
                     groups, checks that only the kept lanes write, and
                     resumes at the fault with the element suppressed, until
                     the instruction completes
Tail squash          Four plain 64-element instructions held in WR by a
                     withheld grant, then an interrupt squash at the tag a
                     whole window (16) ahead, with the grant coming back in
                     the squash cycle. Every write must still land. With a
                     tag one bit narrower this fails on ``SquashSparesWrite``
==================== ===========================================================

Every granted write is compared with the expected tag, register, group, mask
and each lane's element, ``flags_set_o`` with the OR of the expected flags of
the written lanes, and ``done_o`` with the instruction order. Grants are
withheld at random in stretches, and operands arrive with gaps. The run fails
when a function, rounding mode and FTZ combination is never run, when there
are no grant waits, horizon waits, squashed writes or resumes, when no squash
meets a full skid register and a full pipeline, when fewer than four tail
squashes meet a grant, when fewer than one million
elements are checked, or when the shortest write latency differs from the
seven and nine cycles given above.

As a check of the testbench, twelve one-line faults were put into copies of
the RTL and run against this test: tininess without the one-short case, the
alignment sticky taken from one bit, the squash ignored, a WR queue of two
entries, resume suppression ignored, the fault lane taken from the top, no
flush of subnormal results, the wrong sign of an exact zero under RDN, the
element operand not kept, flags reported without a write, and infinity times
zero taken in one order only. These eleven were caught. The twelfth, which
drops the clamp of the right shift in NM, passes. It cannot be seen, because a
right shift past 27 places only happens when the addend is zero and the
product lies entirely below field bit 49.

Limitations
-----------

- The longest path of the unit is the add in AD, from ``product_q`` to
  ``mag_q``. It fits the clock with room for wires but little for more logic
  in that stage.
- The special result rides from UN to NM as 36 bits per lane, and the WR
  queue holds three results per lane, about 1,800 flops in all.
- The FTZ reading of VFMIN, VFMAX, the compares, VFABS, VFNEG and VQCVTF, the
  NaN result of VFABS and VFNEG, and the signalling NaN rule of VFMIN and
  VFMAX are this unit's reading of the specification.
