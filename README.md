# Nyssa-VPU

Nyssa-VPU is an eight-lane vector DSP for professional audio that sits beside a
host core. The host pushes 64-bit instructions with two 32-bit scalars into a
command port. The unit runs them in order against 32 vector registers of 64
elements and 128 KiB of tightly coupled memory, with three nested zero-overhead
loops from a 64-entry loop buffer, chaining at element-group grain through a
banked register file, and precise traps that resume in the middle of a loop.
The RTL is SystemVerilog for one 64 MHz clock on IHP SG13G2.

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
  +---------------------------------+   +---------------------+
  | nvp_issue window, scoreboard    |<->| nvp_trap horizon,   |
  +---------------+-----------------+   | traps, nvp_count    |
                  v                     +---------------------+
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
- `doc/test_plan.rst`: what each test covers
- unit notes: `doc/cmdq.rst`, `doc/issue.rst`, `doc/vrf.rst`, `doc/mac.rst`,
  `doc/fma.rst`, `doc/cordic.rst`, `doc/perm.rst`, `doc/lsu.rst`, `doc/tcm.rst`,
  `doc/trap.rst`
- `sw/nvp_regs.h`: register header for host software

## Repository layout

| Folder | Contents |
| --- | --- |
| `rtl/` | The design, one module per file, listed in `rtl/nvp.f`; `rtl/gen/` holds the generator of the rotator's constant table |
| `dv/unit/` | Unit testbenches, one folder per unit |
| `dv/top/` | The top-level Verilator harness and its host model |
| `dv/model/` | The C++ reference model and its self-tests |
| `dv/programs/` | Instruction encoder, kernels (FIR, biquad, FFT, polar), directed and random programs, accuracy scripts |
| `dv/mutants/` | The mutant table and the scripts that draw and run it |
| `syn/` | Yosys elaboration script, OpenROAD flow config, SDC, timing script and report reader |
| `sw/` | Register header |
| `doc/` | Specification, architecture, design review, test plan, unit notes |

## Running the checks

```
make lint      # Verilator -Wall and slang on the simulation and the shipped build
make elab      # Yosys: no latch, combinational loop, undriven or multiply driven net
make test      # unit and top-level tests; closes with "N passed, N failed"
make mutants   # the mutant table (dv/mutants/mutants.tsv) against the unit tests
make formal    # SymbiYosys on issue, register file and trap at two lanes, then the harness in Verilator
make synth     # OpenROAD flow synthesis for IHP SG13G2 and slow-corner timing (not in CI)
```

`bash .ci/run` installs what these use (numpy, scipy and softfloatpy into
`build/venv`) and runs lint, elab, mutants, formal and test, which took 24
minutes on eight cores shared with other jobs. The EDA tools
(Verilator 5.052, slang, Yosys with read_slang, eqy, SymbiYosys) are taken
from the machine. `make synth` needs the OpenROAD flow in `$FLOW_HOME` and the
PDK in `$PDK_ROOT`, and took about an hour.

## Features that work

- Command port, 16-entry command FIFO with fetch and commit pointers, decode
  of every encoding, rejected commands kept in place as NOPs with sticky
  ERROR bits, and the scalar result FIFO and port (nvp_cmdq).
- The APB register map of the specification, with the trap record, the
  committed loop and address state, protection regions, watchpoints and the
  host interrupt output.
- Loop buffer with three nested zero-overhead loops (counts 0 to 65,535,
  coinciding ends), eight address registers with linear and circular
  post-modify, run-ahead and committed copies (nvp_loop).
- 16-entry dispatch window, ready bit per register and group, chaining at
  group grain, age-ordered register file arbiters (nvp_issue, nvp_vrf).
- Commit horizon and in-order commit, with every architectural write held
  behind the horizon. Precise traps on protection faults, enabled binary32
  overflow and invalid, watchpoints, host interrupts and debug halt, resume
  from the trapping element, and ABORT (nvp_trap).
- Q31 and Q15-pair multiply-accumulate with 80-bit accumulators, fixed-point
  arithmetic, all four rounding modes and saturation (nvp_mac).
- binary32 fused multiply-add and the other binary32 operations with all
  flags, four rounding modes, flush-to-zero and full subnormal support
  (nvp_fma).
- Four pipelined rotators in circular, hyperbolic and linear mode, rotating
  or vectoring: rotation by twiddle index and by angle, magnitude and phase,
  ln and exp (nvp_cordic).
- Slides with fill, Q31 and Q15 reductions, complex interleave, butterfly
  exchange at distances 1 to 32, moves, splat, element insert and VMVS to the
  result port (nvp_perm).
- Unit-stride, strided, circular and indexed loads and stores with whole-group
  checks, per-bank queues and store buffer (nvp_lsu), and the 16-bank TCM with
  the AXI4 slave in its bank slot: INCR, WRAP and FIXED bursts, narrow
  transfers with strobes, one beat per cycle (nvp_tcm).
- Utilization counters for cycles, groups per unit and format, and dispatch
  stalls by cause, with clear and freeze (nvp_count).
