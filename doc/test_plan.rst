Test plan
=========

Every test compares the design with a model written from the interface
specification. The top-level harness runs each program on the RTL and on the
C++ reference model side by side, checks the committed loop, address and mode
state at every commit, every result on the result port, and the final
register and TCM images. The hardest units also have testbenches of their own.
``make test`` runs all of them and closes with a count, and the README gives
the count of the last full run under "Measured results". A test that fails
is listed with its reason in ``dv/known_failures.txt`` and in the README's
known issues.

Tests
-----

=================== ============================================================
Test                What it covers
=================== ============================================================
unit-cmdq           Decode of every encoding, every rejection rule, a rejected
                    command keeping its place in a loop body, loop bodies
                    closed by an abort, FIFO pointers with squash, result
                    slots with backpressure, the APB rules, reset in
                    mid-traffic and the first transfers after it
unit-loop           Nested loops with coinciding ends, counts 0, 1 and 65,535,
                    a 64-entry body, loops back to back and the same kernel
                    twice, circular post-modify at both ends, squash during fill
                    and replay, no bubble from the LOOP on, the branch back
                    out of the fill pass included. An inner loop that ends on
                    the last outermost entry runs with a squash after each of
                    its commits in turn, so FILL and FILLING are compared
                    where the fill pass ends on an inner branch back. Resumes
                    are checked by the first dispatch's groups and lanes
                    against elements e to VL-1, after MODE.VL was written
                    at, below or above e as well
unit-issue          The three scoreboard rules, group order, horizon and
                    commit, SYNC, window occupancy, full rate without stalls
unit-vrf            Every operand against a register file model, age order of
                    read grants, write grants with the binary32 port first,
                    progress of the oldest, full rate without conflicts
unit-mac            Every fixed-point function in both formats, every rounding
                    and saturation choice, every legal readout shift with
                    negative SHIFT included, accumulator mapping, write-grant
                    and horizon stalls
unit-fma            Every binary32 function under every rounding mode with and
                    without flush-to-zero against SoftFloat: special values,
                    over a million random elements, write-grant and horizon
                    stalls, full rate with traps enabled, fault clears,
                    squash, a squash a whole window ahead of a waiting
                    write, resume suppression and reset in mid-traffic
unit-perm           Every permute function at VL 64 and at small and odd VL,
                    every butterfly distance, slide amounts up to and past VL,
                    Q15 and Q31 reductions with saturation and wrap, VMVS
                    clears and results at commit, output rate, writes held
                    at the horizon, squash, reset in mid-stream
unit-lsu            Bank conflicts, one-bank strides, repeated indexed
                    addresses, circular wrap inside a group, store then load,
                    every check with its first failing lane, regions and
                    watchpoints with bits above the TCM, the AXI slot, the
                    rate of every strided group timed at the operand port
unit-cordic         Every rotator function against double-precision math: edge
                    cases (zero vector, tiny vectors, negative x, quadrant
                    boundaries, k = 0 and k = N/2 at every size, the largest
                    diagonal that does not saturate, ln of the smallest
                    input, exp limits, hyperbolic and linear domain limits),
                    100,000 random elements per function at full rate,
                    write-grant backpressure, horizon holds, squash and reset
                    in mid-stream, and the write latency of the specification
unit-cordic_small   One rotator at 12 bits: every angle for VCROT and VROTA and
                    every index of every size for VROTK, with random stalls
unit-tcm            The AXI slave against a byte-level memory model: random
                    bursts, sizes, strobes and IDs, backpressure on every
                    channel, WRAP and FIXED, refused beats and bursts, INCR
                    bursts that carry out of bit 31, core traffic in the other
                    phases, burst rates alone and back to back, pipelined
                    bursts up to ten open per direction with the handshake
                    rules checked every cycle, valid high or low, and reset
                    with accepted bursts waiting, AW and AR taken at the
                    second edge after it and W at the third, with every
                    macro's A_MEN low and its other pins unchanged when
                    ``rst_ni`` falls
unit-count          Every counter and COUNT_CTRL through the APB registers
                    against a cycle model, saturation on a narrow copy
fir                 The Q31 FIR end to end, bit-exact, with its utilization
fir-accuracy        The FIR output against scipy in double precision
biquad              The eight-section Q31 biquad cascade end to end, bit-exact,
                    with its utilization
biquad-accuracy     The biquad output against scipy.signal.sosfilt in double
                    precision, SNR and worst error
biquad_eq           The eight-section equalizer cascade with Q2.30 and Q3.29
                    sections end to end, bit-exact, with its utilization
biquad-eq-accuracy  The equalizer output against scipy.signal.sosfilt in
                    double precision, SNR and worst error
directed programs   Loops, counts, circular addressing, post-modify at commit,
                    rounding, chaining, rejected commands, results, SETVL in
                    flight, stores to one word, readout shifts at both ends of
                    their range and below it (see "Readout shift")
random_1 to _6      Random legal programs with command and result backpressure
reset_mid,          Reset alone in mid-traffic with the AXI port idle, the first
reset_mid_fir       transfer of every port after it (see "Reset"), then the
                    program again
reset_first         Reset with results queued and commands still flowing, and
                    the first transfer of every port after it
unit-trap           nvp_trap with the APB registers against a model of the trap
                    rules: cause priority, the interrupt rule, taken flags, the
                    saved operand, halt, abort and the drain after it, resume
                    waiting for QUIESCENT, the entry bound, reset during an
                    entry and a resume, and interrupts, halts and aborts at a
                    VMVS whose clear waits 24 cycles
unit-trap_top       nvp_top: a protection fault and resume, an interrupt and a
                    halt in a loop, a fault in the last pass of a loop, an
                    interrupt behind slow stores, an interrupt swept over a
                    VMVS behind a VREDMAX and an abort, against hand-worked
                    TCM contents and records
model-test          The reference model against hand-worked values, trap records
                    and resume included, and its binary32 element operations
                    against softfloatpy vectors made at test time. Readouts
                    at n = 0 and the largest n in both formats and the
                    rejection below n = 0. The equalizer program on three
                    seeds against the same DF2T sums done in integers, and
                    the cookbook shapes at DC, at their frequency and at
                    Nyquist. The random programs must draw negative shifts on
                    every readout kind with every rounding and saturation
                    choice, and never an undefined readout
fp_chain,           binary32 instructions chained with loads, conversions, a
fp_modes_in_flight, Q31 MAC and stores. FRM, FTZ and the trap enables changed
fp_element_operand, with FMAs in flight, RND_EN, element operands with circular
fp_special_values   post-modify, every function with every rounding mode on
                    special values
fp_beside_mac       A three-source FMA stream beside a two-source MAC stream,
                    five group reads asked for in a cycle
fp_corners          One instruction per case at VL 8, each with its own FLAGS
                    check, for the readings listed under "binary32 model"
fp_trap_overflow,   An enabled overflow at element 13 and an enabled invalid at
fp_trap_invalid     element 5, taken and resumed by the host model, alone and
                    under an interrupt at every second cycle around the trap.
                    The lanes below the trap element are written before the
                    trap, and after the resume the element holds its IEEE
                    default result with its flags set. Every run must take
                    the binary32 trap exactly once
mixed_1 to _4       Random programs that mix Q15, Q31 and binary32 with loads,
                    stores and mode changes in flight, trap enables included.
                    Operands include binary32 zeros, subnormals, extremes and
                    NaNs. Each program runs whole and then in segments with
                    FLAGS read between them (see "Sticky flags"). Another seed
                    runs with ``+test=mixed +seed=N``
=================== ============================================================

The directed programs are the cases from ``loops_two_levels`` to
``readout_shift_rejected`` in TOP_TESTS of ``dv/top/top.mk``.

Readout shift
~~~~~~~~~~~~~

A readout shifts right by n = F + SHIFT with a signed SHIFT, so n runs from 0
to 62 in Q31 and from 0 to 46 in Q15, and a readout below 0 is an undefined
encoding. Three directed cases cover this, each checked against the model at
every commit and in the final registers, TCM, ERROR and FLAGS:

========================== ================================================
Case                       Readouts
========================== ================================================
``readout_shift_q31``      VMUL, VRDACC and VMAC, VMSU and VMACR with WB at
                           n = 0 and n = 62, with every rounding mode and
                           saturation on and off, then with both from MODE.
                           VMUL at SHIFT -1 and -2 as well
``readout_shift_q15``      The same at n = 0 and n = 46
``readout_shift_rejected`` Readouts at n = -1 in Q31 and at n = -1 and below
                           in Q15, one of each MAC form with WB, an element
                           operand with post-modify and one inside a loop body
========================== ================================================

At n = 62 a Q31 product of 0x80000000 with 0x40000000 or 0xC0000000 is a tie,
so the rounding modes differ there. An 80-bit accumulator shifted by 62 keeps
18 bits, so nothing saturates at n = 62. A 40-bit Q15 half is far below 2^45,
so at n = 46 floor gives -1 for a negative half and every other mode gives 0. In ``readout_shift_rejected`` every rejected
command writes a register (v8 to v15) that holds its own random values, and
the program later reads every accumulator at three shifts that together cover
all 80 bits (Q31) or the 40 bits of each half (Q15). Its legal readouts run
with saturation off, so FLAGS must stay 0, and ERROR must show UNDEFINED
alone. GETA returns confirm that the element operand's post-modify did not
happen and that the body kept its length. The case also has the MAC forms
without WB, VADD and VSHR at SHIFT -32, which are legal because nothing is
read out.

Every top-level run also checks every output against the inputs of its own
cycle (see "Same-cycle paths" below), the tag and instruction word of every
commit (see "Commit state"), every IRQ_STATUS bit with its ``irq_o`` and its
write-one-to-clear at the end, and the result-slot rule exactly. A program that breaks the rule
fails at load with the first command a rule-keeping host could never send.
Loop bodies in the directed and random programs are sized so that they keep
it.

Reset
~~~~~

After a release the harness counts rising edges as the specification does,
from the first one at which the synchronizer sees ``rst_ni`` high. In every
case the readies must be low at edges 1 to 3, and every valid and ready
output at edges 1 and 2. An APB access phase that waits for edge 4 is not
counted as a wait state.

Each reset case holds a transfer on every port from inside the reset on: a
three-command program (two RETs around a GETA), an APB read, and one write
and one read burst of four beats, with every valid held high. The first
command transfer, the first APB access phase and the first AW and AR
handshakes must complete at edge 4 and the first W beat at edge 5, because
W waits for its own AW. Since every valid is already high, none of these
can come one edge early without failing. The program then runs to its end
against the model and the AXI master checks its bursts and its region of
the TCM, which the reset leaves as it was.

=================== ============================================================
Case                Reset
=================== ============================================================
reset_first         Results queued and commands flowing, AXI idle
reset_mid,          A random program or the FIR in mid-run, AXI idle
reset_mid_fir
trap_reset          Inside an interrupt entry and after a RESUME, with
                    TRAP_CAUSE as the held APB read
axi_reset           Ten resets of the unit and the master together in
                    mid-burst
axi_reset_idle      Six resets of the unit alone at an idle AXI port
axi_reset_bytes     Twelve resets of the unit and the master together with a
                    write burst past its first beat
=================== ============================================================

Same-cycle paths
~~~~~~~~~~~~~~~~

The specification puts every output on flops, except ``prdata_o``, which may
follow ``psel_i``, ``pwrite_i`` and ``paddr_i`` in the same cycle, and
``pslverr_o``, which may follow those and ``penable_i``, ``pstrb_i`` and
``pwdata_i``. In every cycle of every case, once the inputs are driven and
evaluated, the harness reads every output and then changes the synchronous
inputs in five sets, evaluating after each:

1. every input inverted,
2. every input but the six of ``pslverr_o`` inverted,
3. every input but the three of ``prdata_o`` inverted,
4. a random half of the inputs inverted,
5. every input replaced by a random value, with the six inputs of
   ``pslverr_o`` left alone in every other cycle.

An output is compared after each set that leaves alone every input it may
follow, and the inputs are put back before the clock edge. An output that
moves fails the case, which then names the inputs of that set that move it on
their own. For example, a ``pready_o`` that followed ``psel_i`` fails at the
first APB access, and a ``prdata_o`` that followed ``penable_i`` fails with
the third set. Inversion alone misses a path that shows only at other
values, for example a ``pready_o`` that followed the parity of ``paddr_i``,
which inverting all twelve bits leaves as it was. The fifth set moves such an
output in about one cycle in four. The random half and the random values come
from a generator of their own, so that the traffic of each case keeps its
seed.

``pprot_i``, which the specification says is ignored, takes a new random value
from another generator in every cycle with no APB transfer open and holds it
through each transfer. It is one of the changed inputs as well, and no output
may follow it. The summary line of each case gives the number of cycles
checked. ``make elab`` checks the same table on the elaborated netlist (see
"Port paths and reset net"), while this check sees the simulated design under
the traffic of each case.

In a coverage build the line and branch counters of the top scope are
restored after the flips, so that logic reached only under flipped inputs is
not counted. The counters of the MAC lane instances and of the packages are
not restored, and the restore has not yet run in a coverage build. On a
loaded machine ``reset_mid_fir`` took 22.4 s with the check and 22.0 s with a
copy of the harness built without it, so the flips cost little beside the
model and the other checkers.

APB read select
~~~~~~~~~~~~~~~

PRDATA is selected by PADDR whenever PSEL is high and PWRITE low, so the value
is due in the setup phase as well as the access phase, and it follows PADDR
within the cycle. The specification gives no value for ``prdata_o`` with PSEL
low or PWRITE high, and none is checked there. ``apb_read_phases`` brings the
unit to the idle state of ``apb_map_state``, with the counters frozen, and
compares single evaluations of ``prdata_o`` with the register map built from
the reference model:

- every offset read in random order with no idle cycle, in both phases;
- in each of those cycles, PADDR moved for one evaluation to the offsets before
  and after, one address bit away, a random word, and the same word with byte
  offset bits set, which nvp_cmdq ignores ("Registers" in "Command queue");
- every offset on PADDR within one setup phase and one access phase;
- every offset read right after a write to the word above or below it;
- in the phases of those writes, PWRITE lowered for each evaluation;
- every offset read after one to three idle cycles, with PSEL raised for an
  evaluation in every idle cycle, at every offset in one of them;
- the whole map swept at the end, with the PROTn and WATCHn words the writes
  changed.

Reserved offsets are expected to read 0. The case fails as a test
construction when fewer than 40 listed words hold a value that no other word
holds, because a select that swaps two equal words would pass.

Five faults were placed between the harness and nvp_top in a throwaway copy of
``tb_top.sv``, and ``apb_read_phases`` failed on each: A0.BASE and A0.LENGTH
swapped in the read select, the PSEL and PWRITE gate taken from flops, the
select driven by the PADDR of the cycle before, PRDATA gated by PENABLE, and
byte offset bits that move the select to the next word. ``apb_map_state``
passed with the gate from flops, the PADDR of the cycle before and the byte
offset fault, and ``apb_map_reset`` passed with all but the PENABLE gate.

Sticky flags
~~~~~~~~~~~~

A random program that mixes formats raises every sticky flag somewhere, so one
FLAGS read at its end shows little. The ``mixed_*`` and ``random_all_*`` cases
therefore run their program a second time in segments, after the whole run. A
segment ends 10 to 40 commands after the previous one, at a point where no
loop body is open, so the unit goes idle there. At each end the harness compares FLAGS with the model, as at the end of
every run, then clears all flags or a random subset with a write of FLAGS,
reads the value left and sends the next segment. A program gives 21 to 26
reads. The case fails only on a mismatch with the model or on an assertion.

