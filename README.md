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
| `dv/unit/` | Unit testbenches, one folder per unit, and in `dv/unit/common/` the pieces several of them include |
| `dv/top/` | The top-level Verilator harness and its host model |
| `dv/model/` | The C++ reference model and its self-tests |
| `dv/programs/` | Instruction encoder, kernels (FIR, biquad, FFT, polar), directed and random programs, accuracy scripts |
| `dv/formal/` | The two-lane formal harness and its SymbiYosys tasks |
| `dv/coverage/` | Coverage exclusions and the report reader |
| `dv/gate/` | Port-only testbench and vectors for the synthesized netlist |
| `dv/mutants/` | The mutant table and the scripts that draw and run it |
| `syn/` | Yosys elaboration script, OpenROAD flow config, SDC, power grid and register file bank placement for layout, timing script and the readers of the synthesis and layout reports |
| `sw/` | Register header |
| `doc/` | Specification, architecture, design review, test plan, unit notes |

## Running the checks

```
make lint      # Verilator -Wall and slang on the simulation and the shipped build
make elab      # Yosys: no latch, loop or bad driver, port paths as specified, reset on flop clears only,
               # no input of nvp_vrf or nvp_tcm reaching a macro pin (or nvp_vrf's wrdone_o),
               # every nvp_tcm macro pin a flop or one multiplexer between flops,
               # no flop with an asynchronous clear behind a TCM macro pin but A_MEN
make test      # unit and top-level tests; closes with "N passed, N failed"
make coverage  # line, branch and cover-point coverage of what make test ran
make mutants   # the mutant table (dv/mutants/mutants.tsv) against the unit tests
make formal    # SymbiYosys on issue, register file and trap at two lanes and two window slots, then the harness in Verilator at two and at 16 window slots
make formal-induction     # induction of the read and write properties at four window slots, with and without traps, one sby task per property (not in CI)
make synth     # OpenROAD flow synthesis for IHP SG13G2, slow-corner timing and the worst path between each pair of units (not in CI)
make synth UNIT=nvp_mac   # one unit alone through the same flow, cells as flops and the rest
make pnr                  # layout of every unit at its size below, then gate-reset and one FIR sample on the netlist of make synth (not in CI)
make pnr UNIT=nvp_perm    # one unit at its layout size (not in CI); NVP_PARAMS="Lanes 4" for another, NVP_PARAMS= for full size
make pnr-irdrop UNIT=nvp_cordic NVP_PARAMS="Lanes 2"   # static IR drop of a finished layout at a uniform activity (not in CI)
make pnr-drc UNIT=nvp_tcm  # where the detailed routing violations lie: by type and layer, at macro pins, power grid, ports, over macros, per channel, densest tiles, nets (not in CI); REPORT= and DB= for other files
make pnr-drc-test         # the reader above on a four-bank layout made in seconds and a hand-written report (not in CI)
make gate-reset           # the synthesized netlist leaves reset from X in Icarus (not in CI)
make gate-fir GATE_FIR_SAMPLES=1   # the FIR program on the netlist in Icarus (not in CI)
make gate-fir-verilator   # the same vectors on the netlist in Verilator, built unit by unit (not in CI)
make gate-count-verilator # nvp_count's netlist in lockstep with its RTL in Verilator (not in CI)
```

`bash .ci/run` installs what these use (numpy, scipy and softfloatpy into
`build/venv`) and runs lint, elab, mutants, formal, test and coverage, printing
the time of each. On eight cores, the first eight minutes beside a gate-level
simulation, the run on a clean clone of commit 470ccfe took 51 minutes: lint
76 s, elab 95 s, mutants 743 s, formal 256 s (eight tasks and the harness run
at two and at 16 window slots), test 1,905 s and coverage 3 s. The EDA tools (Verilator 5.052,
slang, Yosys with read_slang, eqy, SymbiYosys) are taken from the machine. `make coverage` reads
the coverage files that `make test` leaves, so it runs after it. `make synth`,
`make pnr` and the gate-level targets need the OpenROAD flow in `$FLOW_HOME`
and the PDK in `$PDK_ROOT`, and the gate-level targets the netlist that `make
synth` writes. The whole-design `make synth` took 33 minutes on commit
e9282ee, beside a layout. A unit alone takes seconds to minutes.

`make pnr` lays out every unit from one config (`syn/config.mk`) and one SDC
(`syn/nvp.sdc`), one after another at `JOBS` threads, and then runs the
netlist of `make synth` from X through reset (`make gate-reset`) and through
one sample of the FIR kernel (`make gate-fir GATE_FIR_SAMPLES=1`) in Icarus,
so `make synth` comes first. Every step runs even after one has failed, and
the target prints each verdict and fails if any step failed. A unit passes
when `syn/pnr_report.py` finds every net routed, no detailed routing
violation, and no negative setup or hold slack at the slow or the fast corner
on the final netlist linked flat with its SPEF (`syn/pnr_timing.tcl`).

The design (about 955,000 cells) is far past the 40,000 cells up to which one
layout run is practical here, so it is laid out unit by unit. nvp_count,
nvp_trap, nvp_cmdq, nvp_loop and nvp_tcm are laid out at full size. The
lane-parallel units (nvp_mac, nvp_fma, nvp_cordic, nvp_perm, nvp_vrf) and
nvp_lsu are laid out at two lanes, where each lane's datapath is the one the
eight-lane build repeats, and nvp_issue, which barely shrinks with the lanes,
at two lanes and eight registers (41,789 cells in `make synth UNIT=nvp_issue
NVP_PARAMS="Lanes 2 Regs 8"`). Paths that cross the lanes are shorter at two
lanes, though. nvp_perm's crossbar then gathers from 16 entries instead of 64
and its reduction tree has one level instead of three, so a two-lane pass
does not show that the eight-lane unit meets the clock (known issues). `make
pnr UNIT=nvp_perm` lays out one unit at its size above, and `NVP_PARAMS=` on
the command line sets another (left empty, full size). Release 1.0 waits
until every unit's layout passes on one tree, so it is not declared.

The table gives each unit's latest layout at the size `make pnr` uses, with
the commit it ran on. A row stands for this tree while the unit's RTL,
`syn/nvp.sdc` and the unit's settings in `syn/config.mk` are those of its
commit, and each row says whether they are. Layouts ran two at a time at four
threads each, with nothing larger than one unit's tests beside them, except
where a row says it ran alone at eight threads. `syn/bank_macros.tcl` places the banks
of nvp_vrf as before when `NVP_BANK_CHANNEL_ROWS` and `NVP_BANK_MIDDLE_GAP`
are not set.

