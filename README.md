# Nyssa-VPU

Nyssa-VPU is an eight-lane vector DSP for professional audio that sits beside a
host core. The host pushes 64-bit instructions with two 32-bit scalars into a
command port. The unit runs them in order against 32 vector registers of 64
elements and 128 KiB of tightly coupled memory, with three nested zero-overhead
loops from a 64-entry loop buffer and chaining at element-group grain through a
banked register file. The RTL is SystemVerilog for one 64 MHz clock on IHP
SG13G2.

```
 command port   result port     APB                       AXI4 (DMA)
      |              ^           |                            |
  +---v--------------+-----------v--+                         |
  | nvp_cmdq  decode, FIFOs, regs   |                         |
  +---------------+-----------------+                         |
                  v                                           |
  +---------------------------------+                         |
  | nvp_loop  loop buffer, a0..a7   |                         |
  +---------------+-----------------+                         |
                  v                                           |
  +---------------------------------+   +------------------+  |
  | nvp_issue window, scoreboard    |<->| nvp_trap horizon |  |
  +---------------+-----------------+   +------------------+  |
                  v                                           |
  +---------------------------------+                         |
  | nvp_vrf   4 banks x 8 lanes     |                         |
  +--+--------+--------+--------+---+                         |
     v        v        v        v                             |
  nvp_mac  nvp_fma  nvp_cordic  nvp_perm   nvp_lsu --> nvp_tcm (16 banks) <--+
```

Documents:
- `doc/interface.rst`: ports, register map, instruction set, traps and limits
- `doc/architecture.rst`: how the units fit together
- `doc/design_review.rst`: faults found in the plan, their fixes and tests
- `sw/nvp_regs.h`: register header for host software

## Repository layout

| Folder | Contents |
| --- | --- |
| `rtl/` | The design, one module per file, listed in `rtl/nvp.f` |
| `dv/unit/` | Unit testbenches, one folder per unit |
| `dv/top/` | The top-level Verilator harness |
| `dv/model/` | The C++ reference model and its self-test |
| `dv/programs/` | Instruction encoder, FIR, directed and random programs, FIR accuracy script |
| `dv/mutants/` | The mutant table and the scripts that draw and run it |
| `syn/` | Yosys elaboration script |
| `sw/` | Register header |
| `doc/` | Specification, architecture, design review, test plan, unit notes |

## Running the checks

```
make lint      # Verilator -Wall and slang on the shipped build
make elab      # Yosys: no latch, combinational loop, undriven or multiply driven net
make test      # unit and top-level tests; closes with "N passed, N failed"
make mutants   # the mutant table (dv/mutants/mutants.tsv) against the unit tests
```

`bash .ci/run` installs what these use (numpy and scipy into `build/venv`) and
runs lint, elab, mutants and test. The full run took 10 to 15 minutes on
eight cores. The EDA tools (Verilator 5.052, slang, Yosys with
read_slang) are taken from the machine.

## Features that work

- Command port, 16-entry command FIFO with fetch and commit pointers, decode
  of every first-release encoding, rejected commands kept in place as NOPs
  with sticky ERROR bits, and the scalar result FIFO and port (nvp_cmdq).
- The APB register map of the specification: identification, control,
  status, errors, flags, interrupts, MODE, committed loop and address state,
  protection regions and watchpoints, and the host interrupt output.
- Loop buffer with three nested zero-overhead loops (counts 0 to 65,535,
  coinciding ends), eight address registers with linear and circular
  post-modify, run-ahead and committed copies (nvp_loop).
- 16-entry dispatch window, ready bit per register and group, chaining at
  group grain, age-ordered register file arbiters (nvp_issue, nvp_vrf).
- Commit horizon and in-order commit, with every architectural write held
  behind the horizon (nvp_trap, commit side).
- Q31 and Q15-pair multiply-accumulate with 80-bit accumulators, fixed-point
  arithmetic, all four rounding modes and saturation (nvp_mac).
- Four pipelined CORDIC rotators in circular, hyperbolic and linear mode,
  rotating or vectoring: rotation by twiddle index and by angle, magnitude and
  phase, ln and exp, and the raw modes, one group every two cycles
  (nvp_cordic).
- Unit-stride, strided, circular and indexed loads and stores with whole-group
  checks, per-bank queues, store buffer and the 16-bank TCM with its AXI slot
  (nvp_lsu, nvp_tcm).