Whether the reads saw each flag both set and clear depends on the program
alone, so it is coverage and not a check. A program that raises inexact or
saturation in every segment never reads that flag clear, and one without an
overflow never reads overflow set. The group ``cg_flags`` (see "Functional
cover groups") counts every FLAGS read of the suite, and ``make coverage``
fails when a flag was never read set, never read clear, or never read set
after a read that showed it clear. ``make test-top`` also writes the read
count and the bits seen set and clear of each case to
``build/top/results.txt``. The result-slot rule of a segment is checked from
the model's state at its start.

The specification promises that STATUS.IDLE and STATUS.QUIESCENT are never
reported while a flag is still on its way. The harness therefore reads FLAGS
in the APB access right after the first STATUS read that shows IDLE, at the
end of every run and segment, and right after the STATUS read that shows
QUIESCENT at a trap point (see "Traps"). A design that reported either bit
before its last flags had arrived would fail these reads.

Kernels
-------

The biquad kernel runs sections in the outer loop and samples in the inner
one, in place on the block. A section loads its five coefficient vectors and
its two states into registers, and each sample takes one load, five MACs and
one store:

.. code-block:: text

   VMACR  y  = s1 + b0*x      (WB writes y)
   VMACR  acc = s2 + b1*x
   VMSU   acc -= a1*y         (WB writes s1)
   VMACS  acc = b2*x
   VMSU   acc -= a2*y         (WB writes s2)

With VL 64 every accumulator vector covers all eight entries of a lane, so
the three sums share accumulator 0 one after the other. Two samples run per
pass of the inner loop with their own x and y registers. The store of y is
placed one sample late, after the next sample's first MAC, so that it reads
its operand while younger MACs run instead of holding back an older one. With
the store right after its own sample, the next sample's first two MACs lost
about seven cycles to the store's register reads and the kernel reached 83.2%
(top-level case biquad). Every MAC takes its operands from different register
banks. The coefficients must
lie in [-1, 1), so the test filters have their poles and zeros where
``|2 r cos(theta)|`` stays below 0.9.

Equalizer cascade
~~~~~~~~~~~~~~~~~

Real equalizer sections at 48 kHz have ``a1`` near -2, and peaking, shelving
and high-pass sections have ``b1`` there too, so ``biquad_eq`` cannot keep its
coefficients in Q31. Each section has a format of its own instead, and its
coefficients and both of its states use it. Samples and the output stay Q31.
Every channel has the same eight shapes, with its own frequency, gain and Q
drawn from the seed:

======= ============= ================= ============= ============ =======
Section Shape         Frequency         Gain          Q or slope   Format
======= ============= ================= ============= ============ =======
0       High-pass     20 to 40 Hz       none          0.5 to 0.9   Q2.30
1       Low shelf     60 to 200 Hz      -9 to 9 dB    0.5 to 1     Q2.30
2       Peaking       30 to 120 Hz      -12 to 12 dB  0.7 to 3     Q2.30
3       Peaking       150 to 600 Hz     -9 to 9 dB    0.5 to 4     Q2.30
4       Peaking       600 to 2,500 Hz   -9 to 9 dB    0.5 to 4     Q2.30
5       Peaking       2.5 to 8 kHz      -9 to 9 dB    0.5 to 4     Q2.30
6       High shelf    6 to 12 kHz       -9 to 12 dB   0.5 to 1     Q3.29
7       Low-pass      16 to 20 kHz      none          0.5 to 0.9   Q2.30
======= ============= ================= ============= ============ =======

biquad_eq.cpp computes them with the formulas of the audio EQ cookbook and
rounds them to the section's format. A high shelf at +12 dB has ``b1`` near
-3.4 at 6 kHz and slope 1, which is why it gets Q3.29 (range [-4, 4)). Below
about 4.9 kHz the same boost would not fit there either. Channel 0 always has
this largest shelf, so every seed runs it. Each channel's input is noise plus
a tone, scaled so that the block before ours and ours together peak at half
the range of each value's own format anywhere in the cascade (0.5 for
samples and section outputs, 1 for Q2.30 states and 2 for Q3.29 states). The
states come from that earlier block, run from rest in double precision.

With f fraction bits in the coefficients, a product lands in the accumulator
at 2^(31 + f) per unit, and VMACR puts a state with f fraction bits at the
same weight because it scales c by 2^31. So the kernel is the five-MAC loop
of ``biquad`` with other readout shifts. y reads out with SHIFT = f - 31
(-1 for Q2.30, -2 for Q3.29) to Q31, and s1 and s2 read out with SHIFT = 0,
which keeps them in the section's format. Each of the three values is rounded
once.

Both kernels come from one generator (``biquad_cascade`` in biquad.cpp). It
emits one section loop for each run of consecutive sections in the same
format, so ``biquad`` has a single loop over its eight Q31 sections and
``biquad_eq`` has three (sections 0 to 5, the high shelf and the low-pass).
The block takes 20,480 MAC cycles in both. model-test runs the program on the
model on three seeds and compares the output block and the final states with
the same sums done in 128-bit integers. It also checks the formats, the five
MACs per sample and the +12 dB of the shelf from its rounded coefficients.

Accuracy of the cascades
~~~~~~~~~~~~~~~~~~~~~~~~

The accuracy bound of both cascades is derived from their own rounding. The
coefficients, input and starting states are read from the files the case
writes, and the formats from ``<prefix>_fractions.txt``, so the reference uses
exactly the quantized values. Each section then rounds y to Q31 and s1 and s2
to its own format, each by at most half an LSB with variance q^2/12, where q
is 2^-31 for y and 2^-f for the states. Each rounding reaches the output
through 1/A(z) of its own section and every section after it, s1 one sample
and s2 two samples after y. Because the block of 64 samples is far shorter
than the decay of a 20 Hz pole, biquad_accuracy.py counts only the roundings
made inside the block. Output n carries the squared impulse responses summed
up to lag n, averaged over the block and the channels, and the SNR must be
within 3 dB of that prediction. The worst error must be below the sum of q/2
times the absolute responses. For the equalizer a prediction from the
infinite responses would sit tens of dB below what the kernel reaches, so it
would let a broken kernel pass.

binary32 model
--------------

The model computes every binary32 result from the exact value of the
operation and rounds once. It has no other floating-point code in it, and
softfloatpy (Berkeley SoftFloat with tininess after rounding) provides the
expected values. binary32_vectors.py writes 120,000 vectors (every function,
every rounding mode, FTZ on and off) into the build folder, and model-test
compares each result and its four flags. VFMIN, VFMAX, VFABS, VFNEG and the
flush-to-zero rules have no SoftFloat function, so the script works them out
from the specification on top of SoftFloat results. A missing softfloatpy
fails model-test.

The model reads the specification as follows where it leaves room:

- VFABS and VFNEG of a NaN give the quiet NaN 0x7FC00000, and with FTZ a
  subnormal operand is read as a zero first.
- VFMIN and VFMAX with a signalling NaN raise invalid and give the quiet NaN.
- FTZ writes a zero when the rounded result is a nonzero subnormal. A tiny
  result that rounds up to the smallest normal is kept and raises underflow.
- VQCVTF raises inexact when it rounds, and invalid alone when it clamps.
- An FMA of infinity times zero raises invalid even when c is a quiet NaN.
- An element that traps writes nothing, and the elements below it write with
  their flags. On resume with FP_TAKEN set, that element writes the default
  result and sets its flags, and a later element of the same instruction can
  trap again.

Rotator, permute and FFT tests
------------------------------

The rotator and permute parts of the model were written from the rotator
arithmetic and the permute table of the specification. Every top-level case
below runs bit-exact on nvp_cordic and nvp_perm.

======================= ========================================================
Test                    What it covers
======================= ========================================================
model-test              Every permute function by hand-worked values (slides past
                        VL, reductions with saturation and wrap in both formats,
                        interleave at VL 8 and at VL 1, 3, 5 and 9, VUNZIP
                        undoing VZIP at every odd VL, butterfly exchange at
                        every distance, moves,
                        VMVS results, a destination that is also a source). The
                        rotator constants and gain terms the specification
                        prints, VLN and VEXP outside their range, VCVEC of a zero
                        vector, exact quadrant folding, VROTA of vectors of a few
                        LSB against the exact rotation rounded. The FFT, polar
                        and random programs stay legal on 40 seeds
rotator-accuracy        The model's rotator against double precision, every mode
                        at full width on fixed seeds. VROTK at every twiddle size
                        and every index of 4,096, VROTA and VCROT (which must
                        agree bit for bit) on random angles, a quarter of the
                        vectors 1 to 4,096 LSB long, all held to
                        ``2^-27 |v| + 2^-31``. Magnitude and phase of VMAGPH and
                        VCVEC held to 2^-24 of full scale. The other modes inside
                        their domains held to the bounds of the interface
                        specification ("Rotator instructions")
rotator_modes           Every rotator mode from registers and with z from S0, at
                        VL 64 and 13, edge and small operands, outputs stored right
                        behind their instruction, a chain of rotator results
                        and destinations on their own sources
rotator_small_vectors   VROTK, VROTA and VCROT on vectors 0 to 2^13 LSB long and
                        on edge vectors (zero, -1, full-scale corners), at VL 64
                        and 13, with angles on the quadrant boundaries
rotator_corners         Every rotator function on operands at its direction
                        decisions: angles and VROTK indices at and next to every
                        quadrant and octant boundary (0 and 0x80000000
                        included), vectors on the axes, of equal magnitudes, at
                        full scale and of one LSB, and VLN and VEXP at the ends
                        of their ranges and at each step of q. For each
                        iteration there are also operands whose remaining angle
                        (or y, when vectoring) is exactly zero there, found by
                        tracing the iteration of the specification, with the
                        operand one unit either side. Where the search finds no
                        exact zero, the closest operand found is used. Often
                        none exists, because the start value is a multiple of
                        16 and a change of direction moves the sum of the table
                        entries by twice an entry. Then 170 random rotator
                        instructions of every function in bursts of two to
                        four, some chained on the last burst, at random VL.
                        Every element of VD and VD+1 is stored and compared
                        with the model, and each mismatch is printed with its
                        instruction and operands
permute_functions       Every permute function at VL 64, 24 and 6, with scalar
                        amounts, saturating and wrapping sums in both formats,
                        VMVS results, VBFLY at every distance and back, and
                        outputs on their own sources
permute_q15_reductions  VREDMAX, VREDMIN and VREDSUM in Q15 format on elements
                        whose halves and whole values give different results
permute_zip_odd         VZIP and VUNZIP at VL 1, 3, 5, 7, 9, 15, 17, 31, 33, 63
                        and 64: a zip, its unzip, an unzip of fresh sources, a
                        VADD chained on VD+1, and destinations on their own
                        sources. Every destination is stored at VL 64, so the
                        elements at and above VL are compared as well. The
                        program runs with command gaps and result stalls, then
                        back to back
fft_1024_1 to _3        A complex Q31 FFT of 1,024 points on full-scale random
                        input, bit-exact to the model, data in TCM
fft_1024_headroom       The same on a = 0.9+0.9j, b = -0.9-0.9j in every first
                        stage pair (design review 2-5)
fft_4096_1              A 4,096-point FFT, bit-exact
polar_db                Magnitude, phase, natural log and dB of 512 complex
                        values from full scale down to -150 dB, bit-exact
random_vector_1 to _4   Random programs with every rotator mode and permute
                        function mixed into the main path, most of them chained
                        on a producer from the last six instructions. A VZIP or
                        VUNZIP comes after a SETVL of any VL from 1 to 64
random_all_1 to _4      The same with the mixed-format items as well, so Q15,
                        Q31 and binary32 instructions, mode changes, rotator
                        and permute instructions meet in one program. Each
                        runs whole and then in segments with FLAGS reads, as
                        ``mixed_1`` to ``_4`` do. Another seed runs with
                        ``+test=random_all +seed=N``
fft-accuracy,           SNR of the FFT output against numpy.fft scaled the same
fft-accuracy-model      way, on the design's and on the model's output. Target
                        120 dB at 1,024 points (design review R8), 4,096 points
                        reported
polar-accuracy,         The polar output against NumPy: magnitude and phase
polar-accuracy-model    within 2^-24 of full scale, ln and dB within the
                        magnitude's bound carried through the log plus 2^-24
======================= ========================================================

The FFT is radix 2 with decimation in time. Each vector of the bit-reversed
input is one indexed load, because reversing n = 64j + p puts the reversed p
above the reversed j, so one index vector serves every j and only the base
address moves. Stages 0 to 5 pair elements inside a vector. For them two
vectors at a time go through VBFLY, which puts every upper butterfly input in
one register and every lower input in the next. VROTK turns the lower inputs
by their twiddles (index vector ``p & (d-1)``), VMSUR and VMACR against -1.0
with SHIFT 1 form ``(a + wb) / 2`` and ``(a - wb) / 2`` with one rounding, and
a second VBFLY puts the pairs back. Stage 1 uses SHIFT 2 instead, which is the
extra halving before stage 2, the first with a twiddle of 1/8 turn. Stages 6
and up pair whole vectors and go through the TCM.

The measured SNR, from ``make fft-accuracy-model`` on the model's output, is
150.8 to 151.2 dB for four random 1,024-point blocks, 157.7 dB for the
headroom block and 145.0 dB for 4,096 points, in the CI run on commit
766383b. The design's output is bit-exact, so ``fft-accuracy`` gives the same
figure for every block it runs. It runs the first three random blocks only,
so the README gives 150.9 to 151.2 dB.

Q15 extremes
~~~~~~~~~~~~

VREDMAX and VREDMIN in Q15 format take the maximum or minimum of each half on
its own, as VREDSUM sums each half. For example, at VL 2 with elements
0x7FFF8000 and 0x00017FFF, VREDMAX gives 0x7FFF7FFF, where a whole-element
maximum would give 0x7FFF8000 (``permute_q15_reductions``).

VD+1 of a two-output instruction is taken to wrap from v31 to v0, as the
element operand register does, and the programs never use VD = 31 with two
outputs.

Load and store rates
--------------------

``lsu_rates`` measures streams of loads and of stores against the figures of
the specification, section "Load and store rates". A strided stream is 40
VL-64 instructions with a stride of 1, 2, 3, 4, 8, 16 or 64 words, each one
starting 64 strides after the one before in a circular buffer, so that every
group meets the same banks. An indexed stream is 80 instructions whose
offsets come from eight registers, each holding 64 distinct words drawn at
random from 4,096, or, for the crowded stream, from the 1,024 of them that
lie in banks 0 to 3. Loads write sixteen registers in turn, so that none waits
for an earlier write, and an index register never shares a register file bank
with the data register of its instruction, which would cost a store a second
read cycle per group. The counters are frozen, read and let run again once
eight instructions have committed and once more eight instructions before the
end. COUNT0 and COUNT6 (COUNT7 for stores) between the two snapshots give the
window, about 190 groups of a strided stream and 510 of an indexed one, well
past the 32nd group. The stream then runs to the end and is checked against
the model like any other program.

A strided stream must take ``max(k, 4W/3, 1)`` cycles per group, or 12 when
all eight words of a group fall into one bank. The specification times the
span from the first to the last group taken, to within four cycles. A window
of G groups can also hold most of the gap before its first group and after its
last, so the case accepts (G-1) to (G+1) times the figure, with four cycles
more at either end. An indexed stream must take the sum of the busiest-bank
counts of its groups to within 3 percent, with 8 cycles more at either end of
the window for a group cut in two. A stream outside its bounds fails the case,
faster or slower, because the specification gives each figure as an equality.
The crowded stream has a floor only, the larger of the mean busiest-bank count
and 4/3 cycles per word of the busiest bank, and fails only below it.

The counters cannot time single groups, so the strided bound here is loose by
one group period. ``unit-lsu`` times every group of its strided streams at the
operand port and holds every span from the 32nd group to the four cycles of
the specification (``doc/lsu.rst``, "Verification").

The figures below come from ``build/top/Vtb_top +test=lsu_rates``, which also
writes them to ``build/top/results.txt``. Loads and stores gave the same
cycles for every stride.

============ ====== ====== ========== ==========
Stream       Groups Cycles Per group  Specified
============ ====== ====== ========== ==========
Stride 1     186    186    1.000      1
Stride 2     187    250    1.337      4/3
Stride 3     186    186    1.000      1
Stride 4     190    506    2.663      8/3
Stride 8     191    1018   5.330      16/3
Stride 16    191    2298   12.031     12
Stride 64    191    2298   12.031     12
Load idx 1   509    1194   2.346      2.344
Load idx 2   509    1010   1.984      1.984
Store idx 1  508    1018   2.004      2.000
Store idx 2  508    970    1.909      1.906
Load crowd   511    1914   3.746      3.703 min
Store crowd  510    1834   3.596      3.578 min
============ ====== ====== ========== ==========

``lsu_store_hold`` measures the hold of loads behind a waiting indexed store
(specification, "Loads behind waiting stores"). Three strided groups with all
eight words in bank 0 go first, so that an indexed store of one group, also in
bank 0, waits behind them in the store buffer. Its words are 144 apart and
its range covers 1,009 words. Four VL-64 indexed loads follow. They read banks
1 to 8 only, so the bank queues never order them behind the stores. The
program runs five times:

- loads alone;
- a fourth strided group in place of the indexed store, far from the loads;
- the indexed store, with the loads outside its range;
- the indexed store, with every load group inside its range but no word shared;
- the same, with one word of the first group shared.

Each run polls COUNT6 and COUNT7 from a CLEAR written just before the first
command and notes when the last load group was taken. The strided-only run
has the same words in bank 0 as the three with the indexed store, so it is the
baseline. Loads outside the range must take as long as the baseline, loads
inside the range exactly as long as those that share a word, and those must
be held. Each comparison allows 6 cycles, two polls. In
``build/top/Vtb_top +test=lsu_store_hold`` the last load group was taken after
48 cycles alone, 78 behind the strided groups, 78 outside the range, 94 inside
the range and 96 with a shared word, so the range compare cost the loads 16
cycles. These figures are from the tree with the register stage of nvp_tcm.

Traps
-----

The host model in the top-level harness answers every trap the way a driver
would. It enables IRQ_EN.TRAP and HALT, and when ``irq_o`` rises it reads
STATUS, IRQ_STATUS and the trap record, checks them against the model, waits
for STATUS.QUIESCENT, compares the whole TCM, the register file and FLAGS with
the model, removes the cause, clears IRQ_STATUS and writes CTRL.RESUME.