| Unit and size | Cells | Area | Utilization | Setup, slow / fast | Hold, slow / fast | DRC | Unrouted nets | State | Measured by |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| nvp_count, full size | 4,706 | 60,240 um2 | 50% | +7.263 / +9.785 ns | +0.368 / +0.174 ns | 0 | 0 | commit 15a1fce, the RTL and settings of this tree, finished, passed, beside nvp_perm at four threads, whole run 10 minutes. `syn/pnr_timing.tcl` reports 1,585 drivers without parasitics | `make pnr UNIT=nvp_count` |
| nvp_trap, full size | 14,323 | 173,388 um2 | 46% | +1.586 / +6.607 ns | +0.403 / +0.092 ns | 0 | 0 | commit bd3378f, the RTL and settings of this tree (the trap point fixed at once at a VMVS horizon and the VMVS clears held during an entry), finished, passed, beside nvp_vrf at four threads. +0.77 ns after global routing. Detailed routing went from 11,836 violations after its first iteration to 0, and the route stage took 28 minutes, the whole run 44 minutes. `syn/pnr_timing.tcl` reports 71 drivers without parasitics | `make pnr UNIT=nvp_trap` |
| nvp_cmdq, full size | 26,484 | 374,574 um2 | 53% | +0.671 / +4.795 ns | +0.436 / +0.093 ns | 0 | 0 | commit de8b9b3, the RTL and settings of this tree (PSEL and PWRITE gate the read select's decode, the APB ports on the top edge, setup repaired to 0.5 ns of margin), finished, passed. +0.52 ns after global routing. Route stage 57 minutes. The two attempts before, with PRDATA gated at the output, missed setup by 0.077 ns (commit 5e58402) and 0.006 ns (commit 15164bc) on the same-cycle APB read | `make pnr UNIT=nvp_cmdq` |
| nvp_loop, full size | 51,556 | 909,941 um2 | 44% | +1.097 / +5.494 ns | +0.071 / +0.106 ns | 0 | 0 | commit 7223dab, the RTL and settings of this tree (35% core utilization, the flat database and the hold repair after routing), finished, passed, alone at eight threads. After detailed routing the extracted hold slack was -0.216 ns over 44 endpoints, and `syn/route_hold.tcl` repaired it with four hold buffers to +0.102 ns and routed the changed nets again. Route stage with the antenna repairs and the hold repair 46 minutes, whole run 70 minutes. Of the two attempts before on this RTL, the one on the hierarchical database (commit 3dab444) missed hold by 0.381 ns at the loop buffer macros' data pins, and the one at 40% core utilization (commit 15164bc) stopped in its first global route on GRT-0183, a fault of the router (known issues) | `make pnr UNIT=nvp_loop` |
| nvp_tcm, full size | 61,388 | 5,132,054 um2 | 36% | +1.652 / +6.198 ns | +0.178 / +0.101 ns | 0 | 0 | commit e9a834e, the RTL and settings of this tree (the left and right halves of the bank columns 900 um apart, 35% core utilization, 0.25 placement density, the flat database and the hold repair after routing), finished, passed. Detailed routing went from 72,713 violations after its first iteration to 3,648 after its fourth and 0 after its fifteenth. The extracted hold slack after detailed routing was -0.048 ns, and `syn/route_hold.tcl` repaired it with 22 hold buffers. Route stage 115 minutes, the flow's final report 28 minutes (9.0 GB), whole run 177 minutes. The attempt before on this RTL (commit 37bdf88, on the hierarchical database, alone at eight threads) missed hold by 0.059 ns at the slow corner on `A_DIN` of bank 2's macros | `make pnr UNIT=nvp_tcm` |
| nvp_issue, two lanes and eight registers | 47,655 | 646,375 um2 | 48% | +0.822 / +5.894 ns | +0.390 / +0.065 ns | 0 | 0 | commit b6521cf, the RTL and settings of this tree (the flat database, 0.45 placement density, setup repaired to 0.3 ns of margin), finished, passed, alone at eight threads until its detailed routing was at its third iteration. +0.35 ns after global routing. Detailed routing went from 42,775 violations after its first iteration to 2,850 after its fourth and 0 after its eighth; route stage 78 minutes, whole run 101 minutes. The attempt before, on the hierarchical database at 0.60 placement density, had +0.07 ns after global routing and was stopped in detailed routing | `make pnr UNIT=nvp_issue` |
| nvp_vrf, two lanes | 51,537 | 1,107,396 um2 | 50% | +0.760 / +4.819 ns | +0.420 / +0.135 ns | 0 | 0 | commit 66867f3, the RTL and settings of this tree (the binary32 write priority, the bank registers, the flat database, the hold repair after routing), finished, passed, beside nvp_trap at four threads and then alone at four. +1.58 ns after global routing. Detailed routing went from 43,648 violations after its first iteration to 0 after its sixth, with two rounds of antenna repair after it. The extracted hold slack after detailed routing was +0.135 ns, so the hold repair there had nothing to do. Route stage 110 minutes, whole run 135 minutes. The layout before, on commit e9a834e with writes strictly by age, passed with +1.627 ns of slow setup slack | `make pnr UNIT=nvp_vrf` |
| nvp_mac, two lanes | 47,984 | 606,499 um2 | 48% | +3.641 / +7.005 ns | +0.413 / +0.168 ns | 0 | 0 | commit 7f6b34c, the RTL and settings of this tree, finished, passed, beside nvp_perm at four threads. +3.48 ns after global routing. Detailed routing went from 27,008 violations after its first iteration to 0, the route stage took 73 minutes and the whole run 96 minutes. `syn/pnr_timing.tcl` reports 388 drivers without parasitics | `make pnr UNIT=nvp_mac` |
| nvp_fma, two lanes | 40,939 | 476,902 um2 | 45% | +5.282 / +8.999 ns | +0.381 / +0.163 ns | 0 | 0 | commit cb94bf2, the RTL and settings of this tree, finished, passed (detailed routing 51 minutes) | `make pnr UNIT=nvp_fma` |
| nvp_cordic, two lanes | 64,339 | 778,027 um2 | 45% | +1.940 / +6.513 ns | +0.384 / +0.127 ns | 0 | 0 | commit d98ee34, the RTL and settings of this tree, finished, passed on the second attempt, slacks read again on the final netlist linked flat, with the setup repair changed for this unit in `syn/config.mk` (the first, with the flow's own repair, had -0.34 ns after global routing and was stopped in detailed routing) | `make pnr UNIT=nvp_cordic` |
| nvp_perm, two lanes | 21,055 | 263,315 um2 | 48% | +3.643 / +6.135 ns | +0.412 / +0.117 ns | 0 | 0 | commit 7f6b34c, the RTL and settings of this tree (the shorter crossbar and staging buffer paths), finished, passed, beside nvp_mac at four threads. +2.87 ns after global routing. Detailed routing went from 14,597 violations after its first iteration to 0, and the route stage took 51 minutes, the whole run 62 minutes. `syn/pnr_timing.tcl` reports 355 drivers without parasitics | `make pnr UNIT=nvp_perm` |
| nvp_lsu, two lanes | 64,108 | 886,173 um2 | 51% | +0.813 / +4.996 ns | +0.360 / +0.055 ns | 0 | 0 | commit 22d721f, the RTL and settings of this tree, finished, passed, alone at eight threads (detailed routing 85 minutes, whole run 108 minutes). `syn/pnr_timing.tcl` reports 596 drivers without parasitics | `make pnr UNIT=nvp_lsu` |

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
  group grain, register file arbiters by age, with binary32 writes first
  (nvp_issue, nvp_vrf).
- Commit horizon and in-order commit, with every architectural write held
  behind the horizon. Precise traps on protection faults, enabled binary32
  overflow and invalid, watchpoints, host interrupts and debug halt, resume
  from the trapping element, and ABORT (nvp_trap).
- Q31 and Q15-pair multiply-accumulate with 80-bit accumulators, fixed-point
  arithmetic, all four rounding modes and saturation, and a signed readout
  shift for coefficients with fewer fraction bits than the samples (nvp_mac).
- binary32 fused multiply-add and the other binary32 operations with all
  flags, four rounding modes, flush-to-zero and full subnormal support
  (nvp_fma).
- Four pipelined rotators in circular, hyperbolic and linear mode, rotating
  or vectoring: rotation by twiddle index and by angle, magnitude and phase,
  ln and exp (nvp_cordic).
- Slides with fill, Q31 and Q15 reductions, complex interleave, butterfly
  exchange at distances 1 to 32, interleave and de-interleave at any VL,
  moves, splat, element insert and VMVS to the result port (nvp_perm).
- Unit-stride, strided, circular and indexed loads and stores with whole-group
  checks, per-bank queues and store buffer (nvp_lsu), and the 16-bank TCM with
  the AXI4 slave in its bank slot: INCR and WRAP bursts, FIXED bursts of 1 to
  16 beats, narrow transfers with strobes, the next burst's address taken
  while the current one moves, one beat per cycle also across back-to-back
  short bursts, every ready output from a flop (nvp_tcm).
- Utilization counters for cycles, groups per unit and format, and dispatch
  stalls by cause, with clear and freeze (nvp_count).
- Kernels bit-exact to the reference model: a 256-tap Q31 FIR and an
  8-section Q31 DF2T biquad cascade on 64-sample blocks across 64 channels,
  the same cascade as an equalizer (high-pass, shelves, peaking sections and a
  low-pass from the usual audio EQ formulas, Q2.30 sections and a Q3.29 high
  shelf up to +12 dB, five MACs per sample and section),
  complex Q31 FFTs of 1,024 and 4,096 points, and magnitude, phase and dB of
  complex blocks.

## Measured results

The test totals, the trap point, accumulator and trap entry rows and the
rows of `make mutants` and `make coverage` are read from the logs of one CI run, `bash
.ci/run` on a clean clone of commit 470ccfe, which has this tree's RTL and
testbench (later commits changed the README and moved four constants of
the top-level testbench into one header). Every check of that run
passed, the cases of the other rows included, but their figures were not
read again from it. The MAC utilization rows and the `make formal` row come
from the CI run on commit 15164bc, and so do the accuracy rows of the FIR,
biquad, equalizer and FFT. The other rows of `make test` keep their figures
from the CI run on commit 766383b, before the bank registers of nvp_vrf and
nvp_tcm, nvp_perm's drain changes, nvp_trap's registered outputs and the
changes since, among them the trap point at a VMVS horizon and the binary32
write priority of nvp_vrf. Each of those cases fails when its target is
missed. The `make formal-induction` row ran outside CI on the RTL and harness
of commit 1c67292, before nvp_trap's
registered outputs. The `make synth`, `make gate-reset` and `make gate-fir`
rows ran on commit e9282ee, whose RTL is this tree's. Rows from an earlier tree say so.

| Result | Figure | Target | Measured by |
| --- | --- | --- | --- |
| Q31 FIR output against scipy.signal.lfilter in double precision | 183.72 dB SNR, worst error 0.4999 LSB | one Q31 rounding (183.73 dB) less 3 dB | `make test` (fir-accuracy) |
| Q31 FIR, fraction of cycles in which nvp_mac takes a Q31 group, first to last MAC group | 93.6% (131,584 of 140,640 cycles) | at least 90% | `make test` (top-level case fir, testbench measurement, without AXI traffic) |
| Q31 FIR under AXI4 writes of 105.0 MB/s into 0x18000 to 0x1FFFF, COUNT1 / COUNT0 from the CLEAR write before the first command to the FREEZE write after STATUS.IDLE | 93.9% (132,096 of 140,699 cycles, readouts included), every counter equal to the same run without AXI traffic | at least 90% at 100 MB/s or more | `make test` (top-level case fir_axi) |
| Q31 biquad cascade (8 DF2T sections) against scipy.signal.sosfilt in double precision | 139.80 dB SNR, worst error 2.66 LSB | within 3 dB of the noise of the Q31 roundings inside each block (139.88 dB), worst error under 18.30 LSB | `make test` (biquad-accuracy) |
| Q31 biquad cascade, fraction of cycles in which nvp_mac takes a Q31 group | 92.6% (20,480 of 22,113 cycles) | at least 85% | `make test` (top-level case biquad, testbench measurement, without AXI traffic) |
| Q31 biquad cascade under AXI4 writes of 105.0 MB/s, COUNT1 / COUNT0 over the same window | 92.2% (20,480 of 22,224 cycles), every counter equal to the same run without AXI traffic | at least 85% at 100 MB/s or more | `make test` (top-level case biquad_axi) |
| Equalizer cascade (high-pass, two shelves, four peaking sections, low-pass per channel; Q2.30 sections and a Q3.29 high shelf up to +12 dB) against scipy.signal.sosfilt | 126.45 dB SNR, worst error 818 LSB | within 3 dB of the noise of its own roundings (126.38 dB), worst error under 20,176 LSB | `make test` (biquad-eq-accuracy) |
| Equalizer cascade, fraction of cycles in which nvp_mac takes a Q31 group | 92.6% (20,480 of 22,122 cycles, five MACs per sample and section) | at least 85% | `make test` (top-level case biquad_eq) |
| Equalizer cascade under AXI4 writes of 105.0 MB/s, COUNT1 / COUNT0 | 92.1% (20,480 of 22,235 cycles), every counter equal to the same run without AXI traffic | at least 85% at 100 MB/s or more | `make test` (top-level case biquad_eq_axi) |
| 1,024-point complex Q31 FFT against numpy.fft, full-scale random input | 150.9 to 151.2 dB SNR on three random blocks, 157.7 dB on the headroom block of row 2-5 of `doc/design_review.rst` | at least 120 dB | `make test` (fft-accuracy) |
| 4,096-point complex Q31 FFT against numpy.fft | 145.0 dB SNR | reported only | `make test` (fft-accuracy) |
| Rotation by index and by angle (VROTK, VROTA, VCROT), worst error | 3.6 units of 2^-31 at full scale, 0.50 of the bound on tiny vectors | 2^-27 of the input magnitude plus 2^-31 | `make test` (unit-cordic) |
| Every circular rotator result, worst error | 3.6 units of 2^-31 | 2^-24 of full scale (128 units) | `make test` (unit-cordic) |
| Exhaustive angle sweep at 12 bits (VCROT, VROTA, VROTK every index) | 3.47 units of 2^-11, 0.50 of its bound | within the bound | `make test` (unit-cordic_small) |
| Hyperbolic and linear functions, VLN and VEXP, worst error as a fraction of the specification's bound for each | VHROT 0.44, VHVEC 0.48, VLROT 0.95, VLVEC 0.51, VLN 0.85, VEXP 0.42 | at most 1 | `make test` (unit-cordic) |
| Trap points, each resumed to the image of the uninterrupted run | 6,214 over 55 top-level cases (protection 1,421, binary32 609, watchpoint 1,028, interrupt 2,605, halt 333, abort 218) | at least 300 | `make test` (trap_*, fp_trap_* and trap_levels cases) |
| Accumulators compared in all 80 bits against the model, by three readouts at n = 0, 31 and 48 at the end of each run and after an abort at the trap point | 5,598 trap points and 2,060 run ends, and after every ABORT of trap_abort and trap_abort_queues | every trap point (missed in trap_fir and trap_fir_piled, see the known issues) | `make test` (trap cases) |
| Trap entry latency, detection to STATUS.TRAPPED or HALTED, worst case; a fault is detected in the cycle the testbench finds it the first fault of the oldest uncleared instruction, from the check reports at the unit boundaries and its own record of dispatches | interrupt and halt 26 cycles (2,938 timed), abort 26 (218 timed from the ABORT write to the new trap record), protection 7 (1,421), binary32 5 (609), watchpoint 4 (1,028), with the squash a cycle after its condition | at most 32 | `make test` (trap_* and fp_trap_* cases and trap_levels; an assertion in nvp_trap_ctrl also bounds it) |
| AXI4 burst alone, INCR of 256 beats of 8 bytes, read and write | 256 beats in 256 cycles each | one beat per cycle | `make test` (unit-tcm) |
| AXI4 random traffic at the top level, every R beat and B against a byte memory model | 3,600 write and 3,648 read bursts (121,282 W and 137,585 R beats), no mismatch | no mismatch | `make test` (top-level cases axi_random_1 to _3) |
| AXI4 refused bursts (FIXED over 16 beats included) and exclusive accesses | 9,733 refused beats and 5,131 SLVERR responses, no write reaching the TCM from a refused beat, exclusive accesses answered OKAY | as the specification states | `make test` (top-level case axi_errors) |
| AXI4 INCR bursts whose address carries out of 32 bits | 8 bursts written and read, 550 beats after the carry, each SLVERR with no write and RDATA 0, the bottom of the TCM unchanged | as the specification states | `make test` (axi_incr_carry) |
| Reset edges at the top level, every port offered a transfer from inside the reset | command, APB access phase, AW and AR complete at edge 4 of the specification's count and the first W beat at edge 5, none earlier; 10 resets in mid-burst and 6 resets of the unit alone at an idle AXI port | as the specification states | `make test` (reset_first, reset_mid, reset_mid_fir, trap_reset, axi_reset, axi_reset_idle) |
| AXI4 burst rates at the top level | one beat per cycle from the fifth beat on for every size and burst type alone; back-to-back bursts of 1, 2, 4 and 16 beats at consecutive addresses move 128 beats of 8 bytes in 128 cycles (writes) and 128 to 130 (reads); a read and a write of 256 beats together move beats 8 to 255 in 278 and 308 cycles | one beat per cycle alone, at least one every two cycles together | `make test` (top-level case axi_rates) |
| Outputs that follow an input in the same cycle, every cycle of every top-level case with the inputs inverted in four sets | only prdata_o and pslverr_o, on the APB inputs the specification lists; every ready from a flop | as the specification's table under "Port timing" | `make test` (all top-level cases), `make elab` (Yosys selections on the elaborated design) |
| Load and store rates of strided and indexed groups | strides of 1 and 3 words at 1.000 cycles a group, 2 at 1.337, 4 at 2.663, 8 at 5.330, 16 and 64 at 12.03 (figures 1, 4/3, 8/3, 16/3 and 12), random indices within 0.2% of the figure, loads and stores alike | the rates of the specification | `make test` (lsu_rates, lsu_store_hold) |
| DMA beside a running kernel on the same buffers, handed over by STATUS.IDLE | 3 FIR and 4 biquad blocks, 114,688 output bytes read over AXI, all equal to the model | bit-exact | `make test` (fir_double_buffer, biquad_double_buffer) |
| AXI4 and core accesses meeting on the same words | 1,536 loaded elements (343 within 64 cycles of an AXI write to the word), 9,858 AXI-read words of core stores (1,209 beside a store), 978 words written by both where the AXI beat changes the core's word (810 ending with the AXI bytes on top, 168 with the core's word), each within the outcomes the specification allows | no other outcome | `make test` (axi_core_words_1 to _3) |
| AXI4 and core writes on words written by several of each, with AXI reads and core loads beside them | 11,338 AXI-read words (6,200 beside a store not yet seen to land, 2,522 bounded by an earlier read, 272 old and 257 new values beside an AXI write in flight), 1,536 loaded elements, 294 words with at least two core stores and two AXI beats (108 ending with AXI bytes over the last store), each within the outcomes the specification allows | no other outcome | `make test` (axi_core_words_4 to _6) |
| AXI4 writes abandoned by reset | 12 resets with a write burst past its first beat; every byte outside the abandoned beats intact over AXI and in the RAM arrays; of 9,436 bytes under abandoned beats, 4,483 strobed bytes kept their old value, 2,621 held a taken beat's value, none another value, and the 2,332 strobe-low bytes were unchanged | as the specification states | `make test` (axi_reset_bytes) |
| binary32 elements against SoftFloat (softfloatpy) | 1,157,762 elements, no mismatch | bit-exact | `make test` (unit-fma) |
| Unit, top-level, model and accuracy tests | 173 passed, 0 failed, no known failures | all pass | `make test` |
| Mutants (30 rows over all units; M13 left when its line left nvp_mac_lane, M31 drawn in its place) | 28 killed, M05 and M24 proved equivalent by eqy, none waived | every mutant killed or proved equivalent, at most two waived | `make mutants` |
| Bounded formal checks of the harness (issue, register file and trap at two lanes, four registers, two groups and a window of two slots) | tag order proved for every depth by abc pdr; read order and writes at depth 11, squash and abort at 12, element and group order at 16, the invariants that tie units and collectors to the records at 10; covers reached at a depth of 12: a full window, a squash and a bank shared by two units at step 4, a dispatch after a resume at step 7, a chain at step 9, a tag wrap at step 10; the same properties and `RequestWritten` in 200,000 random cycles in Verilator at the window of two slots (30,903 dispatches, 2,414 squashes) and, simulated but not proved, at the shipped window of 16 (60,594 dispatches, 2,265 squashes, 2,135 resumes and 105 restarts after an abort, every cover hit) | every task proved to its depth, every cover reached | `make formal`, and `make formal-sim` for the window of 16 |
| Induction of the read and write properties at two lanes, four registers, two groups and a window of four, one task per property | 145 of 145 tasks proved for every depth (48 with traps tied off, 49 with interrupts, HALT, unit faults, squashes and resumes free, 48 with ABORT as well), among them `ReadAfterWrite`, `WriteInOrder`, `RequestWritten`, `WriteOnce`, `WriteOwnGroup` and `WriteBehindHorizon` and the auxiliary invariants they rest on, with `InvariantBankWrite` for writes held in the register file's bank registers; 642 s at four tasks at a time | the first two invariants of the requirements proved with two lanes and four registers | `make formal-induction FORMAL_JOBS=4` |
| Cells after synthesis of the whole design for IHP SG13G2 (OpenROAD flow, ABC area mapping), standard cells per unit against its cell budget (in brackets), SRAM macros apart, on commit e9282ee | 955,020 standard cells (1,050,000) and 67 SRAM macros: nvp_cordic 216,501 (250,000), nvp_mac 150,880 (160,000), nvp_fma 139,633 (150,000), nvp_lsu 109,726 (120,000), nvp_perm 75,207 (90,000), nvp_vrf 93,725 and 32 macros (70,000, over, see the known issues), nvp_issue 51,715 (70,000), nvp_tcm 48,014 and 32 macros, nvp_loop 35,680 and 3 macros, nvp_cmdq 17,781, nvp_trap 12,376 and nvp_count 3,723 (117,574 together, 120,000), 59 in the top level and reset synchronizer | every unit within its budget | `make synth` |
| Worst setup slack at the slow corner (1.08 V, 125 C) at 64 MHz, before placement, on commit e9282ee | +4.086 ns, from `u_pre/elem_o[12]` to `g_iter[0].u_iter/x_o[36]` in a rotator of nvp_cordic, after gain buffering and with no wires | 0 ns or more | `make synth` |
| Paths between units, for each of the 84 ordered pairs that a path connects, before placement at the slow corner, on commit e9282ee: the least margin, which is the slack less 2.0 ns for every hop from one unit into another | every pair passes, the tightest nvp_cmdq to nvp_issue (+0.082 ns, four hops), then nvp_vrf to nvp_issue (+0.876 ns, four hops), nvp_issue to nvp_trap (+1.403 ns, four hops) and nvp_issue to nvp_cmdq (+1.530 ns, four hops). The paths from nvp_trap's horizon start at its flops (`u_commit/horizon_o`) | margin 0 ns or more, with the wire allowance of 2.0 ns a hop (`doc/architecture.rst`, "Timing between units") | `make synth` |
| Coverage of the shipped RTL over the unit and top-level tests | 99.3% of lines (846 of 852) and 99.2% of branches (1,179 of 1,188); lines and branches per unit: nvp_cmdq 100/100%, nvp_cordic 96.6/94.6%, nvp_count 100/100%, nvp_fma 97.5/100%, nvp_issue 100/100%, nvp_loop 100/100%, nvp_lsu 100/100%, nvp_mac 100/100%, nvp_perm 100/100%, nvp_tcm 100/98.1%, nvp_trap 100/100%, nvp_vrf 100/100%, packages 100/92.9%; all 113 design cover points and all 260 functional bins hit; 30 exclusions | 90% per unit, every point hit | `make coverage` |
| Synthesized netlist of the whole design leaving reset from X (Icarus 13, zero delay, PDK cell models; netlist of `make synth` on commit e9282ee) | every control output low during reset and known after it, 38 cycles; the netlist compiles in 83 s at 9.4 GB and runs in 71 s at 3.3 GB | every control output known | `make gate-reset` |
| FIR program on the netlist of `make synth` on commit e9282ee, ports only, one sample of the 64-sample block | passed, 10,959 cycles in 73 minutes beside a layout and a CI run; cycle counts and MAC use (2,064 of 2,250 by COUNT1 / COUNT0) equal to the RTL run, which the target checks; every TCM word written (128) equal to the model | bit-exact | `make gate-fir GATE_FIR_SAMPLES=1` |
| nvp_count's netlist in lockstep with its RTL in Verilator (PDK cell models with their delayed nets tied to the pins, zero delay; earlier tree, recorded at commit b9d427a, before the last change to `dv/gate/gate.mk`, and nvp_count's RTL has not changed since) | 20,000 random cycles equal at every output; two netlist faults planted on copies as deliberate test bugs were caught | equal every cycle | `make gate-count-verilator` |