- Kernels bit-exact to the reference model: a 256-tap Q31 FIR and an
  8-section Q31 DF2T biquad cascade on 64-sample blocks across 64 channels,
  complex Q31 FFTs of 1,024 and 4,096 points, and magnitude, phase and dB of
  complex blocks.

## Measured results

| Result | Figure | Target | Measured by |
| --- | --- | --- | --- |
| Q31 FIR output against scipy.signal.lfilter in double precision | 183.72 dB SNR, worst error 0.4999 LSB | one Q31 rounding (183.73 dB) less 3 dB | `make test` (fir-accuracy) |
| Q31 FIR, fraction of cycles in which nvp_mac takes a Q31 group, first to last MAC group | 93.9% (131,584 of 140,133 cycles) | at least 90% | `make test` (top-level case fir, testbench measurement, without AXI traffic) |
| Q31 FIR under AXI4 writes of 105.0 MB/s into 0x18000 to 0x1FFFF, COUNT1 / COUNT0 from the CLEAR write before the first command to the FREEZE write after STATUS.IDLE | 94.2% (132,096 of 140,188 cycles, readouts included), every counter equal to the same run without AXI traffic | at least 90% at 100 MB/s or more | `make test` (top-level case fir_axi) |
| Q31 biquad cascade (8 DF2T sections) against scipy.signal.sosfilt in double precision | 139.80 dB SNR, worst error 2.66 LSB | within 3 dB of the noise of its own Q31 roundings (139.73 dB), worst error under 18.30 LSB | `make test` (biquad-accuracy) |
| Q31 biquad cascade, fraction of cycles in which nvp_mac takes a Q31 group | 92.7% (20,480 of 22,092 cycles) | at least 85% | `make test` (top-level case biquad, testbench measurement, without AXI traffic) |
| Q31 biquad cascade under AXI4 writes of 105.0 MB/s, COUNT1 / COUNT0 over the same window | 92.3% (20,480 of 22,199 cycles), every counter equal to the same run without AXI traffic | at least 85% at 100 MB/s or more | `make test` (top-level case biquad_axi) |
| 1,024-point complex Q31 FFT against numpy.fft, full-scale random input | 150.9 to 151.2 dB SNR on three random blocks, 157.7 dB on the headroom block of design review 2-5 | at least 120 dB | `make test` (fft-accuracy) |
| 4,096-point complex Q31 FFT against numpy.fft | 145.0 dB SNR | reported only | `make test` (fft-accuracy) |
| Rotation by index and by angle (VROTK, VROTA, VCROT), worst error | 3.6 units of 2^-31 at full scale, 0.50 of the bound on tiny vectors | 2^-27 of the input magnitude plus 2^-31 | `make test` (unit-cordic) |
| Every circular rotator result, worst error | 3.6 units of 2^-31 | 2^-24 of full scale (128 units) | `make test` (unit-cordic) |
| Exhaustive angle sweep at 12 bits (VCROT, VROTA, VROTK every index) | 3.47 units of 2^-11, 0.50 of its bound | within the bound | `make test` (unit-cordic_small) |
| Trap points, each resumed to the image of the uninterrupted run | 1,710 over 29 top-level cases (protection, binary32, watchpoint, interrupt, halt, abort) | at least 300 | `make test` (trap_* and fp_trap_* cases) |
| Trap entry latency, detection to STATUS.TRAPPED or HALTED, worst case | 16 cycles | at most 32 | `make test` (trap_* and fp_trap_* cases; an assertion in nvp_trap_ctrl also bounds it) |
| AXI4 burst alone, INCR of 256 beats of 8 bytes, read and write | 256 beats in 256 cycles each | one beat per cycle | `make test` (unit-tcm) |
| AXI4 random traffic at the top level, every R beat and B against a byte memory model | 3,600 write and 3,648 read bursts (133,964 W and 145,988 R beats), no mismatch | no mismatch | `make test` (top-level cases axi_random_1 to _3) |
| AXI4 refused bursts and exclusive accesses | 4,695 refused beats answered SLVERR, no write reaching the TCM from a refused beat, exclusive accesses answered OKAY | as the specification states | `make test` (top-level case axi_errors) |
| AXI4 reset in mid-burst | 10 resets, no ready or valid during reset, AW and AR taken in the first cycle after each | as the specification states | `make test` (top-level case axi_reset) |
| AXI4 burst rates at the top level | one beat per cycle from the fifth beat on for every size and burst type alone; a read and a write of 256 beats together move beats 8 to 255 in 251 cycles each | one beat per cycle alone, at least one every two cycles together | `make test` (top-level case axi_rates) |
| binary32 elements against SoftFloat (softfloatpy) | 1,157,506 elements, no mismatch | bit-exact | `make test` (unit-fma) |
| Unit, top-level, model and accuracy tests | 128 passed, 0 failed, no known failures | all pass | `make test` |
| Mutants (30 drawn over all units) | 28 killed, M24 proved equivalent by eqy, M05 waived | every mutant killed or proved equivalent, at most two waived | `make mutants` |
| Cells after synthesis for IHP SG13G2 (OpenROAD flow, ABC area mapping) | 1,867,638 standard cells and 67 SRAM macros: nvp_lsu 496,131, nvp_cordic 464,485, nvp_mac 253,673, nvp_perm 193,083, nvp_fma 139,653, nvp_issue 117,439, nvp_vrf 91,199, nvp_tcm 45,678, nvp_loop 33,758, nvp_cmdq 17,832, nvp_trap 10,918, nvp_count 3,728 | none | `make synth` |
| Worst setup slack at the slow corner (1.08 V, 125 C) at 64 MHz, before placement | +2.56 ns, on the paths from the commit pointer in nvp_trap to the issued-group counts in nvp_issue, after gain buffering and with no wires | 0 ns or more | `make synth` |