For a protection fault or a watchpoint the model predicts the trapping
instruction, the element, the detail, the taken flags, TRAP_POS and the
committed LOOPn, FILL, An and MODE exactly. For an interrupt, a halt or an
abort the design chooses the point, so the harness checks that it is one the
interrupt rule allows: the instruction the model commits next, at its resume
element or at a later group boundary of a load or store, with no fault of the
model below it. The model then stops there and runs the elements below the
point. A region fault is removed by opening every region that denies the
element, and a watchpoint is left in place because the taken flag suppresses
it on resume. With a chance set per case the handler then arms a new region or
watchpoint elsewhere, writes MODE and CTRL.HALT while trapped and clears a
random subset of FLAGS (checking the value left), or leaves ``irq_req_i`` high
through the resume, which must trap again at once. The clears keep the FLAGS
reads of ``trap_mixed_1`` and ``_2`` from settling at every flag set. A host
plan can also have the handler write a given MODE and disable every watchpoint
at each trap (``mode_at_trap`` and ``unwatch_at_trap``).

Requests come at seeded cycles. An interrupt is held until a trap with cause 4
is taken, and a request that a fault trap overtook is raised again after the
resume. Entry latency is the number of cycles from detection to the cycle in
which ``irq_o`` rises, which is the cycle STATUS.TRAPPED or HALTED rises. For
an interrupt or a halt, detection is taken from the ports (the cycle after the
sampling edge of ``irq_req_i``, or after the access phase of the CTRL.HALT
write).

An ABORT written while the unit runs or is idle is an entry too, but it raises
neither TRAPPED nor HALTED, so ``irq_o`` stays low. Its detection is the cycle
after the access phase of the write. The harness reads TRAP_CAUSE, TRAP_POS and
TRAP_SCALAR at the ports in every cycle from then on, and the entry ends in the
first cycle in which the record differs from the one read in the access phase.
The record must then hold cause 6 with TRAPPED and HALTED low. The case fails
when the entry takes more than 32 cycles, or when ``cmd_ready_o`` rises again
with the record unchanged. An ABORT that finds the unit trapped or halted in
its detection cycle keeps the record and is not an entry. An ABORT sent while
the unit runs is also held to 34 cycles from the write to the rise of
``cmd_ready_o``. With the limit lowered to 8 cycles on a copy of the harness,
``trap_abort_queues`` failed on its two aborts requested 10 cycles after the
load, whose entries take 9 cycles.

For a protection fault, a binary32 exception or a watchpoint, the harness
works out the detection cycle from what crosses the unit boundaries, and never
from inside nvp_trap, so a slow path from a unit's fault into nvp_trap counts
against the bound. ``tb_top`` brings out two kinds of report as nvp_top
connects them:

- the dispatch handshake into nvp_issue, with the tag, the group count,
  ``may_trap``, the unit, the function, the trap enables of the instruction's
  mode and the resume element;
- the clear ports of nvp_lsu, nvp_fma and nvp_perm, with the tag, the group,
  and for a fault its cause and lane. nvp_lsu reports a group from its check
  stage and nvp_fma from its rounding stage.

From these the harness keeps its own window of uncleared instructions in
dispatch order. Loads, stores, binary32 instructions whose mode has TRAP_OVF
or TRAP_INV set, and VMVS (held at the horizon until nvp_perm has read its
element, as the specification says under permute instructions) are uncleared
until every group below the group count has cleared. A resumed instruction
counts its groups below the resume element's group as cleared, and all of its
groups when the committed MODE.VL is at or below the resume element. A squash
empties the window, since everything older than the trap point has committed
by then. A fault is detected in the first cycle in which its report has
arrived, it is the first fault of the oldest instruction left in the window,
and every lower group of that instruction has cleared. That cycle is the later
of the unit's report and the last clear of an older instruction or lower group,
so it follows the specification's definition in "Uncleared instructions and
the horizon" and does not depend on the register file or TCM timing.

A fault trap fails the case when its entry takes more than 32 cycles from that
cycle, or when the harness has no detection of the same cause and element
before the entry. A dispatch with groups to run whose ``may_trap`` disagrees
with the list above fails as well, because the window would then differ from
the one nvp_trap keeps.
Each case prints the worst latency of the interrupts and halts together, of
the abort entries and of each fault cause on its own.

In one run of every ``trap_*`` and ``fp_trap_*`` case and ``trap_levels`` on
the harness of commit 05d69a2, every fault trap found its detection, and the
worst entry took 20 cycles from an interrupt or a halt, 8 from a protection
fault (``trap_mixed_2``), 4 from a binary32 exception (``trap_mixed_2``) and 4
from a watchpoint (``trap_r5``). The check was tried once by hand on a copy of
the design in which nvp_trap saw the clear port of nvp_lsu through 40 flops.
``trap_r1`` then failed on both its watchpoint traps with 43 cycles from
detection, and ``trap_chained_consumer`` on its protection and watchpoint
traps before ``EntryBounded`` fired.

At the end of every run the trapped model's TCM, registers, accumulators,
address registers, MODE, FLAGS and commit count must equal those of a second
model that ran the same program without any trap, and the design's TCM,
registers and committed state must equal the trapped model's. A flag that the
handler cleared may be missing from the trapped model's FLAGS, and no flag may
be extra. ``resume_vl_lowered`` skips the run without traps, because the MODE
its handler writes changes what the rest of the program does.

Accumulators
~~~~~~~~~~~~

The design's accumulators have no backdoor, so we read them with instructions.
Every trap program starts by clearing accumulator vector 0 at VL 64, which
covers all eight entries of every lane, and ends with three Q31 readouts of it
with floor rounding and wrap, at n = 0 (SHIFT -31), n = 31 and n = 48. They
give bits 0 to 31, 31 to 62 and 48 to 79, so every bit of every entry is
compared. The probe that the harness sends after an aborted run is the same
three readouts into other registers.

While the unit is trapped no instruction can run ahead of the trapping one,
so a readout cannot be taken at the trap point and the run then resumed.
Instead each run is repeated from the same seed once per trap point it took,
and the host aborts at that trap point instead of resuming. An abort leaves
the accumulators as the trap point found them, and the probe then runs. The
repeated run must stop at a trap with the same TRAP_CAUSE and TRAP_POS as the
first run, or the case fails. Trap point k of a run is thus compared in full,
at the cost of k partial runs. The cases built on ``with_readout`` probe every
trap point, except the first run of ``trap_chained_reduction`` and
``_binary32`` that counts permute groups, which is probed at its end only, and
the two FIR cases below. A trap point before the clearing commands have
committed is not probed, and each case prints its probe counts into
``build/top/results.txt``.

``trap_fir`` and ``trap_fir_piled`` take 130 and 135 trap points, and their
runs are long, so they probe every other trap point (1, 3, 5 and so on). The
even trap points are compared only through the readouts at the end of the run.
The case times below were taken on the shared machine under a load average of
18 to 37, within ``make test-top JOBS=3`` or as a single run of
``build/top/Vtb_top``, both built without coverage, as marked. Probing every
trap point passed in that single run. The whole of ``make test-top JOBS=3``
took 28.0 minutes with every fourth point probed and 25.6 minutes with every
other point, because the other cases ran faster on a lighter load.

============================== ============ ============ ===================
Trap points probed             ``trap_fir`` Piled        Measured in
============================== ============ ============ ===================
Every fourth (33 and 34)       592 s        581 s        ``make test-top``
Every one (130)                2,798 s      not run      single run
Every other (65 and 68)        1,139 s      1,193 s      ``make test-top``
============================== ============ ============ ===================

After an ABORT the accumulators hold the work of every instruction older than
the abort point. No squashed instruction may reach them, and an abort point
inside a MAC instruction is always at element 0. ``trap_abort`` runs its
programs through ``with_readout`` and probes after each of its five aborts,
before the program that follows. ``trap_abort_queues`` sets the accumulators
to v1 squared at the start of its program and ends the program with a VMAC
behind the slow loads, which every abort of the sweep squashes. It probes
after the program that follows the abort, which leaves the accumulators alone,
so a squashed VMAC that lands late is caught as well. A reset leaves the
accumulators unknown, so ``trap_reset`` compares them only in the run after
each reset, whose program clears them, adds v1 times v2 into accumulator
vector 0 and reads them out.

======================= ========================================================
Test                    What it covers
======================= ========================================================
trap_random_1 to _4     Random programs under interrupts every 60 to 400 cycles,
                        halts, a region and a watchpoint re-armed after 60% of
                        the traps, held requests and writes while trapped
trap_fir                The FIR with a watchpoint on element 63 of one delay-
                        line vector (one trap per sample), interrupts and halts
trap_last_iterations    Three loop levels with a watchpoint in the last outer
                        iteration, one in the last middle iteration and a region
                        in the last innermost iteration, alone and under
                        interrupts
trap_last_element_wrap  A load that ends an inner and an outer body traps at
                        its last element in the last inner iteration, where the
                        outer loop wraps, alone and under interrupts
trap_circular_wrap      A 12-word circular buffer that wraps at element 2 of
                        group 0, a watchpoint on the wrapped word and a region
                        on a store, alone and under interrupts
trap_chained_consumer   A MAC and readout chained behind a load that faults at
                        element 20, alone and under interrupts
trap_buffer_fill        Interrupts every 10 to 90 cycles while a 40-entry body
                        fills the loop buffer from a slow command stream
trap_perm_drain         A slide whose outputs wait in the permute unit's drain,
                        squashed by a fault of an older load or store (see
                        "Permute drain")
review rows             ``trap_r1``, ``trap_r3``, ``trap_r4``, ``trap_r5`` and
                        ``trap_r12`` for the design review rows of the same
                        name, most of them under an interrupt at every cycle or
                        every few cycles of a sweep (see "Design review")
trap_2_1 to _3          The design review rows 2-1, 2-2 and 2-3
trap_2_1_binary32       Row 2-1 with a binary32 VFMA whose element operand v3[2]
                        is in its own destination. Elements 21 and 45 overflow
                        in both VFMAs, so each resumes twice after its lanes
                        overwrote v3[2], alone and under an interrupt at every
                        cycle of a sweep
trap_mixed_1, _2        Mixed-format random programs whose trap-enable windows
                        hold binary32 instructions on special operands and
                        VQCVTF of register elements, so that overflow and
                        invalid trap among the other causes of trap_random
trap_fp_overflow_group  An enabled overflow at element 16, the first lane of
                        group 2, alone and under an interrupt at every cycle
                        around it, half of them held through the resume. The
                        overflow must trap exactly once in every run
trap_fp_full_horizon    VL 8 and a loop of 200 passes over four independent
                        VFMAs with both trap enables, under interrupts every 5
                        to 60 cycles, each taken within 32 cycles
trap_abort              ABORT at three cycles of a running program and at the
                        first and fourth trap, each followed by the accumulator
                        probe and a program that must run normally from the
                        committed An and MODE
trap_abort_queues       ABORT at 16 cycles of a program in which a slow strided
                        load is the horizon, an older VFADD waits in the FMA
                        queue with a younger one behind it and a younger VADD
                        has issued groups of v7. The program after the abort
                        takes the same window slots and reads and writes v7,
                        and the accumulator probe follows it
trap_reset              Reset one to twelve cycles after an interrupt request
                        and one to eight cycles after a RESUME write, the
                        first transfer of every port after it with TRAP_CAUSE
                        as the APB read (see "Reset"), the reset values of the
                        trap record, and the program again to the end with the
                        accumulators written and read out
trap_fill_inner_end     A watchpoint on a VLD at VL 8 that is the last entry of
                        an inner body of count 3 and an outer body of count 2,
                        at full command rate and with command gaps. Each of the
                        six passes traps, and FILL must read 0x103 at the first
                        trap and 0x004 at the later ones, because the load has
                        committed once by then
abort_open_body         ABORT 40 cycles after a LOOP of six entries of which
                        one has arrived, then a LOOP of count 1 over six RETs,
                        and in a second run a LOOP of count 3 over a RET, four
                        ADDAs and a GETA. ERROR and IRQ_STATUS.ERROR must stay
                        clear and the body must run its count
resume_vl_lowered       The handler writes MODE with a new VL while trapped: a
                        VFMUL overflow at element 42 with VL 41, 42 and 45 and
                        at element 21 with VL 17, and a store watchpoint at
                        element 42 with VL 45 and 41, disabled before the
                        resume. The trapping instruction must run elements e to
                        VL-1 of the new VL and none when e is at or above it,
                        and the RET and the vector instructions after it must
                        run to idle
trap_entry_*            An interrupt at every cycle around a horizon
                        instruction whose issued groups wait in nvp_lsu or
                        nvp_fma, with up to fifteen cleared instructions behind
                        it, and halts and aborts on the slowest of them, each
                        entry within 32 cycles (see "Entry behind held groups")
binary32 write stall    ``trap_binary32_write_stall`` sets MODE.TRAP_OVF by
                        SETMODE with every vector register zero, then runs
                        VFADD v10, v2, v6, a VLD of v2 from a3 with a stride of
                        16 bytes, VFADD v2, v3, v1, a VROTA of v7 by an angle
                        in S0, VFADD v6, v11, v1, VFADD v2, v11, v4 and 16
                        NOPs. One interrupt, halt or ABORT per run, at every
                        cycle from 1 to 100 after the first command transfer
                        (see "Binary32 write stalls")
apb_map_reset           Every word of the 4 KiB APB space after reset and after
                        FREEZE and CLEAR of the counters: ID, STATUS, COUNT0
                        by the cycles since reset, every other offset and
                        every unnamed bit 0
apb_map_state           Every word of the APB space with every writable
                        register set, the counters holding known group counts,
                        a0 to a7 holding their own values, while trapped inside
                        three nested loops and again when idle, after writes
                        that flip every named bit, after refused MODE writes
                        and after all-ones writes to every read-only and
                        unlisted offset, against the register map and the
                        reference model
apb_read_phases         ``prdata_o`` against the register map in every cycle of
                        reads and writes, back to back, after writes and after
                        idle cycles (see "APB read select")
======================= ========================================================

Each case prints its trap points by cause into ``build/top/results.txt``, and
``+trace`` prints every request and trap as it happens.

The request schedule stands still while the unit is trapped or halted, so that
requests do not pile up behind a trap and hold the unit at one point.
``trap_random_3_piled`` and ``trap_fir_piled`` run without that pause, with
the traffic of their base cases, because the piled-up schedule found failures
of its own. A case that fails for a known reason is listed with its first
failure in ``dv/known_failures.txt``, and ``make test`` counts it apart. A
failing run of a directed trap case prints its step number and its interrupt
cycles, so that it can be repeated alone.

For a binary32 trap the model predicts the point as for a fault, and the host
resumes without changing anything, so the trapping element writes its default
result on resume. The run without traps that every run is compared with
resumes its own binary32 traps in the same way.

Binary32 write stalls
~~~~~~~~~~~~~~~~~~~~~

A binary32 instruction with a trap enabled clears each group at its rounding
stage, so when its write head waits for a bank, the groups behind it wait
unchecked and an entry waits with them. In ``trap_binary32_write_stall`` the
VROTA is older than the last two VFADDs and writes v7 and v8 every other
cycle, one bank ahead of the binary32 write head. The register file must serve
the binary32 port first ("Concurrency" in the interface specification), or
those writes lose every second cycle to the rotator.

The case first runs the program without a request to find the cycle of its
last commit. The harness raises no request from that cycle on, so runs planned
there must take no trap, and every earlier run must take exactly its own
trap. The host times each entry and fails it above 32 cycles (see "Traps"),
and the case prints the worst entry of each request kind with its cycle.

On this tree the last commit comes 84 cycles after the first command, and the
worst entry is 26 cycles for each kind (the interrupt at 56 cycles, the halt
and the ABORT at 55), over 83 entries of each. On a copy with the write
arbiter of commit 7f6b34c, which served every port by age, the last commit
came at 91 cycles, and the interrupt at 56 and the halt and ABORT at 55 each
took 33 cycles. ``EntryBounded`` in nvp_trap_ctrl stops that run at the first
of them. With ``+verilator+error+limit+1000`` it runs on, and the harness
fails the same three entries itself.

Chained reductions
~~~~~~~~~~~~~~~~~~

A reduction writes its output only after it has read every group of its
source, so when it is chained behind a producer that traps in its last group,
it has already read the earlier groups and must be squashed and run again in
full after the resume. The cases below put VREDSUM, VREDMAX and VREDMIN in
Q31 and Q15 format, saturating and wrapping, behind such producers. Each one
states the traps every run must take, and the case fails on any other count or
when its interrupt runs take no interrupt at all.

``trap_chained_reduction``
    Four loads, each with a region on an element of its last group (61, 56,
    63, and 60 at VL 61), each read by two or three reductions behind it. The
    third load strides 64 bytes into one bank, so its groups arrive slowly.
    Nine results (RET and GETA) are taken across the traps. The program runs
    alone, with 60% result stalls, and under an interrupt at every third cycle
    of a 290-cycle sweep, a third of them held through the resume, with 4
    protection traps per run. A first run reads COUNT5 at its first trap and
    fails unless the permute unit had taken a group of the chained VREDSUM by
    then (it reads 3).
