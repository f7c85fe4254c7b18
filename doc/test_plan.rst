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
unit-lsu            Bank conflicts, one-bank strides, repeated indexed
                    addresses, circular wrap inside a group, store then load,
                    every check with its first failing lane, the AXI slot
unit-tcm            The AXI slave against a byte-level memory model: random
                    bursts, sizes, strobes and IDs, backpressure on every
                    channel, WRAP and FIXED, refused beats and bursts, core
                    traffic in the other phases, burst rates, reset in
                    mid-burst and a handshake in the first cycle after it
unit-count          Every counter and COUNT_CTRL through the APB registers
                    against a cycle model, saturation on a narrow copy
fir                 The Q31 FIR end to end, bit-exact, with its utilization
fir-accuracy        The FIR output against scipy in double precision
directed programs   Loops, counts, circular addressing, post-modify at commit,
                    rounding, chaining, rejected commands, results, SETVL in
                    flight, stores to one word
random_1 to _6      Random legal programs with command and result backpressure
reset_mid,          Reset alone in mid-traffic, then the program again
reset_mid_fir
reset_first         A transfer on each port in the first cycle after reset
model-test          The reference model against hand-worked values
=================== ============================================================

Planned cases for parts not built yet
-------------------------------------

These cases wait for trap taking, interrupts, the binary32 unit, the rotator
and the FFT kernel. Each is written down here so that the first test of that
part includes it.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Test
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
