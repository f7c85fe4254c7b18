Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second time later from the same material.
Each row is a fault they showed with a concrete case, the fix now in the
design or the specification, and the test or run that covers it. A row whose
test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R1
     - High
     - LOOP 3 {A B C D} then LOOP 8 {E F G H}: fetch fills E and F over the buffer while the first loop is still in its last iteration, so a trap at B resumes into F
     - A LOOP that opens a new outermost body waits until every buffer-fetched instruction has committed. The committed loop state includes the fill position. A squash rewinds the FIFO fetch pointer
     - ``unit-loop`` (new outermost loop right after another, the same kernel twice); top-level directed programs ``loops_in_row_kernel_twice`` and ``kernel_twice`` without a trap; ``unit-trap_top`` (a load faulting in the last pass of LOOP 3 with LOOP 8 behind it, resumed into the first body); ``unit-loop`` (new outermost loop right after another, the same kernel twice); top-level directed programs ``loops_in_row_kernel_twice`` and ``kernel_twice`` without a trap; ``trap_r1`` (R1 program, a watchpoint on B in the third iteration, with and without result backpressure). ``trap_r1`` passes.
   * - R2
     - High
     - An enabled overflow at element 13 traps again on every resume
     - Resume suppresses a watchpoint or binary32 cause at the resumed element only, and only once it has trapped there (see 2-3)
     - ``unit-trap`` (random binary32 and watchpoint causes with resumes, each event trapping once, checked against the testbench's model). nvp_fma, which applies the suppression, is not built; ``trap_r5`` and ``trap_2_3`` stand in a watchpoint for the binary32 cause (the watchpoint traps once and the resumed element completes), and every trap of every ``trap_*`` case is checked against the model, which suppresses the cause only at the taken element. The binary32 form waits for nvp_fma. Both pass.
   * - R3
     - High
     - An interrupt picks element 24 of a load whose group 2 faults at element 18
     - The interrupt point is fixed only once the issued groups have cleared, a fault among them wins, never below the resume element. An element operand is read with the first group issued
     - ``unit-trap`` (directed: interrupt after group 2 of a load faulting at element 18 issued; random trap points against the model); ``trap_r3`` (a region fault at element 18 and an interrupt at every second cycle of a 60-cycle sweep; the model rejects a point above an unreported fault or below the resume element). ``trap_r3`` passes.
   * - R4
     - High
     - A stride-16 store sends 32 words to one bank and an interrupt waits 46 cycles
     - Entry does not wait for older work to land. STATUS.QUIESCENT shows when it has. The LSU gives issue credits for a queue behind its check stage, so an issued group clears without waiting for older stores
     - Assertion ``EntryBounded`` in every test; ``unit-trap_top`` (interrupt behind four 64-word stores to one bank); ``trap_r4`` (stride-16-word stores and loads on one bank under an interrupt sweep, entry latency measured to ``irq_o`` against 32 cycles, QUIESCENT waited for before the image check). ``trap_r4`` passes, worst entry 7 cycles.
   * - R5
     - High
     - A squashed load leaves its destination ready bits clear and waits on itself
     - Resume waits for QUIESCENT, sets every ready bit and empties the window
     - ``unit-trap`` (resume waits for quiescent); ``unit-trap_top`` (a load resumed after a fault completes and the store behind it runs); ``trap_r5`` (the watchpoint at element 40, alone and under an interrupt sweep; the MAC behind the load must complete). ``trap_r5`` passes.
   * - R6
     - High
     - The biquad budget left out the y readout and the state reloads
     - MAC forms that start from a register plus the product and write the rounded accumulator from the round stage (WB)
     - ``unit-mac`` (VMACR, VMSUR and WB); top-level case ``biquad`` with its MAC utilization
   * - R7
     - Medium
     - Clearing the MAC only at its last issued group costs one cycle per FIR tap
     - Instructions that cannot trap clear at dispatch
     - ``unit-issue`` (clearance at dispatch); FIR utilization in ``test-top``
   * - R8
     - Medium
     - A rotator that only meets 2^-24 gives a 1,024-point FFT 113 to 117 dB
     - Rotation by index must reach 2^-27 of the input magnitude
     - ``unit-cordic`` and ``unit-cordic_small``: every rotation within 2^-27 of the input magnitude plus 2^-31. ``rotator-accuracy``: the model's VROTK and VROTA stay within ``2^-27 |v| + 2^-31``, vectors of a few LSB included (worst 0.50 of the bound). ``fft-accuracy``: 150.9 to 151.2 dB at 1,024 points on three seeds, bit-exact to the model. ``rotator_modes``, ``rotator_small_vectors``, ``polar_db`` and the FFT cases pass bit-exact on nvp_cordic and nvp_perm
   * - R9
     - Medium
     - A binary32 stream beside a MAC stream needs five reads per cycle
     - Four group reads per cycle is a stated limit; the oldest is served first
     - ``unit-vrf`` (age order when requesters meet on a bank); top-level case ``fp_beside_mac``
   * - R10
     - Medium
     - A 4-word circular buffer with stride 1 wraps three elements twice in one group
     - The specification requires ``8*|stride| <= LENGTH`` and ``|post-modify| <= LENGTH``
     - ``unit-lsu`` (circular wrap inside one group); ``unit-loop`` (post-modify wrap at both ends)
   * - R11
     - Medium
     - 20 outstanding reductions and a host that waits for idle deadlock
     - The host keeps at most ID.SLOTS results outstanding; STATUS.RESULT_WAIT
     - ``unit-cmdq`` (result slots); the top-level host model keeps the rule
   * - R12
     - Low
     - The write rule blocked the lanes below the trap element
     - Those lanes count as cleared when the trap is taken
     - ``unit-trap_top`` (elements 16 to 19 of a load faulting at 20 land and are not loaded again); ``trap_r12`` (a store watchpoint at element 13; the TCM image is compared with the model once QUIESCENT is high, so lanes 8 to 12 must have landed). ``trap_r12`` passes.
   * - 2-1
     - High
     - A resumed binary32 MAC re-reads its scalar from v3[2] after its own group 0 overwrote it
     - The element operand is saved in the trap record once read and used again on resume
     - ``unit-trap`` (saved operand in the record and kept through a second trap of the same instruction). ``trap_2_1`` (Q31 VMACS and VMAC with SRC 2 reading v3[2] and writing v3, under an interrupt at every cycle of a 70-cycle sweep; TRAP_SCALAR and SCALAR_VALID are checked at every trap). A MAC is cleared at dispatch, so an interrupt can stop it only before it issues. ``trap_2_1_binary32`` is the binary32 form: two VFMAs with SRC 2 reading v3[2] and writing v3 overflow at elements 21 and 45 with TRAP_OVF set, so each resumes twice after its own lanes overwrote v3[2], alone and under the same sweep. ``trap_2_1`` passes. ``trap_2_1_binary32`` passes as well.
   * - 2-2
     - High
     - With VL 8, a horizon instruction that has issued all its groups gives an interrupt no trap point, so it waits for the loop to end
     - When the request is sampled, dispatch and group issue of uncleared instructions stop. A fully issued horizon instruction clears and the rule moves to the next
     - ``unit-trap`` (directed: two fully issued loads, the point moves to the next instruction; random points against the model). The binary32 case in the test plan waits for nvp_fma; ``trap_2_2`` (VL 8 loads and stores in a loop of 200 under dense interrupts, each entry timed against 32 cycles). The binary32 form is a planned case. ``trap_2_2`` passes, worst entry 7 cycles.
   * - 2-3
     - High
     - A watchpoint and an interrupt at the same element either lose or repeat the watchpoint
     - Taken flags for watchpoint and binary32 with the saved element, set when the cause traps, cleared when the element completes
     - ``unit-trap`` (directed: protection, then the watchpoint at the same element once, then an interrupt at that element keeping the flag; random); ``trap_2_3`` (a watchpoint on element 16 with an interrupt at every cycle of a 45-cycle sweep and the request held through half the resumes; WATCH_TAKEN is checked at every trap and the trap count must equal the model's). The binary32 form is a planned case. ``trap_2_3`` passes.
   * - 2-4
     - High
     - An undefined command inside a loop body is dropped, so the next command is pulled into the body and runs 100 times
     - A rejected command, a rejected LOOP too, is queued as a NOP that keeps its place
     - ``unit-cmdq`` (rejected command keeps its place); top-level directed programs ``loop_rejected_in_body`` and ``rejected_commands``
   * - 2-5
     - High
     - A full-scale FFT input clips at the first 45-degree rotation and limits SNR to 37 dB
     - The FFT halves the data once more before the first non-trivial rotation
     - ``fft-accuracy-model``: the FFT on the headroom block reaches 157.8 dB on the model. ``fft_1024_headroom`` runs it on the design and fails until nvp_perm is merged. It passed bit-exact in the scratch join


Rows R1 to R12 come from the first review and rows 2-1 to 2-5 from the second.