``trap_chained_reduction_watch``
    The same program and runs with watchpoints on element 63 of the first load
    and on element 60 of the first, second and fourth loads (one watchpoint on
    an offset mask), 4 watchpoint traps per run.
``trap_chained_reduction_random``
    The regions and watchpoints together, so the fourth load faults and then
    hits its watchpoint at the same element, under one to three interrupts at
    seeded cycles in each of 40 runs with seeded command gaps and result
    stalls. Every run takes 4 protection and 4 watchpoint traps.
``trap_chained_reduction_binary32``
    A VFMUL with TRAP_OVF that overflows at element 60 feeds a VREDMAX, which
    reads its binary32 words as Q31, and a VQCVTF with TRAP_INV that clamps
    element 62 feeds a Q31 VREDSUM and a Q15 VREDMIN. Alone, with slow
    results, and under an interrupt at every second cycle of a 110-cycle
    sweep, with 2 binary32 traps per run. COUNT5 reads 5 at the first trap.
``trap_chained_reduction_loops``
    Three loop levels of 2, 3 and 2 iterations, each body a load with a
    reduction on it, and the innermost reduction is the last entry of all
    three bodies. Regions sit in the last outer iteration, in the last inner
    iteration of the second middle iteration and in the very last inner
    iteration, and watchpoints in the last middle iteration of each outer
    iteration, so every run takes 3 protection and 2 watchpoint traps. The
    program runs alone, with slow results, under an interrupt at every fourth
    cycle of a 230-cycle sweep and in 24 runs with seeded interrupts.
``trap_chained_reduction_vmvs``
    ``trap_chained_reduction`` with its five reduction results returned by
    VMVS instead of RET.
``trap_vmvs_interrupt``
    A VMVS of element 63 behind the load that writes it, and a VMVS of
    element 5 with a VREDMAX of the same register behind it, each under an
    interrupt at every cycle of a sweep. It found two faults, both fixed: an
    interrupt stopped a VMVS at element 8 to 56 instead of 0, and a committed
    VMVS with groups still to read waited for the resume to read them, so the
    reduction behind it never wrote and STATUS.QUIESCENT never rose.
``trap_vmvs_after_reduction``
    A VREDMAX of v29 into v15 at VL 64, a SETA and a VMVS of element 2 of v6,
    which waits behind the reduction, then twelve NOPs. The program runs under
    one interrupt, one halt or one ABORT per run, at every cycle from 4 to 40
    after the load, so the request is detected before the VMVS dispatches and
    while it is the horizon with groups issued. Every run must take exactly its
    own trap, and every entry must end within 32 cycles of its detection. The
    testbench times the entry from the ports. An interrupt or halt ends when
    STATUS shows TRAPPED or HALTED, and the record must change in that cycle
    too. An abort ends in the cycle in which TRAP_CAUSE first reads 6, and the
    aborted run is probed and then runs the program again.
``trap_vmvs_after_reduction_loop``
    The same sweep with an 18-entry LOOP of count 0 over NOPs after the VMVS,
    so that the skipped body fills the window behind it.

The COUNT5 figures and the trap counts of every case are written to
``build/top/results.txt`` by ``make test-top``.

Permute drain
~~~~~~~~~~~~~

Once a permute instruction has all its input groups in, its outputs still to
be written move to the drain, and the next instruction's groups come in behind
them (permute unit document, "Operation"). ``trap_perm_drain`` squashes an
instruction while it sits in the drain. A VSLUP by 9 at VL 64 reads two
registers that nothing in the program writes, so it issues one group behind a
load or store. None of its outputs can be written while that older instruction
is the horizon, so its eight input groups fill all eight slots of the staging
buffer. A VSPLAT comes next because it keeps no element and needs no slot, so
the unit takes its first group as soon as the slide's last group is in, and
the slide's outputs move to the drain. A VMV, VZIP, VSLDN, VBFLY and a second
VSLUP follow, then a store of every destination and a load of the faulting
words. With a VMV in place of the VSPLAT the case never reached the drain,
because the VMV's first group waited for a free slot until the squash.

The fault is a region on element 63, 60, 57, 56, 50, 47, 40 or 33 of the load,
or of a store in its place, and a watchpoint on element 63 or 45 of the load.
Each program also runs with one and with two VFMULs ahead of the load, with
TRAP_OVF set. They never overflow, but their groups clear only at rounding,
so the horizon reaches the load later and the squash falls later in the
drain. The watchpoint stays armed and traps again on the final load. That
makes 48 runs with one protection trap each and 6 runs with two watchpoint
traps each, and every one is checked and probed like the other trap cases.

In a run of the case alone (``build/top/Vtb_top +test=trap_perm_drain
+coverage=FILE`` on a build with coverage), the design's cover point
``DrainDropped`` in nvp_perm was hit 99 times and ``SquashDropsInstruction``
114 times. Runs of each group alone, with a filter on the steps that is not
part of the harness, hit ``DrainDropped`` 23 times with no VFMUL ahead of the
load, 38 times with one and 38 with two, and both a faulting load and a
faulting store hit it in each group.

Entry behind held groups
~~~~~~~~~~~~~~~~~~~~~~~~

The interrupt rule fixes a trap point only once every issued group of the
horizon instruction H has passed its checks, and every instruction older than
the trap point must commit before the entry ends. An entry is therefore long
when H's issued groups wait in a unit, or when H clears just ahead of a window
of cleared instructions that still have to commit. The ``trap_entry_*`` cases
build such programs and time every entry against the 32 cycles of the
specification ("Entry").