- A Q31 FIR with 256 taps on 64-sample blocks across 64 channels, bit-exact
  to the reference model.

## Measured results

| Result | Figure | Target | Measured by |
| --- | --- | --- | --- |
| Q31 FIR output against scipy.signal.lfilter in double precision | 183.72 dB SNR, worst error 0.4999 LSB | one Q31 rounding (183.73 dB) less 3 dB | `make test` (fir-accuracy) |
| Q31 FIR, fraction of cycles in which nvp_mac takes a Q31 group, first to last MAC group | 93.9% (131,584 of 140,197 cycles) | at least 90% | `make test` (top-level case fir, testbench measurement, because the utilization counters are not built) |
| Q31 FFT of 1,024 points against numpy.fft in double precision, scaled the same way, model output | 150.6 to 151.1 dB SNR on four random blocks, 157.8 dB on the headroom block | at least 120 dB | `make fft-accuracy-model` |
| Q31 FFT of 4,096 points, model output | 145.0 dB SNR | reported only | `make fft-accuracy-model` |
| Model rotator, rotation by index and by angle, worst error | 2.66 x 2^-31 | within ``2^-27 |v| + 2^-30`` | `make rotator-accuracy` |
| Rotation by index and by angle, worst error against double precision | 3.9 units of 2^-31 | 2^-27 of the input magnitude plus 2^-30 (16 units at full scale) | `make test` (unit-cordic, unit-cordic_small) |
| Unit, top-level and model tests | 47 passed, 0 failed, 12 known failures (the cases that need nvp_perm) | all pass | `make test` |
| Mutants (20 drawn, all eight built units) | 19 killed, 1 waived (M05) | every mutant killed, at most two waived | `make mutants` |

## Known issues

Each line is a test that fails, a target that is missed, or a feature that is
not built yet.

- nvp_fma and nvp_perm are not built. Their instructions decode, but
  dispatching one stops the unit.
- unit-cordic checks the rotator against double precision within
  tolerances, not bit for bit. The bit-exact checks against the model are the
  top-level cases ``rotator_modes`` and ``polar_db``, and the random rotator
  and permute programs once nvp_perm is merged.
- Trap taking, resume, host interrupts (``irq_req_i`` is ignored), debug halt
  and ABORT are not built. A protection fault or watchpoint hit stops the unit
  at the faulting load or store instead of trapping.
- The AXI4 slave is not built. Its ready and valid outputs are held low, and
  the testbench loads and reads the TCM through the RAM models.
- The utilization counters are not built and read as 0.
- VMVS takes a result slot that is never filled, because the permute unit is
  not built.
- The biquad kernel and the mixed-format programs are not written, because
  their units are not built.
- The FFT cases, ``permute_functions`` and the random rotator and permute
  programs stop at their first permute instruction until nvp_perm is merged.
  They and ``fft-accuracy`` are listed in ``dv/known_failures.txt``. The
  rotator and permute branches conflict in nvp_top and the file list.
- nvp_perm takes VREDMAX and VREDMIN in Q15 format per half, where the
  specification takes them over whole elements, so ``permute_q15_reductions``
  and the random rotator and permute programs will fail once nvp_perm is
  merged.
- Mutant M05 (a loop bound in the scoreboard read one bit past the end of
  its input) survives and is waived. The extra read is X, so the mutant cannot
  change anything in simulation. It has not been proved equivalent with eqy.
- Coverage, formal proofs, synthesis, timing and layout have not been run.
  A rough single-lane timing estimate, made by hand and not by a make target,
  found the MAC's accumulate and round stages over the 15.6 ns period.
  The rotator's stages (two 38-bit iterations each, and a leading-sign count
  with a 32-bit shift in its first stage) have not been estimated.
- Verilator ``-Wall`` lints the simulation build only. The PDK's macro models
  do not lint cleanly, so the shipped build with the macros is linted by slang
  (macros as unknown modules) and elaborated by Yosys (macros as Liberty black
  boxes).
- The unit testbench of nvp_loop and its model have the same author. The
  top-level model was written from the specification alone.
- The loop sequencer loses one cycle each time a filling pass branches back
  into the buffer, and one after a squash.
- A load that may overlap a waiting indexed store is held on a word-range
  compare, which can hold loads that do not overlap.
- The top-level harness does not check commit tags, checks only the ERROR bit
  of IRQ_STATUS, and sends a result-producing command past the slot count once
  the result port has been idle for 256 cycles, because it counts results in
  loop bodies from the program's loop structure.
