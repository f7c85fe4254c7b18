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
fir                 The Q31 FIR end to end, bit-exact, with its utilization
fir-accuracy        The FIR output against scipy in double precision
directed programs   Loops, counts, circular addressing, post-modify at commit,
                    rounding, chaining, rejected commands, results, SETVL in
                    flight, stores to one word
random_1 to _6      Random legal programs with command and result backpressure
reset_mid,          Reset alone in mid-traffic, then the program again
reset_mid_fir
reset_first         A transfer on each port in the first cycle after reset
unit-trap           nvp_trap with the APB registers against a model of the trap
                    rules: cause priority, the interrupt rule, taken flags, the
                    saved operand, halt, abort, resume waiting for QUIESCENT,
                    the entry bound, reset during an entry and a resume
unit-trap_top       nvp_top: a protection fault and resume, an interrupt and a
                    halt in a loop, a fault in the last pass of a loop, an
                    interrupt behind slow stores and an abort, against
                    hand-worked TCM contents and records
model-test          The reference model against hand-worked values, trap records
                    and resume included
=================== ============================================================

Every top-level run also checks that each commit's tag is the next in age
order after the previous one (the check restarts after a trap, an abort or a
reset), every IRQ_STATUS bit with its ``irq_o`` and its write-one-to-clear at
the end, and the result-slot rule exactly. A program that breaks the rule
fails at load with the first command a rule-keeping host could never send.
Loop bodies in the directed and random programs are sized so that they keep
it.

Traps
-----

The host model in the top-level harness answers every trap the way a driver
would. It enables IRQ_EN.TRAP and HALT, and when ``irq_o`` rises it reads
STATUS, IRQ_STATUS and the trap record, checks them against the model, waits
for STATUS.QUIESCENT, compares the whole TCM and register file with the model,
removes the cause, clears IRQ_STATUS and writes CTRL.RESUME.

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
watchpoint elsewhere, writes MODE, FLAGS and CTRL.HALT while trapped, or leaves
``irq_req_i`` high through the resume, which must trap again at once.

Requests come at seeded cycles. An interrupt is held until a trap with cause 4
is taken, and a request that a fault trap overtook is raised again after the
resume. Entry latency is the number of cycles from detection to the cycle in
which ``irq_o`` rises, which is the cycle STATUS.TRAPPED or HALTED rises. For
an interrupt or a halt, detection is taken from the ports (the cycle after the
sampling edge of ``irq_req_i``, or after the access phase of the CTRL.HALT
write). The detection cycle of a fault lies inside the unit, so for faults and
watchpoints the harness takes the cycle in which the trap controller's
``freeze_o`` rises, which the trap document names as the detection cycle. Each
case prints the worst latency of both kinds, and one above 32 cycles fails the
case.

At the end of every run the trapped model's TCM, registers, accumulators,
address registers, MODE, FLAGS and commit count must equal those of a second
model that ran the same program without any trap, and the design's TCM,
registers and committed state must equal the trapped model's. The design's
accumulators have no backdoor, so every trap program ends with three readouts
of accumulator vector 0 at VL 64, which reach every entry of every lane: bits
31 to 62 and 48 to 79 in Q31 format and bits 15 to 30 in Q15 format, with
floor rounding and wrap. Bits 0 to 14 are not compared.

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
trap_last_element_wr    ap A load that ends an inner and an outer body traps at
                        its last element in the last inner iteration, where the
                        outer loop wraps, alone and under interrupts
trap_circular_wrap      A 12-word circular buffer that wraps at element 2 of
                        group 0, a watchpoint on the wrapped word and a region
                        on a store, alone and under interrupts
trap_chained_consume    r A MAC and readout chained behind a load that faults at
                        element 20, alone and under interrupts
trap_buffer_fill        Interrupts every 10 to 90 cycles while a 40-entry body
                        fills the loop buffer from a slow command stream
trap_r1 to trap_r12     The design review rows R1, R3, R4, R5 and R12, most of
                        them under an interrupt at every cycle or every few
                        cycles of a sweep (see the design review for each)
trap_2_1 to _3          The design review rows 2-1, 2-2 and 2-3
trap_abort              ABORT at three cycles of a running program and at the
                        first and fourth trap, each followed by a program that
                        must run normally from the committed An and MODE
trap_reset              Reset one to twelve cycles after an interrupt request
                        and one to eight cycles after a RESUME write, an APB
                        read of TRAP_CAUSE in the first cycle after reset, the
                        reset values of the trap record, and the program again
                        to the end
======================= ========================================================

Each case prints its trap points by cause into ``build/top/results.txt``, and
``+trace`` prints every request and trap as it happens.

The request schedule stands still while the unit is trapped or halted, so that
requests do not pile up behind a trap and hold the unit at one point.
``trap_random_3_piled`` and ``trap_fir_piled`` run without that pause, with
the traffic of their base cases, because the piled-up schedule found failures
of its own. On the design as merged last, five trap cases fail and are listed
with their first failure in ``dv/known_failures.txt``: three random cases on
design assertion SquashKeepsAcRs in an interrupt entry,
``trap_random_3_piled`` because QUIESCENT never rises after an interrupt trap,
and ``trap_abort`` because after an ABORT the unit runs a command of the
aborted program. The passing trap cases take 813 trap points between them, by
every cause but binary32 and abort, with a worst entry of 16 cycles for
interrupts and halts and 13 for faults and watchpoints. The binary32 cause is
not exercised, because nvp_fma is not built. The model keeps a hook for it: a
unit runner reports the first excepting element and honours the binary32 taken
flag.

Planned cases for parts not built yet
-------------------------------------

These cases wait for the binary32 unit, the permute unit, the rotator and the
FFT kernel. Each is written down here so that the first test of that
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
       An interrupt must be taken within 32 cycles of the request. The load
       and store form of this case is in ``trap_review``.
   * - Overflow and interrupt at one element
     - An enabled overflow at element 16 with an interrupt before group 2
       issues, in both orders. The overflow must trap exactly once. The
       watchpoint form of this case is in ``trap_review``.
   * - FFT headroom
     - A 1,024-point Q31 FFT on full-scale random blocks, and on the block with
       a = 0.9+0.9j and b = -0.9-0.9j in its first stage, against numpy.fft at
       the same scaling. At least 120 dB SNR.
   * - Chained reduction
     - A VREDSUM chained behind a load that faults in its last group. The MAC
       form of this case is in ``trap_loop_points``.