Each program holds one H, followed by fifteen cleared instructions (NOPs,
VMACs of other registers, or VMACs that read H's destination) and then an
uncleared instruction. A run without requests first finds H's dispatch and its
first and last group clear in the dispatch and clear reports of ``tb_top``.
The case then raises ``irq_req_i`` in one run per cycle, from 8 cycles before
H's dispatch to 8 after it, and from 16 cycles before H's first clear to 24
after its last. In every entry of these cases the last group clear came at
most 5 cycles after detection in nvp_lsu and 13 in nvp_fma, so the second
window starts before the first group of H issues. It ends after the cleared
instructions behind H have committed. Every run goes through
``run_counted_steps``, so the trap record, the committed state, the images and
the accumulators are checked against the model as in the other trap cases. A
held load or store runs at VL 16, which keeps the sweep short. The older work
runs at VL 64, because it takes 16 groups to fill the store buffer and the
bank queues.

========================== ===================================================
Case                       H and the work ahead of it
========================== ===================================================
``trap_entry_load_queue``  A unit-stride load behind two 64-word strided
                           stores into bank 0, then NOPs
``trap_entry_bank_load``   A bank-0 strided load behind two 64-word bank-0
                           loads, then VMACs of H's destination
``trap_entry_bank_store``  A bank-0 strided store behind two 64-word bank-0
                           stores, then VMACs
``trap_entry_store_range`` A load inside the range of an indexed store group
                           that waits in the store buffer behind a 64-word
                           bank-0 store, sharing no word with it
``trap_entry_held_load``   A unit-stride load behind such a held load
``trap_entry_crowded``     An indexed load with every group in bank 0, behind
                           two such indexed stores
``trap_entry_fp_queue``    A VQCVTF with TRAP_INV behind three VL-64 VFMAs
                           without trap enables
``trap_entry_fp_read``     A VFMUL with TRAP_OVF whose destination a VCROT
                           reads some 32 cycles late
``trap_entry_fp_write``    The same, with a VCROT that writes the destination
``trap_entry_fp_stall``    A VFMUL with TRAP_OVF behind a VFADD, while three
                           VCROTs write
``trap_entry_reductions``  A unit-stride load behind three VREDSUMs, then NOPs
``trap_entry_requests``    CTRL.HALT, then CTRL.ABORT, at every cycle of the
                           ``trap_entry_fp_stall`` sweep
========================== ===================================================

Interrupt and halt entries are timed by the host as described under "Traps".
A port monitor in the case times them again and lists each one by its
detection cycle relative to H's dispatch, and ``+entries`` prints the list.
An abort raises no ``irq_o``, and the host holds it only to the 34 cycles to
``cmd_ready_o``. The case therefore times an abort to the squash of nvp_top,
plus the cycles from the squash to ``irq_o`` that the halts of the same program
took, which was one cycle in every halt and interrupt entry of these cases. An
abort longer than 32 cycles by that count fails the case, and so does an abort
without a squash. To see both checks fail, we lowered the limit to 20 cycles
in a copy of the harness. ``trap_entry_fp_stall`` then failed on its 9
interrupt entries of 21 to 28 cycles, each named with its step and request
cycle, and ``trap_entry_requests`` on its 9 aborts of the same lengths.

The table gives the worst entry of each case in a run of each alone, on a
machine at a load of 5 to 9. Detection counts in cycles from H's dispatch, and
the last two columns say what the worst entry waited for: the last clear of a
group and the commits during the entry.

========================== ======= ===== ========= ========== ======= ======
Case                       Entries Worst Detection Last clear Commits Time
========================== ======= ===== ========= ========== ======= ======
``trap_entry_load_queue``  70      21    +68       +5         13      24 s
``trap_entry_bank_load``   70      22    +112      +5         14      27 s
``trap_entry_bank_store``  70      21    +68       +5         13      27 s
``trap_entry_store_range`` 45      15    +7        +5         10      15 s
``trap_entry_held_load``   59      20    +109      +5         12      20 s
``trap_entry_crowded``     70      21    +68       +5         13      26 s
``trap_entry_fp_queue``    65      26    +53       +9         14      23 s
``trap_entry_fp_read``     72      25    +41       +9         13      25 s
``trap_entry_fp_write``    72      27    +67       +9         15      26 s
``trap_entry_fp_stall``    69      28    +48       +13        12      25 s
``trap_entry_reductions``  76      23    +45       +5         15      26 s
``trap_entry_requests``    69, 69  28    +48       +13        12      35 s
========================== ======= ===== ========= ========== ======= ======

No entry exceeded 32 cycles. In every program the longest entries come when H
issues its last group just before detection. The entry then waits for those
groups to clear and for H and the instructions behind it to commit, one a
cycle, up to 16 commits in one entry. While H still has groups to issue, the
trap point is H itself and the entry takes 4 to 16 cycles. The older stores,
the range hold and the crowded banks delayed the issue of H's groups, never
their clears, which came within 5 cycles of detection in nvp_lsu. nvp_fma
cleared within 9 cycles, and within 13 in ``trap_entry_fp_stall``, whose
VFADD and VFMUL write while the three VCROTs do. H's groups issued only after
those of the older rotator and permute work, so that work did not lengthen an
entry. The worst halt and abort of ``trap_entry_requests`` match the worst
interrupt of the same program, and the slowest abort was complete 29 cycles
after its detection.

AXI4 slave
----------

The top-level harness drives the AXI4 slave from a master model
(``dv/top/top_axi.cpp``). The master keeps a byte image of the TCM, taken from
the RAM arrays or from the reference model before its first burst, and applies
each write burst to it when the burst's B arrives, a later FIXED beat over an
earlier one. It works out the address, byte lanes and response of every beat
from the rules in the interface specification, section "AXI4 slave", and
checks every R beat and B against them. ID, RLAST on the last beat only, the
response (OKAY or SLVERR, never EXOKAY), the bytes of the beat's lanes and
RDATA 0 on a refused beat are all compared.

Every cycle the master also checks the handshake rules, with the bursts
counted after the handshakes of the edge that begins the cycle. The readies
come from flops and do not wait for their valids. AWREADY must be high
exactly while fewer than two accepted write bursts lack beats, and ARREADY
whenever at most one read burst is open. Neither may be high while ten
bursts of its direction are open. WREADY may be high only while an accepted
write burst lacks beats, so a W beat is never taken in the cycle of its own
AW handshake. B may come only after the last W beat of its burst, and a
waiting R or B must hold its payload. The master offers the next address as
soon as the one before is taken. Without a master the harness expects
AWREADY and ARREADY high and the other AXI outputs low.

A read byte that an unfinished write can change may hold its old value or any
value the write puts there, because the specification leaves the order of a
read and a write in progress together free. Such a write is one without its B
at the read's AR handshake or one queued after it. Every other byte must hold
exactly the image value, so a read that starts after a B must see the write.

Apart from the cases of "AXI4 and the core on the same words" below, the
traffic stays in 0x18000 to 0x1FFFF. The FIR and biquad kernels never touch
that region, but the rotator and permute directed programs store into it, so
those run without AXI traffic. Refused bursts also go above 0x20000. At
the end of every case the region is read back over AXI, and the whole TCM is
compared through the RAM arrays, which finds a write that lands outside its
beat or at an alias of an address above the TCM.

===================== ============================================================
Test                  What it covers
===================== ============================================================
axi_random_1 to _3    1,200 random write and 1,200 random read bursts, in flight
                      together: INCR of 1 to 256 beats inside a 4 KiB page, WRAP
                      of 2 to 16 beats, FIXED of 1 to 16, sizes of 1 to 8 bytes,
                      unaligned starts, random strobes, IDs, attributes and
                      exclusive accesses. ``_1`` has valid gaps of 20% and ready
                      stalls of 30%, ``_2`` 50% and 60% with mostly narrow
                      beats, ``_3`` none and more long bursts
axi_rates             INCR of 256 beats and FIXED and WRAP of 16 in every size,
                      read and write, each alone with valids and readies held
                      high, then 128 beats in back-to-back bursts of 1, 2, 4 and
                      16 beats at consecutive addresses in every size. From the
                      fifth beat on every beat must follow in the next cycle. A
                      read and a write of 256 beats together must move beats 8
                      to 255 of each in at most two cycles a beat
axi_attributes        60 random bursts run twice from the same reset with the same
                      gaps, once with cache, protection, QoS and lock at 0 and
                      once random. Every handshake must come in the same cycle
axi_errors            Eighteen shapes written and then read: INCR above 0x20000
                      (at 0x20000, at 0x38000 and 0x80018000, which alias 0x18000
                      if a high bit is dropped, and at the top of the address
                      space), FIXED and WRAP above 0x20000, INCR across 0x20000
                      aligned and unaligned, beats of 16 and 128 bytes, burst
                      type 3, WRAP of 1, 3 and 32 beats and off its size, and two
                      exclusive bursts. Then random traffic with a quarter of the
                      bursts refused in one of these ways
axi_reset             Ten resets of the unit and the master together during
                      random traffic, most of them with a read and a write burst
                      both past their first beat. The master drops them and
                      holds a new AW, W and AR through the reset, beside a
                      command and an APB read. Each first transfer must come at
                      the edge given under "Reset" above. The bytes of an
                      abandoned write are not compared afterwards
axi_reset_idle        Six rounds of random traffic, each drained until no burst
                      is open and no valid is high, then a reset of the unit
                      alone zero to three cycles later, the first transfers as
                      in axi_reset, and the whole DMA region read back. Every
                      byte written before a reset must read back unchanged
axi_incr_carry        Eight INCR bursts whose address carries out of bit 31,
                      written and then read, from 0xFFFFFFF8, 0xFFFFFFF0,
                      0xFFFFF808 (the last beat carries), 0xFFFFFF00 (224 beats
                      after the carry) and unaligned starts of 1, 2 and 4-byte
                      beats up to 0xFFFFFFFF. Every beat is refused (SLVERR,
                      RDATA 0, no byte written), the lowest 4 KiB of the TCM
                      are read back over AXI and the whole TCM is compared
                      through the RAM arrays
fir_axi,              Use case 1, below
biquad_axi,
biquad_eq_axi
fir_double_buffer,    DMA and a running kernel taking turns on the same buffers,
biquad_double_buffer  see "AXI4 and the core on the same words"
axi_core_words_1      Random AXI bursts and core loads and stores meeting on the
to _3                 same words, same section
axi_core_words_4      Several core stores and several AXI beats on the same
to _6                 words, with AXI reads and core loads beside them, same
                      section
axi_reset_bytes       Twelve resets with a write burst past its first beat, and
                      every byte outside the abandoned beats compared at once,
                      same section
===================== ============================================================

AXI4 rates
~~~~~~~~~~

``axi_rates`` fails when a burst alone, or a run of back-to-back INCR bursts,
leaves a gap of more than one cycle between beats from the fifth beat on, and
when the read and the write of 256 beats together take more than two cycles a
beat from beat 8 on. These are the specification's promises in "Rate". The
figures below come from the case ``axi_rates`` of ``make test-top`` on this
tree, after the ready outputs moved to flops, and are the same as before the
move. The gaps are taken over every size, the cycle counts with 8-byte beats.

============================================== ==================== ===========
Traffic                                        Measured             Limit
============================================== ==================== ===========
Any burst alone, widest gap from beat 4 on     1 cycle              1 cycle
128 beats in back-to-back writes of 1, 2, 4    128 cycles each      none
and 16 beats
128 beats in back-to-back reads of 1, 2, 4     130, 129, 128, 128   none
and 16 beats                                   cycles
Widest gap from beat 4 on, back to back        1 cycle              1 cycle
Beats 8 to 255 of a write beside a read        278 cycles           494 cycles
Beats 8 to 255 of that read                    308 cycles           494 cycles
============================================== ==================== ===========

Use case 1 under AXI writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``fir_axi``, ``biquad_axi`` and ``biquad_eq_axi`` run their kernel twice,
each time from a reset. The first run has the AXI master idle, and the second has it writing
into 0x18000 to 0x1FFFF at 105 MB/s. The writes are INCR bursts of 1 to 32
beats of 8 bytes with every strobe set and random IDs and attributes. W beats
wait for a credit that grows by 1.64 bytes a cycle (105 MB/s at 64 MHz) up to
256 bytes, so bursts come with random gaps.

Each run is counted over the window that the specification gives as its
example. The harness writes COUNT_CTRL.CLEAR just before it loads the program,
so the only APB access between that write and the first command is the IRQ_EN
write of the host model. After the last commit it polls STATUS until IDLE is
set and then writes COUNT_CTRL.FREEZE. The counters take the events of the
cycles after the CLEAR access phase up to and including the FREEZE access
phase, so COUNT0 must equal the number of cycles between the two access
phases. The harness checks this, and it checks COUNT1 against the Q31 groups
that the MAC operand handshake shows in the same cycles. COUNT2 to COUNT5 must
read 0, COUNT_CTRL must read back FREEZE, and a second read of COUNT0 must
give the same value.

The utilization is COUNT1 / COUNT0. COUNT1 counts every Q31 group, so for the
FIR it includes the 512 readout groups that the testbench measurement of the
``fir`` case leaves out. The window also holds the first commands, the drain
of the last stores and up to four cycles of polling. The case fails below 90%
for the FIR and 85% for both biquad kernels.

With the writes running, the strobed bytes of the W beats taken in the window
must average 100 MB/s or more over COUNT0 cycles at 64 MHz. The specification
says that DMA traffic never changes the timing of the core, so all eleven
counters must equal those of the run without traffic. Both runs must be
bit-exact to the model at every commit and in the final registers and TCM.
After FREEZE the writes stop, the region is read back over AXI and compared
with the master's image, and its words go into the model for the final image
check.

The ``fir``, ``biquad`` and ``biquad_eq`` cases run without AXI traffic.
They write the output files for ``fir-accuracy``, ``biquad-accuracy`` and
``biquad-eq-accuracy`` and report the testbench measurement from the first to
the last multiply group.

AXI4 and the core on the same words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification leaves the order of a core access and an AXI access to the
same word free at the ports, and lets the host order them two ways: by waiting
for STATUS.IDLE or QUIESCENT before it reads results over AXI, and by waiting
for every B before it sends the commands that read the data. The double
buffering cases test that ordering, and the random cases test the outcomes
allowed when nothing orders the two.

In ``fir_double_buffer`` and ``biquad_double_buffer`` the host sends one block
of the kernel at a time, each on one of two buffer pairs. While block k runs,
the master reads block k-1's output from the other pair and then writes block
k+1's input there, in INCR bursts of 1 to 256 beats with random gaps. When
every B is in, the host polls STATUS until IDLE, reads FLAGS in the next
access and compares it with the model, puts the new input into the model and
sends block k+1. Every output byte read over AXI must equal the model, and the
case fails if a block ended before its DMA did, since the DMA would then not
have met a running kernel. Block k+1 of the FIR carries on with the delay line
and pointers that block k left. The biquad filters in place, so its pairs are
single buffers, read out before they are refilled.

======================== ==================================================
Kernel                   Buffers
======================== ==================================================
``fir_double_buffer``    Three blocks. Inputs at 0x10000 and 0x18000, outputs
                         at 0x14000 and 0x1C000, 16 KiB each
``biquad_double_buffer`` Four blocks in place at 0x08000 and 0x10000, 16 KiB
                         each with a spare vector either side
======================== ==================================================

The ``axi_core_words_*`` cases split 0x4000 to 0x5FFF into 32-byte blocks,
each with one role, and run a straight-line random program of 600 commands
beside random AXI bursts of every size that stay inside one block. The program
is made of indexed loads and stores whose offsets are register elements, VADD
on the store data and SETVL. Each role gives every word a short list of
outcomes that the specification allows.

============== ============================ ====================================
Role           Accesses                     Allowed outcome
============== ============================ ====================================
AXI written    AXI writes, core loads into  A loaded element holds the value its
               v16 to v23, AXI reads        word had when the load's command was
                                            sent (every write with its B before
                                            then applied) or a later one
Core stored    Core stores, AXI reads       An AXI read returns, for each word
                                            it covers, one whole value the core
                                            had stored there or the value before
                                            them, never one of a store whose
                                            command came after the read's beat
Both write     Core stores, exactly one AXI The final word is the core's last
               write burst                  word, or that word with the beat's
                                            strobed bytes on top
Core only      Core loads and stores        Exact, as the model
============== ============================ ====================================

Registers v16 to v23 are never read again, so an open outcome goes no
further. After the program the master drains, the host waits for IDLE and
QUIESCENT, and the harness checks each element and word against its list. The
model then takes the outcome the design chose, the region is read back over
AXI and must match exactly, and the final image check follows. Each case fails
unless some load met an AXI write to its word within 64 cycles, some AXI read
met a store within 64 cycles of its commit, and some AXI write landed on a
both-write word within 64 cycles after a store to it committed, which is the
store buffer's drain. The counts go to ``build/top/results.txt``.

Order of core stores and AXI beats
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases above give each shared word at most one AXI write. ``axi_core_words_4``
to ``_6`` test the rules of "Concurrency" for words that several core stores and
several AXI beats write, with AXI reads and core loads in between. They use
0x6000 to 0x65FF in 48 blocks of 32 bytes: 16 blocks written by both, 8 by AXI
alone, 12 stored by the core and read over AXI, and 12 that only the core
touches and that feed the store data. The program is sent in 12 chunks of 40
commands of the same kinds as above, and the stores go through six index
registers, mostly into the blocks that AXI reads. After each chunk the host
polls STATUS until QUIESCENT is set before it sends the next one. The AXI
master meanwhile runs INCR, WRAP and FIXED bursts (up to eight beats) of every
size, each inside one block, with random strobes.

Both sets of cases draw their commands from one generator
(``axi::add_core_mix`` in ``dv/top/top_core_words.cpp``), each with its own
weights, registers and VL list. The data of a store and the first source of a
VADD come from v1 to v6 or from the loaded registers v24 to v27 with equal
odds, and a VADD writes one of v1 to v6.

=========================== ======================= =======================
Parameter                   ``axi_core_words_1``    ``axi_core_words_4``
                            to ``_3``               to ``_6``
=========================== ======================= =======================
Stores                      35%                     38%
Loads into v16 to v23       25%                     22%
Loads into v24 to v27       15%                     12%
VADD                        18%                     22%
SETVL                       7%                      6%
Store index registers       v8 to v11               v8 to v13
Sink load index registers   v12 and v13             v14 and v15
Data load index registers   v14 and v15             v28 and v29
VL drawn by SETVL           64, 64, 33, 16 or 8     64, 64, 48, 33 or 16
=========================== ======================= =======================

For every word the harness records its core stores in program order, with the
cycle at which each command was sent and the cycle of the STATUS read that
closed its chunk. It also records the word's AXI beats in order, each with the
mask of its strobed bytes, its W handshake and the B of its burst. Two elements
of one store on the same word count as two stores, the lower of which may never
be seen. A state of the word is then three numbers: store i is the last core
store that has landed, j beats had landed before it, and k beats have landed
so far. The word holds store i with beats j+1 to k on top, and i = 0 stands for
the value before the program. The records bound the three numbers as follows.

=============================== ================================================
Bound                           Taken from
=============================== ================================================
k, lowest                       Beats whose B came before the AR handshake, or
                                for a load before its command was sent
k, highest                      Beats given on W by the R handshake, or for a
                                load by the STATUS read that closed its chunk
i of an AXI read, lowest        Stores of every chunk closed before the AR
                                handshake, and the store that an earlier AXI
                                read of the word returned
i of an AXI read, highest       Stores whose command was sent by the R
                                handshake
i of a load                     Exactly the stores before it in program order
j, lowest                       Beats whose B came before store i was sent
j, highest                      Beats given on W by the STATUS read that closed
                                the chunk of store i
=============================== ================================================

The commit probe does not bound a load, because a load commits once its
addresses pass their checks ("Nyssa-VPU architecture", section "Commit and the horizon")
and may read the TCM later. For example, a load committed at cycle 5205 in
``axi_core_words_4`` returned a word with a beat given at cycle 5212.

Each word of every served R beat, under the lanes of the beat, must equal a
state within these bounds, so a read that mixes the bytes of two versions
fails. The lowest store the read allows then becomes the lower bound for the
next AXI read of the word, and a read that allows only older stores fails as
an older core value than an earlier read returned. Each sink element must
equal a state within the load's bounds. At the end every word must hold its
last core store with the AXI beats after j on top, for some j within its
bounds, which is the rule for a word written by several of each. The model
then takes the values the design chose, the region is read back over AXI and
must match exactly, and the final image check follows.

For words that only AXI writes, a read that can only be an older AXI version
than an earlier read of the word returned fails too. Each case fails unless at least
20 words got two or more stores and two or more beats, some word ended with
AXI bytes over its last store, some AXI read met a store that had not been
seen to land, some read was bounded by an earlier one, the reads beside an AXI
write in flight saw both the old and the new value, and some load met an AXI
beat in flight. The figures below are from ``make test`` (its top-level part,
``make test-top``) in the CI run on commit 766383b, whose RTL and testbench
are those of this tree. They equal the figures first recorded here on an
earlier tree.

=============================================== ========= ========= =========
Count                                           ``_4``    ``_5``    ``_6``
=============================================== ========= ========= =========
AXI-read words checked                          4,150     3,607     3,581
of which beside a store not yet seen to land    2,627     1,829     1,744
of which bounded by an earlier read             1,138     753       631
of which beside an AXI write in flight, old     76        91        105
of which beside an AXI write in flight, new     68        101       88
Sink elements checked                           512       512       512
of which beside an AXI write in flight          269       250       294
Words with at least two stores and two beats    105       95        94
core stores to each of those words, mean        43.5      32.7      35.7
AXI beats to each of those words, mean          22.1      21.1      19.7
of which ended with AXI bytes on top            32        30        46
of which the records left one allowed value     57        54        41
=============================================== ========= ========= =========

Each check was shown to fail once, on a build of the harness with a wrong
expectation put in on purpose. These are deliberate test bugs, never
committed, and the design was not changed. Swapping the first and last store
of every word breaks the end-of-run rule. Replaying the AXI reads newest first
gives the harness the records of a design whose reads go back in time. The
other three narrow a bound, so that a write in flight may not be seen, the
stores of a chunk count as landed one chunk early, or a load must see one
store fewer.

=================================== ============================================
Deliberate test bug                 What fired (errors in ``_4``, ``_5``, ``_6``)
=================================== ============================================
First and last store swapped        The end-of-run check (211, 179, 187)
AXI reads replayed newest first     The earlier-read bound (2,485, 1,799, 1,755)
No write in flight may be seen      The read check (69, 102, 89)
Stores landed one chunk early       The read check (1,961, 1,235, 1,401)
One store fewer before each load    The load check (223, 259, 182)
=================================== ============================================

Writes abandoned by reset
~~~~~~~~~~~~~~~~~~~~~~~~~

A strobed byte of a write burst abandoned by reset may hold its old value or
the value of a beat taken for it before the reset, and every other byte keeps
its value. ``axi_reset_bytes`` takes every byte that a served beat of an
accepted burst without its B addresses, whatever the strobes, and checks that
every byte outside them is intact. The case
seeds the whole TCM, runs random traffic in 0x1B000 to 0x1FFFF, above the
probe's own write, and resets the unit and the master twelve times, each while
a write burst has taken at least one beat and has no B. After the release and
the probe program, and before any later write can cover them, the region is
read back over AXI and compared byte by byte, and the whole TCM is compared
through the RAM arrays. Each abandoned byte is then checked and counted by
what it holds (a strobe-low byte that changed, or a strobed byte with a value
that no taken beat gave, fails) and taken into the master's image as the reset
left it. The case also fails unless at least half of the resets hit a write in
mid-burst and the abandoned bytes showed both old values and values of taken
beats.

=================================================== ==========
Count (``axi_reset_bytes``)                         Bytes
=================================================== ==========
Bytes under the beats of abandoned bursts           9,436
with every strobe low                               2,332
with every strobe low, changed                      0
strobed, holding their old value                    4,483
strobed, holding the value of a beat taken on W     2,621
strobed, holding any other value                    0
=================================================== ==========

Two deliberate test bugs showed that the byte check fails: a byte just past
the abandoned beats flipped through the RAM array after the release (the AXI
read-back and then the array comparison fired), and a master that keeps the
old values of the abandoned bytes (2,588 errors, from the array comparison).

Port paths and reset net
------------------------

``make elab`` checks the port paths and the reset net with Yosys selections
in ``syn/elab.ys`` on the flattened design. The input cone of an output is
followed through gates and asynchronous memory read ports (every read port of
the elaborated design is one) and stops at flops and at the SRAM macros. The
check fails when an output other than ``prdata_o`` and ``pslverr_o`` has a
top-level input in its cone, and when the inputs in the cone of those two
differ from the table under "Port timing" in the interface specification, in
either direction. The script names the same inputs as that table, so the two
must be changed together. A cone is traced net by net rather than bit by bit,
which can only add inputs, so a failure may name a path that no single bit
has and must then be traced by hand.

For the reset, ``rst_ni`` may reach only the synchronizer flops, and neither
it nor the synchronizer's output may reach any cell pin other than an
asynchronous flop pin (ALOAD, ARST, CLR or SET). The synchronizer's output
must reach at least one such pin. In nvp_tcm the cone of every SRAM macro
input pin but A_CLK and A_MEN must hold no flop with an asynchronous clear,
set or load. "TCM and AXI slave" gives the rule under "Reset" and the check
under "Checks".

We planted six faults in throwaway copies of the RTL, and ``make elab`` failed
at the matching assertion on each: ``irq_req_i`` XORed into ``irq_o``,
``penable_i`` added to the select of ``prdata_o``, ``psel_i`` removed from
it, ``irq_o`` gated by the synchronized reset, one register block of
nvp_cmdq_regs reset synchronously, and ``rst_ni`` wired straight to
nvp_cmdq. Without the stop at flops, the cone of ``res_valid_o`` reaches
``clk_i``, ``rst_ni`` and twelve other inputs through clock and data pins.

Formal
------

``make formal`` checks nvp_issue, nvp_vrf and nvp_trap together, connected
as in nvp_top, in the harness ``dv/formal/nvp_formal_top.sv`` at two lanes and
four registers. nvp_issue and nvp_trap are built with two groups per register,
the smallest size at which a chain crosses from one group to the next.
nvp_vrf only accepts eight groups, so it is built with eight and sees groups 0
and 1. The window has two slots instead of 16 (``NVP_WINDOW_DEPTH`` set to 2
when the RTL is read), so tags are three bits wide and wrap after eight
dispatches. The shipped build, which does not set the define, keeps 16 slots.
Two slots are the fewest at which instructions still meet. Both slots can
hold instructions in flight at once, on different units, so two units can ask
for the same bank in the same cycle, and the younger instruction can read a
register group that the older one writes. With two groups to a register the
older instruction can have written group 0 and still owe group 1 when the
younger one reads group 0, which is a chain across groups. A squash needs
only the trapping instruction in the window, and the resume after it needs
one more dispatch. The reach task below finds each of these within ten
steps.
With one slot no instruction would ever wait on another.

The banks of nvp_vrf are the simulation model of nvp_ram_2p. The harness writes
zeros and never looks at operand data, so Yosys drops the bank contents. The
design's own assertions use implication, which the Yosys front end does not
take, so the proofs read the RTL with SYNTHESIS defined and those assertions
run in ``formal-sim`` only.

Every input of the harness is free and is shaped into legal traffic, so the
proofs carry no assumption. The traffic keeps these contracts of the
specification:

=================== ============================================================
Contract            Traffic of the harness
=================== ============================================================
Dispatch            Any instruction decode can produce, with one or two groups:
                    VD+1 only on the rotator and permute units, element
                    operands only on MAC and FMA, element numbers with eight
                    lanes to a group, and the resume context of nvp_trap on the
                    first dispatch after a resume (interface specification
                    "Instruction encoding", "Issue and commit" section
                    "Dispatch and release", "Trap taking and resume" section
                    "Resume")
Operand groups      Five units take groups from their collectors in order after
                    any delay and hold up to three each ("Register file" section
                    "Collectors"). ``lsu_space_i`` is free
Clears              Every group of a load, a store, a binary32 instruction with
                    a trap enabled and a VMVS clears once, in group order, or
                    reports a fault on a lane it has. Nothing more of an
                    instruction clears after its fault (interface
                    specification "Uncleared instructions and the horizon")
Writes              A write is asked for only while ``nvp_may_write`` allows it
                    on ``horizon_o`` and is held until ``wr_gnt_o``
                    ("Nyssa-VPU architecture" section "Commit and the horizon",
                    "Register file" section "Writes")
Squash              Every unit cuts its groups with ``nvp_squash_mask``, and the
                    kept lanes of the trapping instruction count as cleared
                    ("Trap taking and resume" section "The squash",
                    interface specification "Entry")
Done                A unit reports done after the effects of the last group
                    ("Issue and commit" section "Dispatch and release")
Host                Interrupt, HALT, RESUME and ABORT requests in any cycle.
                    ``quiescent_i`` is high when every unit and the window are
                    empty and no write waits in the bank registers of nvp_vrf
                    (interface specification "Requests" and "Abort",
                    "Trap taking and resume" section "Stopped and quiescent")
=================== ============================================================

The harness keeps a record for every window slot from dispatch until every
group the instruction has has cleared and landed: the groups (from the group
of a resume element to the group count, cut back by a squash), the
destinations, and which groups have issued, cleared, been written and landed.
The properties compare the design with these records. Each is a clocked
``assert property`` of one expression.

======================= ========================================================
Property                Meaning
======================= ========================================================
``ReadAfterWrite``      No bank read of register r group g is granted while an
                        older instruction still owes a write of r group g
``WriteInOrder``        No write of r group g lands while an older instruction
                        still owes one
``BankReadWrite``       The bank registers of nvp_vrf never hold a read and a
                        write of one word in the same cycle
``WriteOwnGroup``       A write lands only for a group its instruction has, on VD
                        or VD+1 as the instruction names them
``WriteOnce``           Each destination of each group is written at most once
``WriteBehindHorizon``  A write lands only when every older instruction has
                        cleared all its groups and its own group has cleared
``HorizonMatches``      ``horizon_o`` is the oldest instruction with a group that
                        has not cleared, with its cleared mask. Clears that a
                        VMVS receives during an entry do not count
``SquashUnlanded``      A squash drops no group that has been written or landed
``SquashYoungEnd``      A squash cuts only the young end of a unit stand-in
``NothingLost``         A done report finds every group of its instruction landed
``IssueOwnGroup``       Each group an instruction has issues once
``NoGroupSkipped``      nvp_issue still has to reach every group that has not
                        issued
``ElementGroup``        An element operand is read from register VS2 +
                        ADDR[7:6], group ADDR[5:3], lane ADDR[2:0]
``DispatchTag``,        Tags follow program order from the tail that each squash
``DispatchFreeRecord``  cuts back, and a slot is reused only after its record
                        has finished
``InvariantTail``,      The shared tail, commit pointer and window bounds of
``InvariantCommit``,    nvp_issue and nvp_trap, nvp_trap's cleared masks
``InvariantWindow``,    against the records, and an empty window while
``InvariantMirror``,    nvp_trap is stopped (the five window invariants)
``InvariantStopped``
======================= ========================================================

``dv/formal/formal.sby`` holds eight SymbiYosys tasks, each with its own
properties and a limit of 900 s. ``make formal`` runs them four at a time, and
then ``formal-sim``. On a machine busy with two layouts the read task had not
finished its eleventh frame after 400 s, against 178 s in a quieter run, so
the limit leaves room for a loaded CI machine. The induction that aims at the read and write properties
for every depth runs apart from them (``make formal-induction``, section
"Induction" below). A depth of N covers the reset cycle, step 0, and the N-1
cycles after it.

Six cover statements in the harness mark the corners of the window that a
bounded proof has to reach. The ``reach`` task looks for them in sby's cover
mode with ABORT requests tied off, as read and write see the design, and it
passes only when every cover is reached. Each cover is first reached at the
step below, so a proof sees it from a depth of one more than that step.

======================= ================================================ ====
Cover                   Reached when                                     Step
======================= ================================================ ====
``CoverSquash``         nvp_trap squashes                                4
``CoverFullWindow``     nvp_issue holds two instructions                 4
``CoverBankShared``     two units ask for the same bank in one cycle     4
``CoverChain``          a bank read takes a register group that an       7
                        older instruction has written while it still
                        owes its other group
``CoverResumeDispatch`` the first dispatch after a resume fires          7
``CoverTagWrap``        a dispatch takes tag 0 right after tag 7         10
======================= ================================================ ====

The dispatch after a squash also takes a lower tag than the one before it, so
``CoverTagWrap`` only counts a dispatch whose tag follows the previous one.

The table gives each task as ``make formal`` ran it on an earlier tree, with
other jobs keeping the load average near 14 on eight cores. The times are
wall-clock times from that run, which took 241 s in all, ``formal-sim``
included, at two slots only.

======== ================================== =============== =========== =======
Task     Properties                         Mode, depth     Result      Time
======== ================================== =============== =========== =======
pdr      DispatchTag                        abc pdr         proved      17 s
read     ReadAfterWrite, WriteInOrder,      abc bmc3, 11    no failure  178 s
         BankReadWrite
write    WriteOwnGroup, WriteOnce,          abc bmc3, 11    no failure  75 s
         WriteBehindHorizon
squash   HorizonMatches, SquashUnlanded,    abc bmc3, 12    no failure  160 s
         SquashYoungEnd, NothingLost,
         IssueOwnGroup, DispatchTag,
         DispatchFreeRecord and the five
         window invariants
places   the invariants of the induction    abc bmc3, 10    no failure  110 s
         below, with traps
lanes    ElementGroup, NoGroupSkipped       abc bmc3, 16    no failure  141 s
abort    IssueOwnGroup, DispatchFreeRecord  abc bmc3, 12    no failure  71 s
         with ABORT requests
reach    the six covers                     smtbmc yices,   all reached 21 s
                                            cover, 12
======== ================================== =============== =========== =======

That tree had no bank registers in nvp_vrf, so its read task did not check
``BankReadWrite``. Every bounded task is deep enough for a squash, a
full window, two units on one bank, a chain and the first dispatch after a
resume. Every task but places
also reaches a tag wrap, which needs depth 11. Every task removes
``RequestWritten``, which only ``formal-sim`` and the induction check.

The tasks read, write, squash, places and lanes tie ABORT requests off, so
that they look at the paths without the drain that follows an abort. Deeper
bounds do not fit, because each frame of abc bmc3 takes the solver about three
to six times as long as the frame before. Run at depth 16, two tasks at a
time, read finished frame 10 (depth 11) after 119 s of solver time, write
frame 11 after 205 s, squash frame 11 after 125 s, places frame 10 after
215 s, abort frame 12 after 195 s and lanes frame 15 after 101 s. In
``make formal``, with four tasks at once, each task took 1.1 to 1.4 times as
long as the same frames alone, counting about 17 s for sby to build the
model. One more frame for write,
places or abort would bring that task to about 300 s, which leaves too little
margin under the limit on a busy machine, so they stop one frame short.
ABC's ``pdr`` on the read and on the write properties at two slots, run by
hand with a limit of 300 s, was still in frame 7 when the limit ran out.

At four slots, tags wrap only at step 18, and read and write reached depth 10
and 11 within the limit, so no proof saw a wrap. We also tried other engines
on the read properties at four slots. ABC's ``pdr``, run by hand on the model
of the read task, was still in frame 6 after 155 s. smtbmc with yices, given
every property at once, took almost 7 minutes for step 6 alone. ABC's
``&scorr`` ahead of ``bmc3`` halved the time of read at depth 10 (75 s
against 152 s), which is worth one more frame at most.

``formal-sim`` builds the same harness in Verilator twice, at the proofs'
window of two slots and at the shipped window of 16 (``NVP_WINDOW_DEPTH`` given
on the Verilator command line), and runs each build for 200,000 cycles of
random choices. It checks every property above, the invariants of the
induction and the design's own assertions, and goes on past a failed
assertion so that it lists all of them. At 16 slots this is simulation only,
since no proof runs at that size. During a trap entry every unit moves at
once, because ``EntryBounded`` in nvp_trap_ctrl relies on units that clear
promptly. A run also fails when dispatches, reads, writes, done reports,
faults, squashes, resumes or restarts after an abort are too few (fewer than
1000 of the first four, fewer than 10 of the others). Verilator counts the six
covers in ``coverage.dat`` under ``build/formal/sim2`` and
``build/formal/sim16`` but does not fail on one that was missed.

The table gives the counts of ``make formal-sim`` on this tree, which printed
``PASS formal-sim-window2`` and ``PASS formal-sim-window16``. The counts it
prints at two slots equal those of the CI run on commit 766383b, whose ``make
formal`` built the harness at two slots only.

=================================== ============ ============
Count                               Two slots    16 slots
=================================== ============ ============
Dispatches                          33,426       67,865
Reads                               54,388       100,213
Writes                              24,755       45,304
Done reports                        24,317       44,650
Faults                              265          415
Squashes                            2,404        2,192
Resumes                             2,276        2,051
Restarts after an abort             121          119
``CoverFullWindow``                 122,898      51,656
``CoverTagWrap``                    4,112        1,049
``CoverSquash``                     2,404        2,192
``CoverResumeDispatch``             2,143        1,946
``CoverBankShared``                 557          2,946
``CoverChain``                      1,777        9,936
Run time                            3.8 s        14.5 s
=================================== ============ ============

On an earlier tree the harness found three faults of the lane numbering and
the abort. Each is given with the checks that failed on it there:

- Element numbers taken apart with the ``Lanes`` parameter of nvp_issue,
  where the specification, nvp_loop and nvp_trap put eight lanes in a group,
  fail ``ElementGroup`` in lanes and ``NoGroupSkipped`` and ``EntryBounded``
  in ``formal-sim``. At two lanes such a fault reads an element operand at
  ADDR 8 from group 0, and a resume above group 0 starts at the wrong group
  and leaves the horizon stuck. At eight lanes, as in the shipped build, the
  two numberings agree.
- An ABORT that returns to running without a resume leaves squashed slots
  waiting in a unit queue of nvp_issue behind an older instruction, and a new
  instruction that takes such a slot is offered twice or on the wrong unit.
  This fails ``IssueOwnGroup`` in abort and ``ReadTagsDistinct`` in nvp_vrf.
- An ABORT that leaves clear the ready bits of squashed groups that had
  issued makes a later instruction that uses such a group wait forever, which
  shows as a hang in ``formal-sim``.

After an abort nvp_trap holds dispatch until the unit is quiescent and
then restarts nvp_issue as a resume does ("Trap taking and resume", section "Abort"). This also
keeps a new instruction from taking the aborted instruction's tag while its
kept lanes are still landing. The top-level case ``trap_abort_queues`` covers
the abort in the eight-lane build. On an earlier tree that had both abort
faults, its second program hung in 6 of its 16 runs on the clear v7 ready
bits. Its first program, which takes the squashed slots again, passed on that
tree as well, because the older VFADD had left the FMA queue by the time the
slot was reused, so the queue fault is shown only by the abort task and
``formal-sim``.

Induction
~~~~~~~~~

``make formal-induction`` proves the read and write properties for every
depth at the smallest size at which they can fail: two lanes, four registers,
two groups per register and a window of four instructions. The package takes
the window depth from the define ``NVP_WINDOW_DEPTH``, so both harness builds
read the RTL with ``-DNVP_WINDOW_DEPTH=4``, which gives two slot bits and four
tag bits. With four slots the window fills and wraps within a few cycles, and
every slot is taken again by younger instructions. The shipped build keeps a
window of 16, and nothing below was run at that depth.

The target builds the harness three times. ``dv/formal/induction.ys`` sets
``Traps`` to 0, which ties the interrupt, HALT and ABORT requests and the unit
faults low. ``dv/formal/induction_traps.ys`` sets ``Traps`` to 1 and
``Abort`` to 0, so that interrupts, HALT requests, unit faults, squashes and
resumes are free and only ABORT requests are tied off.
``dv/formal/induction_abort.ys`` sets both to 1 and adds ABORT requests with
the drain and restart that follow them. Every other input is free in all
three builds.

The target properties alone are not inductive, because an arbitrary state can
hold a collector entry or a unit job that no record knows about, or a trap
point that no fault or interrupt could have chosen. The invariants below rule
such states out. Each is a clocked ``assert property`` of one expression in
the harness, so the induction has to prove it along with the targets, and
``formal-sim`` checks it with traps and aborts on. They read the design's
registers by hierarchical name and add nothing to the RTL. A slot in
nvp_issue's window is called tracked below. The first group of invariants
covers the records, the scoreboard and the places a group can be in:

=========================== ====================================================
Invariant                   Meaning
=========================== ====================================================
``InvariantRecordTag``      A tracked slot holds the record of the same tag
``InvariantRecordLive``     A tracked slot's record is live or finished
``InvariantRecordInWindow`` A live record that has not finished is tracked, or
                            it is the trapping instruction after its squash:
                            at the tail, every kept group issued and cleared
``InvariantRecordGroups``   nvp_issue's next group and group count give exactly
                            the record's groups that have not issued, with the
                            lanes the record expects, and ``started_q`` is set
                            once a group has issued
``InvariantRecordFields``   The stored dispatch record has the record's
                            destinations, VD and trap class, its element group
                            is in range, and only the rotator and permute unit
                            write VD+1
``InvariantRecordDone``     A tracked slot marked done has landed every group
``InvariantRecordFlow``     Written and landed groups have issued and cleared, a
                            landed group has written all its destinations, and
                            a group that has not issued is cleared exactly when
                            the instruction cannot trap
``InvariantGroupOrder``     No younger record has issued a group that an older
                            one still has to issue
``InvariantReadyBits``      The ready bit of a register group is clear while an
                            issued record still owes a write of it
``InvariantOneWriter``      At most one issued record owes a write of a given
                            register group
``InvariantBankWrite``      A write held in nvp_vrf's bank registers is to a
                            group whose ready bit is clear and that no issued
                            record owes, because its ready bit is set only by
                            ``wrdone_o`` one cycle after the grant
``InvariantQueue``          Each unit queue of nvp_issue holds tracked slots of
                            its own unit in age order, each with a group left to
                            issue
``InvariantQueueAfter``     The group a unit queue offers next comes after every
                            group in the unit's collector and stand-in
``InvariantCollector``      A collector's count is its issued entries (full,
                            being sealed, or with their last reads in the bank
                            registers) plus a request that holds grants, the
                            entries being sealed are below three, and each
                            entry holds an issued group of its unit that has not
                            been written, with the record's lanes, last flag and
                            dispatch fields, in program order