## Known issues

Each line is a test that fails, a target that is missed, a feature that is not
built yet, or a weakness that is known.

- Layout: `make pnr` as a whole has not run on one tree. Each unit's row in
  the layout table ran with `make pnr UNIT=<unit>` on its own commit, and every
  row has the RTL and settings of this tree. `make gate-reset` and `make
  gate-fir GATE_FIR_SAMPLES=1`, the two netlist steps of `make pnr`, passed on
  the netlist of `make synth` on commit e9282ee (rows under "Measured
  results"). The whole runs recorded in the table took from 10 minutes
  (nvp_count) to 177 minutes (nvp_tcm), so all twelve one after another take
  roughly 15 to 20 hours on eight cores. Detailed routing is the long stage: at
  four threads it took 28 minutes for nvp_trap, 51 for nvp_perm and nvp_fma,
  52 for nvp_cordic, 57 for nvp_cmdq, 73 for nvp_mac, 110 for nvp_vrf and 115
  for nvp_tcm with their antenna and hold repairs, and at eight threads,
  alone, 85 minutes for nvp_lsu and 46 for nvp_loop. nvp_issue took 78
  minutes, at eight threads until its third iteration and then at four.
- Layout of nvp_perm at full size: an eight-lane layout (`make pnr
  UNIT=nvp_perm NVP_PARAMS=`, 66,440 cells at 42% utilization) on commit
  e2d110a finished with 0 DRC errors and every net routed but missed setup
  at the slow corner by 0.047 ns (hold +0.380 / +0.151 ns, fast setup
  +6.012 ns). Its logs were not kept, so its failing path is not known. It
  took 3.2 hours at eight threads, 2.8 of them in detailed routing. The RTL
  since shortens the paths that are longer at eight lanes than at two. By
  OpenSTA at the slow corner on the netlist of `make synth UNIT=nvp_perm`
  before placement, the crossbar into `wr_data_o` went from +7.63 to
  +9.21 ns of slack, the inputs into the staging buffer from +6.02 to
  +6.83 ns and into the reduction's first stage from +6.85 to +7.55 ns, and
  the worst paths are now the input to output paths from `opnd_grp_i` to
  `opnd_ready_o` (+5.84 ns, +5.57 ns before) and from `horizon_i` to
  `wrreq_o` (+6.40 ns). The unit grew from 60,922 to 66,349 cells at full
  size (budget 90,000). The eight-lane unit has not been laid out on this
  RTL, so that it now meets the clock is not shown.
- Layout of nvp_loop: the router fault GRT-0183 (heap underflow during 3D
  maze routing) stopped the first global route of the attempt at 40% core
  utilization. The OpenROAD project has reported it ("Underflow error after
  antenna repair") and mended it after the version here ("grt: recover edge
  instead of failing on maze3D"), so nvp_loop is laid out at 35%. The
  unit's passing row rests on the flat database (`OPENROAD_HIERARCHICAL`
  off), where every repair times the nets into the loop buffer's wrapper with
  their wires, and on the hold repair after routing. The flow's final report
  there lists one net over the maximum slew and nine over the maximum
  capacitance.
- Layout of nvp_vrf: `syn/pnr_timing.tcl` reports 1,437 drivers without
  parasitics on the final netlist of commit 66867f3 (1,432 on commit
  e9a834e), which was not checked against the unit's input ports, and the
  final SPEF names antenna diodes that the final netlist does not hold.
- The top-level host times every ABORT written while the unit runs, from its
  detection to the new trap record, against 32 cycles. An ABORT written while
  the unit is trapped or halted is not timed, and the host waits for
  `cmd_ready_o` after it without a bound.
- nvp_vrf's write arbiter serves the binary32 port ahead of older ports, so
  that binary32 groups with a trap enabled reach their check in time for trap
  entry. A younger binary32 stream of one-group instructions into registers
  that share a bank can delay an older write into that bank. No test measures
  the longest such delay, and no assertion bounds it.
- nvp_vrf is over its cell budget: `make synth UNIT=nvp_vrf` counts 93,633
  cells (13,025 flops) on commit e9282ee against 70,000, where it had 66,700 before the bank
  registers. The bank registers add 1,112 flops, and the third collector
  entry, which keeps one operand group per cycle now that read data lands a
  cycle later, adds about 26,000 cells over the five collectors (MAC 18,413,
  FMA 18,355, rotator 17,447, permute 13,048, load/store 14,082), because
  the library has no flop with an enable and every held bit takes a
  multiplexer. Clock gating of the collector entries behind a wrapper has not
  been tried. The whole design stays inside its 1,050,000 cells.
- nvp_tcm: every macro input pin is a flop or one select between flops whose
  select lines are flops, which `make elab` checks (the read and write
  enables have flops of their own, and the write data and strobes of a bank
  are one parallel select over the ring entries of the AXI write buffer, with
  the core's word as default). `make synth UNIT=nvp_tcm` counts 50,072 cells
  (3,050 flops) on this tree, and the whole-design count of the unit group is under "Measured results". The
  parallel select matches simulation only while the entry mask is one-hot,
  which only the simulation assertion `OneEntryPerBank` checks, and formal
  does not cover nvp_tcm. `make elab` checks that the delay and BIST pins are
  constants but not their values, and it does not cover the loop buffer
  macros of nvp_loop, whose enables are gates of the buffer's enable and
  write flag. After global routing of the second nvp_tcm attempt
  no slew violation was left in the AXI slave, but whether all 16 copies of
  the slot select flop survived was not checked.
- nvp_tcm and the reset: the rule that the reset's assertion changes only
  A_MEN of a TCM macro ("TCM and AXI slave", "Reset") holds only while the
  reset tree's skew at the assertion is well under a clock period, which no
  tool checks. An A_MEN clear that lands inside the macro's setup and hold
  window leaves the access in flight at its row undefined, and the datasheet
  does not say what it does to the other bytes of that word, so in that case
  the specification's promise for the bytes of abandoned writes is not met.
  unit-tcm checks the pins in zero-delay simulation at one reset in
  mid-traffic per run, at one slot phase, and `make elab` fails when a flop
  with an asynchronous clear reaches a TCM macro pin other than A_MEN. In a
  four-state simulation the pin flops without reset are X from power-up until
  first loaded.
- nvp_loop registers the compare of a resume element with VL (`past_vl_q`),
  so it trails VL by a cycle. Only the first dispatch after a resume uses
  it, and until then VL changes only at the resume's restore or at a MODE
  write, both of which leave the dispatch stage empty in the next cycle.
  Only the simulation assertion `PastVlCurrent` checks this. That a dispatch has a group
  to issue exactly when it has an element below VL is asserted in nvp_loop
  (`WorkHasLane`), and no receiving unit checks that an issued group carries
  a lane.
- The register file and TCM bank registers add cycles: a load now asks for
  its register write 7 cycles after its group enters the bank queues (6
  before), and a dependent read is granted a cycle later after a register
  write. With both, FIR utilization went from 93.9% to 93.6% and the
  biquads from 92.7% to 92.6% (rows under "Measured results"). The bounded
  depths of `make formal` were left as they were, so each covers fewer steps
  of the longer pipeline.
- Layout figures: the flow reads the final SPEF on the hierarchical database,
  and there `read_spef` leaves the drivers of nets that cross a module
  boundary without their wires. On nvp_cordic that was 14,392 drivers and
  about a third of the extracted capacitance, and the slow-corner setup slack
  read that way was +2.710 ns against +1.940 ns with the final netlist linked
  flat. `make pnr` now times the flat netlist (`syn/pnr_timing.tcl`). The
  flow's own final report and the hold repair after routing in
  `syn/route_hold.tcl` still time the hierarchical database, except in the
  layouts of nvp_loop, nvp_vrf, nvp_tcm and nvp_issue, which run on the flat
  database.
- Layout of nvp_perm: the first run finished with four DRC errors, two
  Metal2 spacing errors each reported twice, between the `clk_i` pin and its
  neighbours (`opnd_grp_i[118]` and `opnd_grp_i[139]`, 0.22 um apart at the
  bottom edge). The clock tree gave the net from `clk_i` to its first buffer
  a rule of 0.42 um spacing, and the pin placer puts pins one track apart,
  which detailed routing cannot change. `syn/config.mk` now builds the clock
  tree without that rule (`CTS_ARGS`), which only the two root nets had, and
  the second run passed with 0 DRC errors (table under "Running the checks").
- Layout of nvp_vrf: the banks are placed by `syn/bank_macros.tcl` in
  back-to-back pairs at the centre of the core, because the macro placer's
  arrangement left global routing with thousands of overflows. The layout
  missed hold, on commit 5c744a9, at the two-port macros' write-side pins, which ask for 0.83 to
  0.94 ns of hold at the slow corner, where write requests and data from the
  input ports reach them through two or three gates. On an earlier tree the
  finished layout missed by 0.204 ns at `B_DIN` (slow corner) and 0.075 ns at
  `opnd_data_o` (fast corner), though both had the 0.2 ns repair margin after
  global routing. On commit 5c744a9 three attempts were made. With
  `HOLD_SLACK_MARGIN` at 0.6 ns and at 0.4 ns for nvp_vrf, the clock tree
  stage stopped on RSZ-0060 (maximum buffer count) after 6,280 hold buffers,
  most of them on the 2,900 collector flops that take the banks' read data.
  The third attempt kept the margin at 0.2 ns and changed the SDC: the port
  budgets count from a flop's clock pin instead of the first register by
  name, which was a register file macro, and the register file macros' clock
  pins get 0.4 ns more hold uncertainty. `opnd_data_o` then keeps its hold
  budget, and the hold repair met its 0.2 ns margin after global routing. But
  the finished layout misses by 0.586 ns at the slow corner and 0.371 ns at
  the fast one, both at `B_ADDR` of the fourth bank, so extraction after
  detailed routing took about 0.8 ns from these paths (without the extra
  0.4 ns of uncertainty they would miss by 0.186 ns slow and pass by 0.03 ns
  fast). Setup dropped to +0.757 ns, on the same-cycle path from `wrreq_i` to
  `wrdone_o`, which shares the write request logic with `B_ADDR` and was
  -0.05 ns after global routing.
  The loss comes from the estimate. On the routed nvp_cordic database,
  extraction with the platform's `rcx_patterns.rules` gives about 0.7 times
  the net capacitance of the global route estimate (the platform's
  `setRC.tcl`) on clock nets and 0.5 to 0.6 times on signal nets (totals of
  the two SPEF files over the nets both name), with 1.2 to 1.5 times the
  resistance. The mean clock latency of the flops at the slow corner fell
  from 1.318 ns to 0.906 ns. So paths are faster in the final report than
  when the hold repair timed them, and flop-to-flop hold there lost up to
  0.47 ns at the slow corner. These figures come from OpenROAD runs on copies
  of the layout's databases outside the make targets. A hold uncertainty in the
  SDC cannot make up for this, because the final report applies it as well.
  For nvp_vrf, `syn/route_hold.tcl` now extracts the routed design and, if
  hold fails, repairs it to 0.1 ns and routes the changed nets again in the
  same process. In the nvp_vrf layout on commit 0cb897e it took hold from
  -0.115 ns to +0.109 ns with five buffers, and the second detailed route
  ended with 0 violations. Earlier, on a copied nvp_cordic database
  with 0.6 ns of extra hold uncertainty on 64 input paths, the repair took
  hold from -0.309 ns to +0.100 ns with setup unchanged, but the second
  detailed route, in a fresh process that read the routed design, stopped on
  DRT-1010 (non-orthogonal wire) at 13 output ports. nvp_vrf also takes its
  layer RC before routing from `syn/layer_rc.tcl`, fitted by
  `syn/layer_rc_fit.py` to the extraction of the routed nvp_cordic (flat
  read). With it the estimate of nvp_cordic lands within 0.03 ns of the
  extraction on the mean flop clock latency and 0.027 ns on the mean hold
  slack at the slow corner, against 0.41 ns and 0.070 ns with the platform
  file. The fit rests on few nets on Metal4 and Metal5 (78 and 51), which
  matter more over the banks of nvp_vrf, and no nvp_vrf layout has run with
  either change. The other units keep the platform file, with which their
  layouts ran.
- Layout of a unit alone: the port delays count from the clock pin of the
  unit's first flop by name, so the clock tree's insertion delay is not
  charged to the ports. On nvp_tcm the SRAM read data reached `core_rdata_o`
  at -0.57 ns after the clock tree (-2.80 ns with the old constraints) and was
  not among the two failing endpoints after global routing. Inputs still get
  hold delay cells where a same-cycle path to an output must also keep the
  output hold budget, for example two cells (1.33 ns) on `wrreq_i` to
  `wrdone_o` of nvp_vrf. In the finished nvp_tcm layout (commit 37bdf88)
  the read data reaches `core_rdata_o` with +1.691 ns of setup slack at the
  slow corner.
- nvp_tcm: the read data of a TCM macro reaches the load return registers of
  nvp_lsu in the same cycle. `make synth` gives the worst such path +6.400 ns
  of setup slack at the slow corner (the nvp_tcm to nvp_lsu pair under
  "Measured results"). It starts at bank 0's first macro, which takes 7.14 ns
  from clock to `A_DOUT`, and passes the bank's macro select in nvp_tcm and
  the return crossbar of nvp_lsu into `u_return/data_q` (18 cells, 1.58 ns of
  logic). This is before placement, with ideal clocks and no wires, and the
  path has not been timed after layout. An extra OpenROAD run outside the make
  targets, on the tree of commit 5b100e9 (before the nvp_tcm slot plan change
  and the present SDC and `syn/timing.tcl`), gave +6.48 ns from bank 10.
- Layout of nvp_tcm: on an earlier tree setup missed by 1.63 ns after global
  routing from the read side's plan pointer through the AXI slot plan to the
  write side's WREADY flop. In the RTL of this tree each beat tests against
  the banks of all earlier beats, and WREADY uses "every waiting beat taken"
  in place of the count and adder (the assertion `NewestPlannedAhead` checks
  the two agree), and the unit had +1.04 ns after global routing on commit
  d98ee34. On that commit the flow's macro placer packed the 32 macros in
  rows 80 um apart, and global routing could not clear its overflow. With the
  banks in four columns of back-to-back pairs, detailed routing started from
  93,430 violations and still had 53,021 after two iterations, when the run
  was stopped. After global routing that layout also reported 57 max slew
  violations, the worst at `u_axi/source_q[9]` (3.61 ns against 2.51 ns).
- Layout of nvp_cordic: it passes with a setup repair of its own. With the
  flow's repair, the first attempt on this tree lost about 1.5 ns between the
  placement estimate at the clock tree stage (+0.02 ns) and global routing
  (-1.49 ns), and the repair there put chains of up to 37 single-strength
  buffers in series on rotator adder nets (2.3 ns on the worst path), ending
  at -0.34 ns. `syn/config.mk` therefore repairs nvp_cordic without buffer
  moves and to a margin of 0.8 ns, which gave +0.78 ns after the clock tree,
  +0.53 ns after global routing and the passing row in the layout table. The
  four iteration slots a stage, with the write latency of 18 cycles, are
  described in `doc/cordic.rst` ("Stage timing").
- The flow's IR drop report of the nvp_cordic layout (two lanes) gives
  2.02 W and 0.336 V of drop on VDD, but both come from the analysis. The
  flow pushes its default input activity through the rotator's chained
  iterations, which reaches a mean of 61 transitions a cycle on the logic,
  and its grid solver takes Metal1 at 1.37 ohm/sq from the platform's fitted
  wire values against 0.110 ohm/sq in the PDK's extraction deck. `make
  pnr-irdrop` sets every data net to 0.2 transitions a cycle and uses the
  PDK's values. On the same layout at the typical corner it gives 24.9 mW
  and a worst drop of 1.10 mV on VDD and 0.98 mV on VSS (0.09% of 1.2 V)
  with the unit fed from its core ring only, so the grid of `syn/pdn.tcl` is
  kept. No unit has been analysed with simulated activity, and no other unit
  with `make pnr-irdrop`.
- The gate-level FIR ran one sample of its 64-sample block, in which the outer
  loop never branches back. Icarus ran the kernel at about 0.6 cycles a second
  on the netlist of the `make gate-fir` row, which is from an earlier tree, at
  a load of 20 to 26 on eight cores, and at 1.6 to 6.5 cycles a second on
  older netlists, so the whole block (155,083 cycles) would take between 7
  hours and three days. `make gate-fir-verilator` runs the same vectors in
  Verilator with the PDK's cell models (each delayed net of a flop tied to its
  pin, and the netlist spread over 256 copies of each cell model, because
  Verilator's inlining time grows with the square of the instances of one
  module). It verilates each unit of the netlist alone into a library
  (`--lib-create`) and builds the testbench on nvp_top with those libraries,
  because a flat build needed more than 15 GB and Verilator's `--hierarchical`
  reached 12 GB (its first run keeps the whole netlist resident). Verilating
  nvp_cordic, the largest unit, took 866 s at 4.66 GB, but compiling its 189
  MB of C++ takes hours, so the whole build and the 64-sample FIR have not
  run. These build figures are from netlists of earlier trees, recorded at
  commit b9d427a (the flat build) and commit 5e7d4a0 (the others, before the
  rotator's adder rewrite and four-slot stages), and none was measured on this
  tree's netlist. The method passes on nvp_count (`make gate-count-verilator`)
  only. The gate-level testbench sees the ports only, so commit tags, the
  state at each commit, the register file and TCM words outside the program's
  writes are not compared. The runs are zero-delay on the synthesis netlist,
  with no SDF.
- `make synth` times the netlist before placement, with no wires, ideal
  clocks and the nets between units buffered by gain, so its +3.333 ns of
  setup slack is optimistic. Hold slack is -1.194 ns before the clock tree,
  with the SDC's extra 0.4 ns of hold margin at the register file macros. The
  flow maps for area because ABC's speed script had not finished after more
  than an hour.
- Paths between units: every pair keeps the wire allowance of 2.0 ns a hop on
  commit 81bbffd (row under "Measured results"), after nvp_trap's outputs
  were moved onto flops (`doc/trap.rst`, "Outputs from flops"). The horizon,
  the commit and the fault check are worked out for the next window and
  registered, so they add no cycle. The squash leaves from a flop a cycle
  after its condition, which adds one cycle to trap entry. The tightest pair,
  nvp_cmdq to nvp_issue, keeps +0.028 ns over four hops. The search annotates
  the charge on the nets with internal OpenSTA calls. Clock skew between
  units, hold, and paths that leave a unit and come back into it are not
  checked there. No unit has been placed in a whole-design floorplan.
- No equivalence check of the registered nvp_trap against its earlier
  combinational form is part of the repository. `make formal` (in CI) checks
  the registered values against the window (`InvariantTrapRegistered`), but
  `make formal-induction` has not run on this harness.
- The area rebuild of nvp_lsu_check and nvp_lsu_agen is checked by unit-lsu
  (with new region and watchpoint cases), the top-level suite, the mutants and
  SymbiYosys proofs of the changed wrap and per-lane fault logic against the
  old logic. An eqy proof of each whole unit against its old RTL did not
  finish (nvp_lsu_check stopped after an hour with 1,024 partitions proved,
  nvp_lsu_agen left one partition whose counterexample takes a step the
  address stage never produces).
- AXI4 slave: the read side holds a read back from every bank a waiting write
  needs, which costs rate only (row 3-6 of `doc/design_review.rst`). The specification bounds
  ARREADY (always high while at most one read burst is open) but does not
  give it for every cycle.
- Back-to-back bursts run at one beat per cycle only when each INCR burst
  continues at the next address. A read and a write of 256 beats together move
  beats 8 to 255 in 278 and 308 cycles, within the two cycles a beat that the
  specification allows.
- The AXI and core order cases (`axi_core_words_4` to `_6`) take the STATUS
  read that closes each chunk of commands as the latest point at which a load
  reads the TCM, because a load can read it after it commits, so their bound
  for loads is loose by up to one chunk.
- A load or store group with all eight words in one bank waits for an empty
  bank queue and leaves its bank idle for a cycle, so it takes 12 cycles where
  about 10.7 would do. A load inside the word range of a waiting indexed store
  is held even when it shares no word with it, and the range is taken before a
  fault cuts the store's mask. At the top level `lsu_rates` bounds strided
  rates within one group period and 4 cycles, looser than the specification's
  rule, because the counter snapshots cannot time single groups. unit-lsu
  times every group of strided streams at the operand port (strides of 1, 2,
  3, 4, 8, 16 and 64 words and four random ones, loads and stores) and holds
  every span from the 32nd group to the specification's four cycles, with the
  issue credit honoured as nvp_issue does. Without the credit a stride-2
  store stream runs about 6 cycles ahead of its figure, because the store
  buffer fills as well.
- After a squash, QUIESCENT can rise up to eight cycles after the rest has
  landed, while squashed load words leave their bank queues.
- Around a reduction or a VMVS, nvp_perm leaves at least one idle write cycle
  between two permute instructions. A reduction's first group also waits
  until the drain is empty, which matters after a VMVS that took over from a
  writing instruction.
- nvp_issue gives each unit only the dispatch fields that unit reads today
  (`nvp_unit_view` in the package). A unit that starts reading another field
  reads 0, and only the tests would show it.
- After an ABORT, dispatch waits until STATUS.QUIESCENT and nvp_issue then
  starts afresh as at a resume, so the first command after an ABORT waits for
  older stores to land. Only `make formal` (the abort task and `make
  formal-sim`) would show a new instruction taking a squashed slot that still
  waits in a unit queue after an ABORT.
- The first two invariants of the requirements are proved for every depth only
  at two lanes, four registers, two groups and a window of four (`make
  formal-induction`, which takes about 13 minutes and is not part of CI).
  Nothing is proved at the shipped window of 16. There `make formal-sim` (part
  of `make formal`) only simulates the harness, 200,000 random cycles against
  the same invariants, as it does at the proofs' window of two slots. In the
  harness the first instruction after a resume is free apart from its resume
  context, so the proofs do not show that fetch resumes the instruction that
  trapped (the top-level trap cases do). The bounded `places` task stops at
  depth 10, one step short of the tag wrap, and the read task's last frame
  took over 400 s on a machine busy with two layouts, so `make formal` allows
  900 s a task.
- The top-level commit probe reads the committed instruction from a table
  that the testbench fills at each dispatch, so it sees the instruction as
  dispatched and not as held inside nvp_trap. The first tag after a reset is
  taken from the design, because the specification does not give it.
- `trap_fir` and `trap_fir_piled` compare the accumulators at every
  other trap point (65 of 130 and 68 of 135), because a comparison at every
  point made `trap_fir` about 2.5 times as long (2,798 s in a single run
  against 1,139 s within `make test-top`, both on an earlier tree, in
  `doc/test_plan.rst`, "Traps"). `trap_reset` compares them in the run after
  each reset, since a reset leaves them unknown.
- The same-cycle check of the top-level harness inverts the inputs of a cycle
  in four sets and replaces them with random values in a fifth, so a
  dependence on one rare input value can still go unseen there (`make elab`
  checks the paths of the elaborated design).
- nvp_perm and nvp_lsu build at two and four lanes for layout only. Those builds are
  linted, elaborated and synthesized, never simulated, and the specification
  covers the eight-lane build alone.
- The rotator accuracy bounds of the specification are an error budget from
  the arithmetic, not a proof. VLROT reaches 0.95 of its bound and VLN 0.85.
  The equalizer's worst-error bound (20,176 LSB) is loose against the 818 LSB
  seen.
- Two lines of nvp_fma_round (case items of `rounds_up`) are counted as never
  run by Verilator although unit-fma checks all four roundings against
  SoftFloat. The functional cover groups take the rounding mode and loop
  level from the commands the harness sends.
- The unit testbench of nvp_loop and its model have the same author. The
  top-level model was written from the specification alone.
- unit-perm and unit-lsu pass on seeds 1 to 400 and 0 to 400, run by hand
  with `+seed=N` (hexadecimal for unit-perm). The horizon waits of unit-perm
  and the dropped words and several-cause faults of unit-lsu come from
  directed phases, so that every seed reaches their minimums. Other seeds
  have not been run.
- Whether each sticky flag was read set, clear and set again after a clear
  is counted by the cover group `cg_flags` and does not fail a case, which
  fails only on a FLAGS mismatch with the model. Of seeds 1000 to 1235 of
  `mixed` and `random_all`, run by hand with `+test=NAME +seed=N` on a
  top-level binary built without coverage (`make COVERAGE_FLAGS=
  build/top/Vtb_top`), all 472 runs passed, and on 5 `mixed` and 14
  `random_all` seeds some flag was never read both set and clear. On the
  fixed seeds of `make test`, each of the eight `mixed` and `random_all`
  cases hits every bin of `cg_flags` on its own.
- The trap cases find a fault's detection from the clear reports of nvp_lsu,
  nvp_fma and nvp_perm and the dispatch handshake, and take the group count
  and resume element of each instruction from nvp_issue's dispatch record.
  They count VMVS as uncleared, as the specification's section "Uncleared
  instructions and the horizon" says. A detection still
  pending when an interrupt, halt or abort trap is taken is dropped without a
  check, and a clear report for a tag the testbench does not hold is ignored.
- CI took 51 minutes on commit 470ccfe (its stages 3,078 s, on eight cores, the first eight minutes beside a gate-level simulation), against the ten minutes it aims at.