## Known issues

Each line is a test that fails, a target that is missed, a feature that is not
built yet, or a weakness that is known.

- The top-level AXI4 master keeps its traffic in 0x18000 to 0x1FFFF, away from
  the words the programs use, so an AXI access and a core access to the same
  word are not tested at the top level. A read beside a write in flight to the
  same bytes may return the old or the new value, the master always drives
  WLAST correctly, and the bytes of a write abandoned by reset are not
  compared. Under the kernels the writes are 8-byte INCR bursts only.
- The AXI4 slave takes a new burst's address only after the previous burst's
  response, so short bursts run below one beat per cycle. It accepts FIXED
  bursts of up to 256 beats, beyond the 16 that AXI4 allows.
- `make synth` times the netlist before placement, with no wires, ideal
  clocks and the nets between units buffered by gain, so its slack is
  optimistic. Hold slack is -0.61 ns before the clock tree. The cell counts
  and slacks above were taken on the tree just before the ABORT drain (a few
  gates in nvp_trap and nvp_issue) was added. The run takes about an hour. A
  run with ABC's speed script had not finished after more than an hour, so
  the flow maps for area and leaves timing to OpenROAD.
- The design is far past the size that routes whole, and `make pnr` is not
  built. nvp_lsu (496,131 cells, most of them in the per-bank word queues and
  the load return path) and nvp_cordic (464,485) are larger than their jobs
  need, and nvp_perm's staging buffer and crossbar come to 193,083.
- The SDC's port budgets (a quarter of the period, at least 0.2 ns) and clock
  uncertainty (0.3 ns setup, 0.1 ns hold) are working assumptions, not figures
  of the specification.
- Coverage has not been run.
- After an ABORT, dispatch waits until STATUS.QUIESCENT and nvp_issue then
  starts afresh as at a resume, so the first command after an ABORT waits for
  older stores to land. A squashed slot revived by a new instruction after an
  ABORT (fixed) is shown only by `make formal`. The top-level case
  `trap_abort_queues` reuses squashed slots but passed before the fix too.
- The formal checks of `make formal` are bounded at depth 8 or 10, except the
  tag order, which is proved for every depth. The inductive invariants that
  tie the collectors and units to the harness records are not written (see
  the test plan, section "Formal").
- Mutant M05 (a loop bound in the scoreboard read one bit past the end of its
  input) survives and is waived. The extra read is X, so the mutant cannot
  change anything in simulation. It has not been proved equivalent with eqy.
- A read request of an uncleared instruction that already holds part of its
  register file grants may still issue after an interrupt is detected, where
  the specification says no new group issues. The trap point follows what
  actually issued, so the trap record stays exact.
- Squashed loads already in the bank queues still read the TCM (the data is
  dropped), which delays STATUS.QUIESCENT by a few cycles.
- The LSU, MAC and register file unit testbenches never squash. Squash in those
  units is covered by the top-level trap cases and `unit-trap_top`.
- The trap cases time a fault entry from the trap controller's internal
  freeze signal, and they see the accumulators only through readouts, which
  leave bits 0 to 14 of each entry unchecked.
- nvp_perm leaves one to three idle write cycles between two permute
  instructions. VZIP and VUNZIP with an odd VL are left undefined by the
  specification.
- The hyperbolic and linear rotator modes, VLN and VEXP have no accuracy bound
  in the specification. The tests hold them to 2^-24 of full scale, a limit
  chosen by the testbench.
- The biquad kernel's coefficients lie in [-1, 1), so typical EQ sections with
  a1 near -2 (which need a coefficient shift) are not exercised.
- The specification does not say how soon after a group's write its sticky
  flags are set. The harness reads FLAGS right after STATUS.QUIESCENT at a
  trap point and 64 cycles after STATUS.IDLE at an idle point, a latency
  chosen by the testbench.
- The unit testbench of nvp_loop and its model have the same author. The
  top-level model was written from the specification alone.
- The loop sequencer loses one cycle each time a filling pass branches back
  into the buffer, and one after a squash.
- A load that may overlap a waiting indexed store is held on a word-range
  compare, which can hold loads that do not overlap.