``InvariantUnit``           Each job of a unit stand-in is an issued group that
                            has not landed, with the record's written flags,
                            destinations, lanes, trap class and cleared state.
                            Jobs are in program order ahead of the collector,
                            and a held write request is still allowed by the
                            horizon
``InvariantDone``           A waiting done report belongs to a record that has
                            landed every group
``InvariantInFlight``       A unit's issued groups that have not landed are as
                            many as its collector entries and jobs together
``InvariantNoTrap``         With ``Traps`` at 0, nvp_trap stays in Run with no
                            fault stored, and no resume context or trapping
                            record is left
``RequestWritten``          No operand of a request that nvp_issue offers, nor
                            its element operand, is a group that an older
                            record still owes
=========================== ====================================================

With traps the step also needs the state of nvp_trap_ctrl and of the squash
and resume. Each invariant of this second group was written to rule out the
starting state of a counterexample to induction of a trap task:

================================ ===============================================
Invariant                        Meaning
================================ ===============================================
``InvariantTrapPoint``           Once an entry has fixed its trap point, the
                                 point is the horizon, or the tail when nothing
                                 is left to clear. The trapping instruction has
                                 cleared every group below the point and,
                                 unless it is an interrupted VMVS, none from it
                                 on. A fault point is the stored fault. An
                                 interrupt point is at the next group to issue,
                                 every issued group has cleared unless it is a
                                 VMVS, and a point at a resume element has no
                                 lane below it
``InvariantTrapFault``           A stored fault of an instruction in nvp_trap's
                                 window is on a lane of a group that has
                                 issued, and neither that group nor a later one
                                 has cleared
``InvariantTrapFaultHeld``       The unit that reported a stored fault still
                                 holds it, with the faulted job of that group
``InvariantTrapUnitFault``       A faulted job is the one its unit holds, no
                                 job ahead of it waits to clear, and
                                 nvp_trap_ctrl has stored its fault
``InvariantTrapClearOrder``      An instruction that can trap clears its groups
                                 in order
``InvariantTrapQueue``           Squashed slots wait in a unit queue of
                                 nvp_issue only behind live ones, and only
                                 while nvp_trap is stopped, aborting or
                                 draining
``InvariantTrapRemnant``         The record of a trapping instruction outlives
                                 its squash only while nvp_trap is stopped,
                                 aborting or draining, and only an instruction
                                 that can trap is cut back
``InvariantTrapResume``          The trap point, the trap record and the
                                 resumed instruction name lanes the build has.
                                 The resumed instruction waits at its resume
                                 element until it issues a group and stays in
                                 the window until it commits
``InvariantTrapWhole``           nvp_trap_ctrl flags exactly the VMVS
                                 instructions in the window
``InvariantTrapMayTrap``         nvp_issue's may-trap flag is right for every
                                 instruction that has not committed
``InvariantTrapAbort``           Without ABORT requests there is no abort
                                 state, abort flag or drain
``InvariantLandedBehindHorizon`` Nothing younger than the horizon has been
                                 written or has landed
``InvariantRecordLanes``         Every group a record has keeps at least one
                                 lane
