Test plan
=========

Every test compares the design with a model written from the interface
specification. The top-level harness runs each program on the RTL and on the
C++ reference model side by side, checks the committed loop, address and mode
state at every commit, every result on the result port, and the final
register and TCM images. The hardest units also have testbenches of their own.
``make test`` runs all of them and closes with a count.

Tests that run today
--------------------

=================== ============================================================
Test                What it covers
=================== ============================================================
unit-cmdq           Decode of every encoding, every rejection rule, a rejected
                    command keeping its place in a loop body, FIFO pointers with
                    squash, result slots with backpressure, the APB rules,
                    reset in mid-traffic and the first cycle after it
unit-loop           Nested loops with coinciding ends, counts 0, 1 and 65,535,
                    a 64-entry body, loops back to back and the same kernel
                    twice, circular post-modify at both ends, squash during fill
                    and replay, no bubble at the branch back
unit-issue          The three scoreboard rules, group order, horizon and
                    commit, SYNC, window occupancy, full rate without stalls
unit-vrf            Every operand against a register file model, age order of
                    grants, progress of the oldest, full rate without conflicts
unit-mac            Every fixed-point function in both formats, every rounding
                    and saturation choice, readout shifts, accumulator mapping,
                    write-grant and horizon stalls
unit-fma            Every binary32 function under every rounding mode with and
                    without flush-to-zero against SoftFloat: special values,
                    over a million random elements, write-grant and horizon
                    stalls, full rate with traps enabled, fault clears,
                    squash, resume suppression and reset in mid-traffic
unit-lsu            Bank conflicts, one-bank strides, repeated indexed
                    addresses, circular wrap inside a group, store then load,
                    every check with its first failing lane, the AXI slot
unit-cordic         Every rotator function against double-precision math: edge
                    cases (zero vector, negative x, quadrant boundaries, k = 0
                    and k = N/2 at every size, the largest diagonal that does
                    not saturate, ln of the smallest input, exp limits,
                    hyperbolic and linear domain limits), 100,000 random
                    elements per function at full rate, write-grant
                    backpressure, horizon holds, squash and reset in
                    mid-stream
unit-cordic_small   One rotator at 12 bits: every angle for VCROT and VROTA and
                    every index of every size for VROTK, with random stalls
fir                 The Q31 FIR end to end, bit-exact, with its utilization
fir-accuracy        The FIR output against scipy in double precision
biquad              The eight-section Q31 biquad cascade end to end, bit-exact,
                    with its utilization
biquad-accuracy     The biquad output against scipy.signal.sosfilt in double
                    precision, SNR and worst error
directed programs   Loops, counts, circular addressing, post-modify at commit,
                    rounding, chaining, rejected commands, results, SETVL in
                    flight, stores to one word
random_1 to _6      Random legal programs with command and result backpressure
reset_mid,          Reset alone in mid-traffic, then the program again
reset_mid_fir
reset_first         A transfer on each port in the first cycle after reset
model-test          The reference model against hand-worked values, and its
                    binary32 element operations against softfloatpy vectors
                    made at test time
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
fp_trap_invalid     element 5. The lanes below the trap element must be
                    written. Both fail until trap taking is built
mixed_1 to _4       Random programs that mix Q15, Q31 and binary32 with loads,
                    stores and mode changes in flight, trap enables included.
                    Operands include binary32 zeros, subnormals, extremes and
                    NaNs. Another seed runs with ``+test=mixed +seed=N``
=================== ============================================================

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
``|2 r cos(theta)|`` stays below 0.9. Real equalizer sections with ``a1``
near -2 need a scaled form that this kernel does not have.

The accuracy bound is derived from the Q31 arithmetic. Each section rounds
three values (y, s1 and s2) by at most half an LSB, with variance q^2/12, and
each reaches the output through 1/A(z) of its own section and every section
after it. biquad_accuracy.py sums the squared and the absolute impulse
responses of those paths for every channel. The SNR must be within 3 dB of the
predicted noise power, and the worst error must be below the sum of the
absolute responses times 3q/2.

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
  their flags. The model then stops with TRAP_CAUSE 2 and the element, because
  trap taking is not modelled yet.

Planned cases for parts not built yet
-------------------------------------

These cases wait for trap taking, interrupts and the FFT kernel. Each is
written down here so that the first test of that
part includes it.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Test
   * - binary32 trap and resume at the top level
     - fp_trap_overflow and fp_trap_invalid with the handler clearing nothing
       and resuming, so that the trapping element writes its default result
       and sets its flag exactly once.
   * - Element operand after a trap
     - A binary32 multiply-accumulate ``v3 = v3[2] * v4 + v5`` at VL 64 with the
       overflow trap enabled overflows at element 20. After resume, elements
       20 to 63 must use the saved operand 2.0, not the 7.0 that group 0 wrote
       into v3[2]. The same with a host interrupt in mid-instruction.
   * - Interrupt with a fully issued horizon
     - VL 8 and a long loop of independent binary32 FMAs with traps enabled.
       An interrupt must be taken within 32 cycles of the request.
   * - Watchpoint and interrupt at one element
     - A watchpoint on element 16 of a load, with an interrupt before group 2
       issues, in both orders. The watchpoint must trap exactly once. The
       same for an enabled overflow at element 16.
   * - FFT headroom
     - A 1,024-point Q31 FFT on full-scale random blocks, and on the block with
       a = 0.9+0.9j and b = -0.9-0.9j in its first stage, against numpy.fft at
       the same scaling. At least 120 dB SNR.
   * - Requirements' corner cases
     - A trap on the last element of an inner loop that wraps the outer loop,
       an interrupt while the loop buffer fills, a chained reduction whose
       producer traps, and hundreds of trap points on fixed seeds including
       the last iteration at every loop level.