================================ ===============================================

A squash kills collector entries, which then leave without being seen, so
``InvariantCollector`` checks the program order only between entries that are
not killed. The harness dispatches the first instruction after a resume with
the resume context and otherwise free fields, except that its last group is
made full when the resume element lies in that group past its last lane. The
instruction that trapped had that lane, and when MODE.VL is lowered to the
resume element or below it, nvp_loop dispatches the instruction with no group
to issue (``WorkHasLane``). A group with no lanes would break
``InvariantRecordLanes``, and a squash in the unit stand-in would stop at its
job and drop every job behind it, even one older than the trap point, against
``SquashYoungEnd``.

The invariants carry the argument for ``ReadAfterWrite``, which has two cases.
An older instruction that still owes register r group g has either not issued
g, and then rule 1 holds back every younger issue of g
(``InvariantRecordGroups``, ``InvariantGroupOrder``), or it has issued g, and
then the ready bit of r group g is clear (``InvariantReadyBits``) and no
reader of it is offered. ``RequestWritten`` states this for the request, and
``ReadAfterWrite`` then only has to find the bank read among the request's
operands. The write properties rest on every job of a stand-in being the group
of a live record with the same written flags and destinations. With traps,
the squash must find nothing written at or past the trap point
(``InvariantTrapPoint``, ``InvariantLandedBehindHorizon``), and the kept
groups of the trapping instruction must all be in its unit, so that the
resume, which waits for quiescent units, finds the record finished
(``InvariantTrapRemnant``).

A single induction over all of these properties does not close. At a window
of 16 its step, with every property at once at sby's depth 2, gave no answer
from yices in 24 minutes or from bitwuzla in 23 minutes, and ``abc pdr`` was
still in frame 8 after 706 s. ``dv/formal/induction.sby`` therefore splits the
step into one task per property. A task checks its property in the cycle after
one in which it held, and assumes every other property in that earlier cycle
(``chformal -delay 1``). The properties come in three layers, and a task also
assumes the lower layers in the cycle it checks:

========= =====================================================================
Layer     Properties
========= =====================================================================
state     the invariants of both tables above except ``RequestWritten``, the
          five window invariants and ``HorizonMatches``
operands  ``RequestWritten``
events    ``ReadAfterWrite``, ``WriteInOrder``, ``WriteOwnGroup``,
          ``WriteOnce``, ``WriteBehindHorizon``, ``IssueOwnGroup``,
          ``NoGroupSkipped``, ``DispatchTag``, ``DispatchFreeRecord``,
          ``NothingLost``, and with traps ``SquashUnlanded`` and
          ``SquashYoungEnd``
========= =====================================================================

Together the tasks of one build are one induction. The base case of each task
checks the reset cycle. If all properties hold in one cycle, the state tasks
give the state layer in the next cycle, the operands task then gives
``RequestWritten``, and the events tasks the rest. No task assumes its own
layer or a higher one in the cycle it checks. Each property is checked in the
cycle it describes (``chformal -early``), so sby's depth of 1 is one whole
step. We checked on a two-flop design, whose property fails two cycles after
reset, that sby's own preparation keeps the delay: its task fails, where an
assumption in the same cycle would let it pass. A task that does not pass
leaves every other proof of its build resting on an unproved assumption, so
the properties are proved for every depth only when every task of the build
passes. Every assertion of a build is the target of one of its tasks, which we
checked by listing the assertion cells of each build against the task
targets.

The plain tasks run on the build without traps, 48 in all, the ``trap_``
tasks of the same names on the build with traps, 49 in all, and the
``abort_`` tasks on the build with ABORT requests, 48 in all.
``InvariantNoTrap`` only holds without traps, and ``InvariantTrapAbort`` only
without ABORT requests. ``SquashUnlanded`` and ``SquashYoungEnd`` only run
with traps, because nothing is squashed without them. ``ElementGroup`` is left
out of every build, as no other property needs the element address. Every task uses ``smtbmc bitwuzla`` with a limit of 1,200 s.
yices was much slower at this size. In a first run without traps,
``InvariantRecordFlow`` took 323 s of processor time with yices and 14 s with
bitwuzla, and ``InvariantQueueAfter`` gave no answer from yices within 300 s
and passed with bitwuzla in 33 s.

Every task of the three builds passes on this tree, so ``ReadAfterWrite``,
``WriteInOrder``, ``WriteOwnGroup``, ``WriteOnce``, ``WriteBehindHorizon``
and ``RequestWritten`` hold for every depth at two lanes, four registers, two
groups and a window of four: with traps tied off, with interrupts, HALT
requests and unit faults, and with ABORT requests as well. The table is from
a run of ``make formal-induction FORMAL_JOBS=2`` on the induction branch
(commit 6e72083), at low priority beside two layout runs, a synthesis and
another formal run, which printed 142 passes in 1,062 s. It gives each task's
wall-clock time and the processor time that sby counted for it, as the target
prints them. A later run of ``make formal-induction`` on the merged tree, with
the harness and RTL of this tree, three tasks at a time beside two layouts,
printed 142 passes in 759 s, and that is the time the README gives.
With the bank registers of nvp_vrf, ``make formal-induction FORMAL_JOBS=4``
beside ``make formal`` printed 145 passes in 642 s. The ``bank_write`` row is
from that run, the others from the run above.

================================ ======================== =========== =========== ============
Property                         Task                     No traps    Traps       Traps, ABORT
================================ ======================== =========== =========== ============
``InvariantTail``                ``tail``                 12 s / 12 s 12 s / 12 s 11 s / 12 s
``InvariantCommit``              ``commit``               11 s / 11 s 14 s / 14 s 12 s / 12 s
``InvariantWindow``              ``window``               12 s / 12 s 11 s / 12 s 11 s / 12 s
``InvariantMirror``              ``mirror``               14 s / 13 s 17 s / 16 s 13 s / 13 s
``InvariantStopped``             ``stopped``              9 s / 8 s   12 s / 13 s 10 s / 11 s
``InvariantNoTrap``              ``no_trap``              13 s / 12 s not a task  not a task
``HorizonMatches``               ``horizon``              10 s / 9 s  10 s / 10 s 7 s / 7 s
``InvariantRecordTag``           ``record_tag``           13 s / 12 s 12 s / 12 s 11 s / 11 s
``InvariantRecordInWindow``      ``record_window``        12 s / 12 s 13 s / 14 s 11 s / 11 s
``InvariantRecordLive``          ``record_live``          10 s / 11 s 12 s / 13 s 12 s / 12 s
``InvariantRecordGroups``        ``record_groups``        15 s / 14 s 16 s / 16 s 15 s / 14 s
``InvariantRecordFields``        ``record_fields``        11 s / 12 s 12 s / 12 s 12 s / 12 s
``InvariantRecordDone``          ``record_done``          12 s / 11 s 12 s / 12 s 11 s / 11 s
``InvariantRecordFlow``          ``record_flow``          13 s / 13 s 15 s / 15 s 14 s / 14 s
``InvariantGroupOrder``          ``group_order``          16 s / 15 s 15 s / 15 s 13 s / 13 s
``InvariantReadyBits``           ``ready_bits``           19 s / 19 s 24 s / 23 s 22 s / 20 s
``InvariantOneWriter``           ``one_writer``           14 s / 14 s 17 s / 19 s 15 s / 15 s
``InvariantBankWrite``           ``bank_write``           25 s / 21 s 16 s / 19 s 17 s / 20 s
``InvariantQueue``               ``queue``                16 s / 15 s 17 s / 17 s 16 s / 17 s
``InvariantQueueAfter``          ``queue_after``          31 s / 30 s 43 s / 41 s 38 s / 37 s
``InvariantCollector``           ``collector``            21 s / 21 s 27 s / 27 s 27 s / 27 s
``InvariantUnit``                ``unit``                 48 s / 45 s 65 s / 64 s 75 s / 73 s
``InvariantInFlight``            ``in_flight``            18 s / 18 s 49 s / 49 s 56 s / 56 s
``InvariantDone``                ``done``                 12 s / 13 s 13 s / 14 s 15 s / 16 s
``InvariantTrapPoint``           ``point``                6 s / 7 s   13 s / 13 s 13 s / 13 s
``InvariantTrapAbort``           ``no_abort``             11 s / 11 s 11 s / 11 s not a task
``InvariantTrapQueue``           ``queue_flush``          8 s / 8 s   15 s / 15 s 15 s / 14 s
``InvariantTrapFault``           ``fault``                8 s / 8 s   15 s / 15 s 13 s / 12 s
``InvariantTrapWhole``           ``whole``                12 s / 12 s 11 s / 11 s 11 s / 10 s
``InvariantTrapResume``          ``resume``               12 s / 13 s 14 s / 13 s 12 s / 12 s
``InvariantTrapMayTrap``         ``may_trap``             13 s / 13 s 12 s / 12 s 11 s / 12 s
``InvariantTrapRemnant``         ``remnant``              8 s / 8 s   12 s / 13 s 12 s / 12 s
``InvariantTrapFaultHeld``       ``fault_held``           9 s / 8 s   14 s / 15 s 14 s / 14 s
``InvariantTrapClearOrder``      ``clear_order``          22 s / 20 s 19 s / 21 s 19 s / 19 s
``InvariantTrapUnitFault``       ``unit_fault``           7 s / 8 s   13 s / 14 s 15 s / 15 s
``InvariantLandedBehindHorizon`` ``landed``               19 s / 18 s 14 s / 15 s 14 s / 13 s
``InvariantRecordLanes``         ``record_lanes``         13 s / 14 s 11 s / 12 s 11 s / 10 s
``RequestWritten``               ``request``              9 s / 9 s   8 s / 9 s   9 s / 9 s
``ReadAfterWrite``               ``read_after_write``     11 s / 10 s 9 s / 10 s  9 s / 9 s
``WriteInOrder``                 ``write_in_order``       11 s / 10 s 9 s / 9 s   8 s / 8 s
``WriteOwnGroup``                ``write_own_group``      11 s / 10 s 7 s / 7 s   7 s / 7 s
``WriteOnce``                    ``write_once``           9 s / 8 s   7 s / 7 s   7 s / 7 s
``WriteBehindHorizon``           ``write_behind_horizon`` 9 s / 9 s   8 s / 8 s   9 s / 8 s
``IssueOwnGroup``                ``issue_own_group``      9 s / 9 s   7 s / 7 s   7 s / 7 s
``NoGroupSkipped``               ``no_group_skipped``     11 s / 10 s 6 s / 7 s   7 s / 7 s
``DispatchTag``                  ``dispatch_tag``         9 s / 9 s   6 s / 7 s   5 s / 6 s
``DispatchFreeRecord``           ``dispatch_free_record`` 13 s / 13 s 13 s / 14 s 10 s / 11 s
``NothingLost``                  ``nothing_lost``         9 s / 10 s  7 s / 8 s   6 s / 6 s
``SquashUnlanded``               ``squash_unlanded``      not a task  10 s / 12 s 9 s / 10 s
``SquashYoungEnd``               ``squash_young_end``     not a task  8 s / 10 s  6 s / 7 s
================================ ======================== =========== =========== ============

To see that the assumptions of a task do not rule out every state, we took
rule 1 out of nvp_issue in a copy of the tree (``blocked`` tied low) and ran
four of the tasks on it. ``request``, ``trap_request``, ``abort_request`` and
``group_order`` then fail their induction step. An earlier copy with the same
change failed ``RequestWritten`` on all five units in ``formal-sim``, beside
``ReadAfterWrite``, ``InvariantGroupOrder`` and ``InvariantReadyBits``.

The proofs leave these out:

- Larger sizes. Nothing was proved at a window of 16, with more lanes or
  registers, or with more than two groups. At the window of 16 the harness is
  only simulated, by ``formal-sim``, which checks every invariant there and
  at two slots and passed on this tree at both.
- The instruction that is resumed. The first instruction after a resume is
  free apart from its resume context and the lane rule above, so nothing
  checks that fetch resumes the instruction that trapped.

Not checked at all: operand and result data, write-after-read order, progress
(a hang shows only through ``EntryBounded`` and the traffic counts of
``formal-sim``), the real functional units, and reset after the first cycle.
Note that the harness's ``quiescent_i`` does not look at the collectors.

Commit state
~~~~~~~~~~~~

The third invariant of the requirements, that the architectural loop and
address state equals the model's at every commit, is not a formal property.
The top-level harness checks it in every case that runs a program against the
model. At each commit of nvp_trap (``commit_o.valid``, brought out by
``dv/top/tb_top.sv`` as the commit probe), ``TopBench::sample`` in
``dv/top/top_bench.cpp`` steps the reference model by one instruction
(``Model::commit``) and keeps the state it returns. In the next sampled cycle,
once the commit has taken effect, ``check_commit_state`` compares nvp_loop's
committed outputs with that state:

- for each of the three loop levels, the active flag and the remaining count,
  and the start and last loop buffer positions once the level has been active
  at some commit of the case,
- the loop buffer fill count and its filling flag,
- ADDR, BASE and LENGTH of each of the eight address registers,
- MODE.

In the commit cycle itself the probe compares the committed instruction word
with the one the model returns. nvp_trap's commit port carries only the tag,
so ``tb_top`` keeps a table of 64 words indexed by the six tag bits. At each
dispatch handshake of nvp_issue (``disp_valid_i`` and ``disp_ready_o``) it
writes the UNIT to IMM fields of ``disp_i.uop``, which are the fields of the
instruction word in the same order, at the tag on ``dispatched_o``, and the
commit probe reads the entry of the committing tag as ``commit_instr_o``. A
squashed tag is dispatched again before it can commit, so the entry is always
that of the last dispatch. The model commits a rejected command and an entry of
a skipped body as 0, and the design must commit the same word. One difference
is expected. When the trap record holds a saved element operand, nvp_loop
dispatches the resumed instruction with SRC 1 and the saved value as S0 (trap
document, "Resume"). ``tb_top`` therefore also keeps ``disp_i.resume.resumed``
per tag, and for a resumed instruction after such a trap the harness expects
SRC 1 where the model's word has SRC 2.

All six tag bits are compared as well. Tags are {phase, slot}, so each commit
must carry the tag after the previous commit's, modulo 64. The check starts at
the first commit after a reset and runs on through traps, resumes, aborts and
later programs, because a squash cuts the window back to the trapping
instruction and the next dispatch takes its tag again. A commit for which the
model has no instruction left fails the case. Squashed instructions never
commit, so nothing is compared for them.

Gate-level simulation
---------------------

``make gate-fir`` and ``make gate-reset`` run the synthesized netlist of
nvp_top in Icarus, and ``make gate-fir-verilator`` runs the FIR case on it in
Verilator, all outside CI. They take the netlist that ``make synth``
writes, ``build/orfs/results/ihp-sg13g2/nvp/base/1_2_yosys.v`` (the flow's
only Verilog netlist, with the 67 SRAM macros as instances), or another one
given as ``GATE_NETLIST``. The cells run on the PDK's models in
``libs.ref/sg13g2_stdcell/verilog`` and the macros on their functional view
(the Makefile's ``MACRO_MODELS``). The specify blocks are left out
(``-gno-specify`` in Icarus, ignored by Verilator) and no SDF is read, so
the netlist runs with zero delay and no timing check. Every target fails on
a missing netlist, tool or model, and on a netlist without ``nvp_top``.

The top-level harness cannot run on the netlist, because it reads state
inside nvp_top that synthesis does not keep: the commit probe (commit valid
and tag, the instruction word of each tag at dispatch, loop levels, fill,
address registers, mode), the trap controller's
freeze, the MAC operand handshake, and the ``mem_q`` arrays of the RAM models
through which it fills and compares the TCM and the register file. The
gate-level testbench ``dv/gate/tb_gate.sv`` drives the ports of nvp_top
only. ``dv/gate/gate_vectors.cpp`` runs the program on the reference model
and writes what the testbench sends and expects.

gate-fir
~~~~~~~~

The case is the top-level ``fir`` program with these changes, which the
model runs as well:

=============== ========================== =====================================
Part            RTL case ``fir``           ``gate-fir``
=============== ========================== =====================================
Taps            v16 to v19 by backdoor     In the TCM at 0x18000, loaded by four
                                           VLD ahead of the kernel
Initial image   Whole TCM and register     The words the program reads, written
                file by backdoor           over AXI in INCR bursts of up to 256
                                           beats
Committed state Probe, at every commit     Loop, FILL, address and mode
                                           registers over APB once idle
Final image     Whole TCM and register     Every TCM word the program writes,
                file by backdoor           read back over AXI
Commits         Count and tags             Not checked
Block           64 samples                 ``GATE_FIR_SAMPLES`` samples (1 to
                                           64, default 64)
=============== ========================== =====================================

As in the RTL case, the testbench checks the reset values over APB, ID, a
refused IRQ_EN write, the refused MODE and FLAGS writes while the kernel runs,
FLAGS in the access after STATUS.IDLE, every result, and IRQ_STATUS. Every
control output must also be known (0 or 1) in every cycle after reset, and
``irq_o`` must stay low.

``make gate-fir-rtl`` runs the same testbench and vectors on the RTL in
Verilator, to show that the port-only case passes before a failure is blamed
on the netlist. ``gate-fir`` and ``gate-fir-verilator`` run it first and then
compare four printed lines of the netlist run with those of the RTL run of
the same seed and block: the cycles taken by the AXI image, the cycle at which
the kernel is idle, the MAC utilization from COUNT1 and COUNT0, and the total
cycle count. They must be equal. The model has no cycle timing, so these
figures come from the RTL and show only that the netlist keeps its timing.

gate-reset
~~~~~~~~~~

Icarus starts every net and flop at X, and the macros' memories too.
``rst_ni`` goes from X to 0 and stays low for four cycles, with every input
held at 0. While it is low, every control output must be 0. Two edges after
``rst_ni`` rises the internal reset ends, and from then on, for 32 cycles,
every control output must be known. The control outputs are ``cmd_ready_o``,
``res_valid_o``, ``pready_o``, ``pslverr_o``, ``s_axi_awready_o``,
``s_axi_wready_o``, ``s_axi_bvalid_o``, ``s_axi_arready_o``,
``s_axi_rvalid_o`` and ``irq_o``. For an output that stays unknown, the
testbench lists the flops and macro outputs of its combinational fan-in that
are unknown. ``dv/gate/x_cone.py`` finds them in the netlist before the build.

Verilator
~~~~~~~~~

``make gate-fir-verilator`` builds ``tb_gate.sv`` with the netlist under
Verilator 5.052 (``--timing``) and runs the ``gate-fir`` vectors and checks.
The netlist is not verilated in one piece. Each unit below nvp_top is
verilated alone into a library with a Verilog wrapper (``--lib-create``) and
compiled, one unit at a time, and the testbench is then built on nvp_top with
the wrappers in place of the units. A flat build needed more memory than the
machine has free, and Verilator's own hierarchical mode did not help (see
Results). The testbench's C++ is compiled only once Verilator has exited, to
free its memory first.

The PDK's flop and latch models do not clock on their pins. Their
UDPs take ``delayed_CLK``, ``delayed_D``, ``delayed_RESET_B`` and the like,
which only the ``$setuphold`` and ``$recrem`` checks in the specify blocks
drive. Icarus ties these nets to the pins when specify blocks are left out,
but Verilator ignores specify blocks and leaves the nets undriven, and the
flops never capture. ``dv/gate/verilator_cells.py`` therefore writes a copy
of ``sg13g2_stdcell.v`` to ``build/gate/verilator`` with ``assign delayed_D
= D;`` and so on for every such net (16 of the 84 cells). It stops when a
delayed net has no input pin of the same name or is already driven. The PDK
is left as it is and the copy is not committed. The SRAM macros need no
copy, because their functional view clocks on the pins and only their timing
view has ``*_DELAY`` nets.

Verilator 5.052 decides for every instance whether to inline it, and each
decision walks the list of all instances of the same module. On nvp_top, with
up to a few hundred thousand instances of one cell type, that walk alone kept
Verilator busy for more than 45 minutes. The same script therefore also writes
a copy of the netlist whose instances are dealt in turn over 256 identical,
numbered copies of each cell model (``sg13g2_nand2_1__3`` and so on), and
Verilator reads this copy instead of the originals. On the nvp_lsu netlist
this took the inlining step from 42 s to 4.4 s. Note that 16 copies were not
enough for nvp_top, where the walk was still running after 13 minutes,
because the long lists no longer fit in the cache.

The script also writes every module of the copy and every cell model to a
file of its own in ``build/gate/verilator/modules``, which Verilator finds
through ``-y``, so the run for one unit parses only that unit. Synthesis
names each kept unit after its instance path as an escaped identifier
(``\nvp_cmdq$nvp_top.u_cmdq``), and the script makes these names plain,
because ``-y`` cannot find a file by an escaped name.

Verilator has two states. Flops without reset and the macros' memories start
at random values (``+verilator+rand+reset+2``), so the check that every
control output is known cannot fail in this build. The reset from X
therefore stays with ``make gate-reset`` in Icarus.

We tried the approach first on a small netlist. ``make
gate-count-verilator`` takes the netlist of ``make synth UNIT=nvp_count``,
renames its module, and runs it in lockstep with the RTL of nvp_count under
random inputs for 20,000 cycles (``dv/gate/tb_gate_count.sv``). Every counter
and ``frozen_o`` must match in every cycle, and the counters must be above
zero in at least half of the cycles so that the comparison is not empty. The
netlist goes through the same script and model copies as nvp_top.

================================================ ===========================
Run of ``make gate-count-verilator``             Result
================================================ ===========================
Netlist as synthesized (3,787 cells, 364 flops)  Passed
Same netlist on the PDK's own cell models,       Failed from cycle 9, the
built by hand                                    flops keep their start values
Copy with one ``sg13g2_xnor2_1`` of a counter    Failed, counter 0 off by
adder made an ``sg13g2_xor2_1``                  0x40000000 from cycle 2
Copy with the two inputs of the                  Failed, ``frozen_o`` and the
``sg13g2_nand2b_1`` of the freeze control        counters differ from cycle 26
swapped
================================================ ===========================

The two changed netlists are deliberate test faults in copies under
``/tmp``, given as ``GATE_COUNT_NETLIST``. The product has no switch for
them, and the build on the PDK's own models was made by hand. These runs were
made on earlier trees (first recorded at commit d609767). They had the RTL of
nvp_count that this tree has, but other flow settings and another gate-level
make file.

Results
~~~~~~~

``make gate-reset`` last ran on the netlist of ``make synth`` of this tree's
RTL. It passed, 38 cycles, with a build of 73 s at 9.1 GB peak and a run of
59 s at 3.2 GB, the load of the vvp file included.

The runs in the next table were made on the netlist of ``make synth`` on an
earlier tree, before the four-slot rotator and the nvp_tcm slot plan change,
923,172 standard cells (73,621 of them flops) and 67 macros, at a load of 20
to 35 on 8 cores beside other jobs, so the times are upper bounds.

=========================================== ===================================
Run                                         Result
=========================================== ===================================
Build (iverilog)                            88 s, 9.0 GB peak, a 766 MB vvp
                                            file
``make gate-reset``                         Passed, 38 cycles in 60 s and
                                            3.2 GB, the load of the vvp file
                                            included
``make gate-fir GATE_FIR_SAMPLES=1``        Passed, 10,951 cycles in 84 min,
                                            the image over AXI in 8,392
                                            cycles, cycle count and
                                            COUNT1/COUNT0 (2,064 of 2,241)
                                            equal to the RTL run, 128 TCM
                                            words checked
``make gate-fir-rtl GATE_FIR_SAMPLES=1``    Passed, 10,951 cycles
=========================================== ===================================

The kernel ran at about 0.6 cycles a second in this run, against about 1.6
in the earlier runs below.

The Icarus runs in the next table were made on an older netlist, 938,252
cells (73,689 of them flops) and 67 macros, synthesized before the signed
readout shift and the flop readies. Icarus 13 ran on a machine shared
with other jobs, at a load of about 20 on 8 cores, so the times are upper
bounds. Note that the build needs about 9 GB of free memory, so we start it
only when that much is free.

========================================= =====================================
Run                                       Result
========================================= =====================================
Build (iverilog)                          51 to 57 s, 9.1 GB peak, a 774 MB
                                          vvp file
Load of the vvp file                      About 45 s and 3.2 GB in every run
``make gate-reset``                       Passed, 38 cycles in 47 to 52 s with
                                          the load
``make gate-fir GATE_FIR_SAMPLES=1``      Passed, 10,951 cycles in 37 min,
                                          the cycle count and MAC utilization
                                          (92.1%) of the RTL run
``make gate-fir-rtl``                     Passed, 155,083 cycles in 11 s
``make gate-fir-rtl GATE_FIR_SAMPLES=1``  Passed, 10,951 cycles
========================================= =====================================

The netlist runs at 11 to 18 cycles a second while the AXI image goes in and
at about 1.6 cycles a second while the MACs run. The whole case, 155,083
cycles on the RTL, would therefore take about 25 hours, and it was not run.
One sample is the smallest block that still runs every instruction of the
kernel, but the outer loop then runs once and never branches back, so four
samples were started as well and stopped by hand at cycle 8,500, before the
kernel, because they would have needed about two hours.

To see that ``gate-reset`` can fail, we ran it once from a copy of the
testbench that releases ``rst_ni`` to X instead of 1. It failed on
``cmd_ready_o`` and ``s_axi_rvalid_o`` and named the unknown flops behind them,
the reset synchronizer and the AXI read buffer of nvp_tcm_axi_read. After the
real reset, ``res_data_o`` and ``s_axi_rdata_o`` are still wholly unknown, as
expected of data without reset, so the run does start from X.

The runs below were made on a later netlist, 935,297 cells (73,622 of them
flops) and 67 macros, at a load of 20 to 27 on 8 cores. It was synthesized
before the shared command and APB ready flop, the reduced builds of nvp_perm
and nvp_lsu, the nvp_lsu area rebuild and the read side of nvp_tcm without
its next-beat logic, so it is not the netlist of this tree.

============================================== ================================
Run                                            Result
============================================== ================================
``make gate-fir GATE_FIR_SAMPLES=1`` (Icarus)  Passed, 10,951 cycles in 28 min
                                               (build 51 s, 9.1 GB), cycle
                                               count and COUNT1/COUNT0 (2,064
                                               of 2,241) equal to the RTL run
``make gate-fir-rtl``                          Passed, 155,083 cycles, COUNT1
                                               132,096 of COUNT0 140,211
Verilation of nvp_top, no model copies         8.6 GB, still in the inlining
                                               walk after 45 min, stopped
Verilation of nvp_top, 16 model copies         8.6 GB, still in the inlining
                                               walk after 13 min, stopped
Verilation of nvp_top, 256 model copies        Out of the inlining walk within
(flat build, ``GATE_JOBS=3``)                  4.5 min, then 15.4 GB and rising
                                               after 5 min, stopped when the
                                               machine had 2.5 GB left
Verilation of nvp_lsu (109,628 cells)          156 s, 2.56 GB peak (no copies),
                                               136 s and 3.12 GB (256 copies)
Verilation of nvp_cmdq (17,992 cells)          18 s, 0.48 GB peak
nvp_lsu with random inputs, C++ compile        147 MB of C++ in 346 s with 3
(256 copies, ``GATE_OUTPUT_GROUPS=80``)        jobs, 0.55 GB per compiler
nvp_lsu with random inputs, run                20,004 cycles in 45 s, about 440
                                               cycles a second
============================================== ================================

The nvp_lsu runs used a throwaway testbench that drives every input of the
unit's netlist with random values each cycle and folds its outputs into a
checksum, so that no logic is pruned. Verilator's memory grows with the cells
at about 23 KB a cell, so a flat build of nvp_top needs about 22 GB, more than
the 23 GB machine has beside its other jobs. Verilator's hierarchical mode
(``--hierarchical``) was tried next and reached 12 GB, because its first run
parses the whole netlist and stays resident while the units are verilated,
and every unit's run parses the testbench and through it the whole netlist
again. ``make gate-fir-verilator`` therefore builds one library per unit, as
described above. In that build nvp_cordic, the largest unit, verilated in
866 s at 4.66 GB, but compiling its 189 MB of C++ takes hours, so the whole
build and the FIR case have not run on nvp_top and no cycle rate was measured
on it. These two runs were made on the netlist of an earlier tree (recorded
at commit 5e7d4a0, before the rotator's adder rewrite and four-slot stages).
Scaled by the cells from nvp_lsu, the model would run at about 50 cycles a
second, so the whole block (155,083 cycles) would take about 50 minutes
against 25 hours in Icarus. This is an estimate, not a measurement.

Not run
~~~~~~~

Timing (no SDF is read and the routed netlist is not simulated), the other
top-level cases, equivalence checking against the RTL, the register file
image, the data outputs' values after reset, and ``make gate-fir-verilator``
on nvp_top, whose unit libraries take hours to compile.

Coverage
--------

Every simulation build counts line, branch and cover-property hits, and the
top-level harness also carries the functional cover groups below. ``make
coverage`` reads the files that ``make test`` leaves (one per unit test and
one per top-level case), merges each source point over all its instances and
writes ``build/coverage/report.txt`` and the list of missed points,
``build/coverage/missed.txt``. It fails when any unit or the whole design has
less than 90% of its lines or branches hit, when a design cover point
(``NVP_COVER``) or a functional bin is never hit, when an exclusion matches
no point, and when a coverage file is missing or holds a line it cannot
parse.

A point may be left out only through ``dv/coverage/exclusions.tsv``, one row
per point with its file, line, kind (``line``, ``branch``, ``cover`` or
``bin``), the branch or bin name (``-`` for every point of the line) and a
written reason. Four reasons are accepted: a default that no input can
reach, code that only feeds an assertion, a parameter value that the one
shipped build never takes, and a constant function that only the elaborator
runs (the adder plan of the Booth trees in nvp_mac_booth). A reachable point is never excluded, it gets a test.

Functional cover groups
~~~~~~~~~~~~~~~~~~~~~~~

``dv/top/tb_cover.sv`` sits in the top-level harness and samples the ports of
nvp_top and the committed loop state of the commit probe. Verilator 5.052 runs
covergroups with plain crosses, but ``get_coverage()`` returns 0 and
``binsof`` is ignored, so every bin of every cross counts and the hits are
read from the coverage files by ``report.py``.

========================= ======================================================
Group                     Bins
========================= ======================================================
``cg_format``             Q31, Q15 and binary32, at every MAC or binary32
                          command
``cg_fixed_rounding``     The four fixed-point roundings, crossed with the
                          format and with where the rounding came from (MODE or
                          the instruction's RND), at every command that rounds
                          (VMUL, VRDACC, VSHR, or a MAC with WB)
``cg_float_rounding``     The four binary32 roundings, crossed with their source
                          and with FTZ, at every binary32 command that rounds
``cg_rotator``            Every rotator function
``cg_rotator_z``          Every rotator function that takes z, with z from VS3
                          and from S0
``cg_twiddle``            VROTK at every LOG2N from 1 to 12
``cg_loop``               Every level (0 to 2) crossed with counts 0, 1, 2 to
                          65,534 and 65,535, at every LOOP that decode accepts
``cg_trap``               Every cause (1 to 6) crossed with the innermost active
                          level at the trap point (none, 0, 1 or 2), at the
                          handler's read of TRAP_CAUSE
``cg_flags``              Each of the five sticky flags read clear, read set,
                          and read set when the previous read of FLAGS showed
                          it clear, at every APB read of FLAGS
``cg_axi_burst``          Read and write, each crossed with the burst type
                          (reserved type 3 included), the size (with a bin for
                          the refused sizes 4 to 7) and the length (1, 2 to 15,
                          16, 17 to 255 and 256 beats)
``cg_axi_shape``          Read and write crossed with FIXED, INCR and WRAP and
                          every size from 1 to 8 bytes
properties                Backpressure on every port: a command, a result, and
                          an AW, W, B, AR and R beat each held for a cycle
========================= ======================================================

The harness follows two pieces of state from the ports. The rounding modes
come from the last SETMODE command or APB write of MODE, so a SETMODE in a
skipped body or one discarded by an abort is still taken. The loop level of
a LOOP command comes from the bodies still open as decode sees them, which an
ABORT write closes. For a trap the level is read from the committed loop
state while the unit is stopped. An abort clears that state before the host
can read TRAP_CAUSE, so for cause 6 the level committed in the cycle of the
ABORT write is used.

The APB completer has no wait states beyond the access phase, so it has no
backpressure point. Bank conflicts in the register file are internal and are
counted by the design's own ``BankContended`` points in nvp_vrf_read and
nvp_vrf_write, one per bank merged into one point each.

Two top-level cases exist for these groups. ``loop_limits`` runs loops with
counts 0, 1 and 65,535 at each level, with the deeper levels inside loops of
count 1. ``trap_levels`` puts one load, and in one run a VFMUL that overflows
at element 3 under TRAP_OVF, outside the loops and in the body of each of the
three levels. It runs with a region on each load, with watchpoints on two
loads at a time, with the binary32 trap, under interrupts and under halts every
7 to 12 cycles, and with an abort at every fifth cycle from 20 to 260, each
followed by a short program. Both are checked against the model like every
other case.

The README gives the line, branch and cover-point figures of the last ``make
coverage`` under "Measured results". Without ``loop_limits`` and
``trap_levels`` seven bins were missed: count 65,535 at levels 1 and 2, a
binary32 trap at each level, a protection fault at level 1 and an abort at
level 0. Lines 38 to 40 of nvp_fma_round, three items of the case in
``rounds_up``, are counted as never run although unit-fma checks all four
binary32 roundings against SoftFloat. We have not found why Verilator does not
count them, and they are not excluded. Its default item, line 41, is
excluded, although round toward zero (RTZ) takes it.

The design cover point ``DrainDropped`` in nvp_perm, a squash of an
instruction whose outputs are still in the permute drain, was not reached by
any case before ``trap_perm_drain`` (see "Permute drain"). With that case
``make coverage`` hits all 111 design cover points.

