Design review
=============

The plan was reviewed against the requirements before design work, and a
second time later from the same material. Each row is a fault shown with a
concrete case, the fix in the design or the specification, and the tests
that cover it. Unit tests are named ``unit-<folder>`` after their folder in
``dv/unit``, and the other names are top-level cases or ``make`` targets. The
README gives the result of the last full ``make test`` run under "Measured
results".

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
     - ``unit-loop`` (a new outermost loop right after another, the same kernel twice); ``loops_in_row_kernel_twice`` and ``kernel_twice`` without a trap; ``unit-trap_top`` (a load faulting in the last pass of LOOP 3 with LOOP 8 behind it); ``trap_r1`` (a watchpoint on B in the third iteration, with and without result backpressure)
   * - R2
     - High
     - An enabled overflow at element 13 traps again on every resume
     - Resume suppresses a watchpoint or binary32 cause at the resumed element only, and only once it has trapped there (see 2-3)
     - ``unit-trap`` (random binary32 and watchpoint causes with resumes, each trapping once); ``unit-fma`` (resume with the element suppressed); ``fp_trap_overflow`` (the overflow at element 13 traps once); ``trap_r5`` and ``trap_2_3`` (the watchpoint form)
   * - R3
     - High
     - An interrupt picks element 24 of a load whose group 2 faults at element 18
     - The interrupt point is fixed only once the issued groups have cleared, a fault among them wins, never below the resume element. An element operand is read with the first group issued
     - ``unit-trap`` (an interrupt after group 2 of that load has issued, random trap points); ``trap_r3`` (the region fault at element 18 under an interrupt at every second cycle of a 60-cycle sweep)
   * - R4
     - High
     - A stride-16 store sends 32 words to one bank and an interrupt waits 46 cycles
     - Entry does not wait for older work to land. STATUS.QUIESCENT shows when it has. The LSU gives issue credits for a queue behind its check stage, so an issued group clears without waiting for older stores
     - Assertion ``EntryBounded`` in every test; ``unit-trap_top`` (an interrupt behind four 64-word stores to one bank); ``trap_r4`` (one-bank strides under an interrupt sweep, each entry within 32 cycles, worst 7)
   * - R5
     - High
     - A squashed load leaves its destination ready bits clear and waits on itself
     - Resume waits for QUIESCENT, sets every ready bit and empties the window
     - ``unit-trap`` (resume waits for QUIESCENT); ``unit-issue`` (a resume empties the window and sets every ready bit, so the MAC behind a squashed load issues); ``unit-trap_top`` (a resumed load completes and the store behind it runs); ``trap_r5`` (a watchpoint at element 40 with a MAC behind the load, alone and under an interrupt sweep)
   * - R6
     - High
     - The biquad budget left out the y readout and the state reloads
     - MAC forms that start from a register plus the product and write the rounded accumulator from the round stage (WB)
     - ``unit-mac`` (VMACR, VMSUR and WB); ``biquad`` (MAC utilization at least 85%) and ``biquad_axi`` (the same from COUNT1 / COUNT0 under AXI writes)
   * - R7
     - Medium
     - Clearing the MAC only at its last issued group costs one cycle per FIR tap
     - Instructions that cannot trap clear at dispatch
     - ``unit-issue`` (clearance at dispatch); ``fir`` (MAC utilization at least 90%) and ``fir_axi`` (the same from COUNT1 / COUNT0 under AXI writes)
   * - R8
     - Medium
     - A rotator that only meets 2^-24 gives a 1,024-point FFT 113 to 117 dB
     - Rotation by index must reach 2^-27 of the input magnitude
     - ``unit-cordic`` (every rotation within ``2^-27 |v| + 2^-31``); ``unit-cordic_small`` (the same rule at 12 bits, within ``2^-7 |v|`` plus one unit of 2^-11); ``rotator-accuracy`` (the model held to the same bound, vectors of a few LSB included); ``rotator_modes``, ``rotator_small_vectors`` and ``fft_1024_1`` to ``_3`` bit-exact to the model; ``fft-accuracy`` against the 120 dB target
   * - R9
     - Medium
     - A binary32 stream beside a MAC stream needs five reads per cycle
     - Four group reads per cycle is a stated limit, and the oldest request is served first
     - ``unit-vrf`` (age order when requesters meet on a bank); ``fp_beside_mac`` (results only, the read rate is not measured)
   * - R10
     - Medium
     - A 4-word circular buffer with stride 1 wraps three elements twice in one group
     - The specification requires ``8*|stride| <= LENGTH`` and ``|post-modify| <= LENGTH``
     - ``unit-lsu`` (circular wrap inside one group); ``unit-loop`` (post-modify wrap at both ends)
   * - R11
     - Medium
     - 20 outstanding reductions and a host that waits for idle deadlock
     - The host keeps at most ID.SLOTS results outstanding, and STATUS.RESULT_WAIT shows when dispatch waits for a slot
     - ``unit-cmdq`` (result slots); every top-level case, whose host model keeps the rule and checks it
   * - R12
     - Low
     - The write rule blocked the lanes below the trap element
     - Those lanes count as cleared when the trap is taken
     - ``unit-trap_top`` (elements 16 to 19 of a load faulting at 20 land before the trap, which the copy after the resume shows); ``trap_r12`` (a store watchpoint at element 13, with lanes 8 to 12 checked in the TCM image)
   * - 2-1
     - High
     - A resumed binary32 MAC re-reads its scalar from v3[2] after its own group 0 overwrote it
     - The element operand is saved in the trap record once read and used again on resume
     - ``unit-trap`` (the saved operand kept through a second trap of the same instruction); ``trap_2_1`` (the Q31 form, which an interrupt can stop only before it issues); ``trap_2_1_binary32`` (two VFMAs that overflow at elements 21 and 45, each resumed twice after its own lanes overwrote v3[2])
   * - 2-2
     - High
     - With VL 8, a horizon instruction that has issued all its groups gives an interrupt no trap point, so it waits for the loop to end
     - When the request is sampled, dispatch and group issue of uncleared instructions stop. A fully issued horizon instruction clears and the rule moves to the next
     - ``unit-trap`` (two fully issued loads, random points); ``trap_2_2`` (VL 8 loads and stores in a loop of 200 under dense interrupts, each entry within 32 cycles, worst 7); ``trap_fp_full_horizon`` (the binary32 form)
   * - 2-3
     - High
     - A watchpoint and an interrupt at the same element either lose or repeat the watchpoint
     - Taken flags for watchpoint and binary32 with the saved element, set when the cause traps, cleared when the element completes
     - ``unit-trap`` (protection, then the watchpoint once, then an interrupt at that element keeping the flag); ``trap_2_3`` (a watchpoint on element 16 under an interrupt at every cycle of a 45-cycle sweep); ``trap_fp_overflow_group`` (the binary32 form)
   * - 2-4
     - High
     - An undefined command inside a loop body is dropped, so the next command is pulled into the body and runs 100 times
     - A rejected command, a rejected LOOP too, is queued as a NOP that keeps its place
     - ``unit-cmdq`` (a rejected command keeps its place); ``loop_rejected_in_body`` and ``rejected_commands``
   * - 2-5
     - High
     - A full-scale FFT input clips at the first 45-degree rotation and limits SNR to 37 dB
     - The FFT halves the data once more before the first non-trivial rotation
     - ``fft_1024_headroom`` (bit-exact to the model); ``fft-accuracy-model`` and ``fft-accuracy`` (the SNR of the headroom block is given in "Test plan", section "Rotator, permute and FFT tests")

   * - 3-1
     - Medium
     - AWVALID and ARVALID reached AWREADY and ARREADY through gates alone, because the specification made each ready high only in a cycle in which its valid was high. The AXI4 protocol lets a slave's ready wait for valid, so the port kept the protocol. The fault is the path from an input port to an output port, which spends the input's and the output's budget of "Port timing" in one cycle, while an integrator who places a 64 MHz slave across a chip expects ready from a flop
     - AWREADY, ARREADY and WREADY each come from a flop. AWREADY and ARREADY load the next value of ``!next_valid_q``, so ``next_q`` is the skid register of the address channels. WREADY loads the data handshake rule applied to the state after the edge and needs no skid register. The specification gives the ready rules for every cycle, whatever the valid, and the first edge at which a W beat can be taken. Every handshake of ``unit-tcm`` before its reset case falls in the same cycle as on an earlier tree without the ready flops
     - ``make elab`` (no AXI4 input of nvp_top reaches an AXI4 output through gates); ``unit-tcm`` (the ready rules in every cycle with the valid high or low, the assertion ``WReadyAhead`` and the rates of "TCM and AXI slave")
   * - 3-2
     - Medium
     - A reset of the unit alone while a W beat waits strands the master, which must keep the beat. After the reset the held beat becomes the first beat of the next burst
     - The specification allows a reset of the unit alone only while the AXI port is idle, and asks for the DMA master to be reset with the unit in mid-traffic
     - ``axi_reset`` (its master drops its bursts as a master reset with the unit would); ``axi_reset_idle`` (six resets of the unit alone at an idle port, the bytes written before each read back unchanged after it)
   * - 3-3
     - Low
     - An INCR write of two 8-byte beats at 0xFFFFFFF8 wraps its address to 0x0, so the second beat writes TCM bytes 0 to 7 although such a burst crosses a 4 KiB page
     - The address generator sets a flop at a carry out of bit 31 in an INCR burst, and every beat from the carry to the end of the burst is refused (no write, RDATA 0, SLVERR). The rule is in the "Errors" paragraph of the specification's "AXI4 slave" section
     - ``unit-tcm`` (writes and reads of two 8-byte and four 4-byte beats at 0xFFFFFFF8, sixteen 1-byte beats at 0xFFFFFFFA and 256 8-byte beats at 0xFFFFFC00, then a read of the bottom 1 KiB of the TCM, and random INCR bursts across 0xFFFFFFFF among the refused bursts)
   * - 3-4
     - Low
     - The assertion that a B waits for its burst's entries restates the expression that drives BVALID, so it cannot fail
     - ``BAfterItsEntries`` counts ring entries in at the tail and out at the slot on simulation-only counters, records the count in at each WLAST handshake and allows a B only once the count out has reached the record of its burst. In one run on a copy of the RTL outside the tree, with a deliberate test bug that entered each burst into the response queue with one entry fewer ahead of it so that its B came one entry early, ``BAfterItsEntries`` fired in ``unit-tcm`` at simulation time 14,885, about 1,490 cycles in, during the first fill of the TCM. An earlier form of the assertion let the same bug pass ``unit-tcm``
     - ``unit-tcm`` (the assertion holds in every cycle)
   * - 3-5
     - Low
     - The AWREADY rule did not say whether a WLAST in the same cycle counts, and "exactly" clashed with reset, where every ready is low
     - The handshake rules count bursts at the start of a cycle, after the handshakes of the edge that begins it, and the ready rules hold apart from reset, whose edges the specification's "Reset" section gives
     - ``unit-tcm`` (the AWREADY rule in every cycle, and no ready in the cycle after the edge at which the reset ends)
   * - 3-6
     - Low
     - The unit notes say a read entry may use any bank the write side does not, but the RTL holds a read back from every bank a waiting write entry needs, used this slot or not. This costs rate only
     - The unit notes say what the RTL does, for both sides. The gate was not narrowed. Rate only, listed in the README's known issues
     - ``axi_rates`` (a read and a write burst of 256 beats together on the same banks, each within two cycles a beat). The rate lost to the gate itself is not measured apart
   * - 3-7
     - Low
     - The synchronized reset fed gates besides flop clears: the ready outputs and the bank enables of the AXI slot were ANDed with ``rst_ni``. "Port timing" times that net only to the asynchronous clears, so its paths through the gates to the ports and the macro enables went untimed
     - The ready flops and the plan's enable flops, which the reset clears, keep the ports and the bank enables low in reset. The reset net of nvp_tcm reaches flop clears only. AWREADY and ARREADY set at the first edge after the reset ends, and the first AW and AR handshakes complete at the edge after that, as the specification's "Reset" section gives
     - ``unit-tcm`` (no handshake at the first edge after the reset ends, AW and AR at the second, W at the third; assertions ``NoReadyInReset`` and ``NoBankInReset``)
   * - 4-1
     - Medium
     - A stride-16 load stream runs at 12 cycles per group and a stride-2 stream at 4 cycles per 3 groups, but the specification gave no rate for groups with several words in one bank, so neither could be told from a fault
     - The specification states the entry, room, service and return-port rules and the resulting cycles per group for strides of 1, 2, 3, 4, 8, 16 and 64 words and for evenly spread indices (see "Load and store rates")
     - ``lsu_rates`` (strides of 1, 2, 3, 4, 8, 16 and 64 words, random and crowded indices, loads and stores, each against the figure)
   * - 4-2
     - Medium
     - A load that shares no word with an older indexed store, but lies inside the store's word range, waits until the store drains, and the specification did not say so
     - The specification states which loads wait, until when, and that younger groups wait behind them (see "Loads behind waiting stores")
     - ``lsu_store_hold`` (the hold of an overlapping load, of a load inside the range only, and of a load outside it against a run without the store)
   * - 4-3
     - Low
     - ``cmd_ready_o`` was the synchronized reset ANDed with "not full" and ``pready_o`` the reset ANDed with PSEL, so the reset net fed gates to the ports, and the first command and APB access completed at edge 3 of the count in the specification's "Reset" section, one edge early
     - Both readies come from one flop in nvp_cmdq_regs that the reset clears and that sets at edge 3. ``cmd_ready_o`` also needs a free FIFO entry and no trap hold. A write counts only while PREADY is high. ``make elab`` fails when the synchronized reset reaches anything but asynchronous flop pins, or when an output follows an input in the same cycle beyond the table under "Port timing"
     - ``unit-cmdq`` (a command, an APB read and two writes held through reset complete at edge 4 and not at edge 3, each write once); ``reset_first`` (the first command at edge 4); ``make elab``

   * - 5-1
     - Medium
     - A Q2.30 equalizer coefficient times a Q31 sample lands in the accumulator at half the weight of a Q31 product. The readout could only shift right, so the equalizer kernel took every product twice
     - SHIFT is signed, -32 to 31, and a readout shifts right by n = F + SHIFT, from 0 to 62 in Q31 and 0 to 46 in Q15. The Q2.30 product reads out with SHIFT -1. A readout with n below 0 is an undefined encoding, and decode rejects it
     - ``unit-mac`` (every legal SHIFT of both formats on VMUL, VRDACC and WB readouts under every rounding mode with saturation on and off, n = 0 and the largest n); ``unit-cmdq`` (Q31 SHIFT -31 and Q15 SHIFT -15 accepted, -32 and -16 rejected, SHIFT -32 accepted on VADD and on VMAC without WB); ``biquad_eq``, ``biquad_eq_axi`` and ``biquad-eq-accuracy``, in which the Q2.30 sections read out with SHIFT -1 and the Q3.29 high shelf with SHIFT -2; ``readout_shift_q31``, ``readout_shift_q15`` and ``readout_shift_rejected``

   * - 6-1
     - Medium
     - SETVL 64, VREDMAX v15, v29, VMVS v6 element 2, NOPs, with an interrupt detected once the VMVS has issued a group but before the permute unit reads its element. The interrupt rule waited for the VMVS's issued groups, which clear only after the reduction ahead of it, and entry took 33 cycles. The specification also listed only loads, stores and binary32 instructions as uncleared, so it did not say that a VMVS holds the horizon or where an entry stops at it
     - An entry fixes the trap point at a VMVS horizon at once, at element 0 or the resume element, and nvp_trap ignores the clears of VMVS slots from the first entry cycle until the squash, so the VMVS cannot commit past the point. The specification names a VMVS as uncleared until its element is read, and the interrupt rule's first step puts the point at it whatever it has issued
     - ``unit-trap`` (interrupt, halt and abort swept over 40 start cycles with the VMVS clear held 24 cycles behind a reduction); ``unit-trap_top`` (the program above, the request in cycles 0 to 39, each entry checked against 32 cycles); ``trap_vmvs_after_reduction`` and ``trap_vmvs_after_reduction_loop`` (interrupt, halt and ABORT swept over 37 cycles each, every entry held to 32 cycles); assertions ``EntryBounded`` and ``PointNeverCommits``
   * - 6-2
     - Medium
     - MODE.TRAP_OVF set, VFADD v10, v2, v6, VLD v2 with a stride of 16 bytes, VFADD v2, v3, v1, VROTA v7, v9, v3, VFADD v6, v11, v1, VFADD v2, v11, v4 and 16 NOPs, with an interrupt 63 cycles after the first command. The older rotator took the bank of the binary32 write head every other cycle, the binary32 groups behind it waited unchecked, and entry took 33 cycles
     - The write arbiter serves the binary32 port first and the others by age. The specification says so under "Concurrency"
     - ``unit-vrf`` (binary32 writes every cycle beside older rotator writes one bank ahead, all 64 granted, and the assertion ``FmaNeverWaits``); ``trap_binary32_write_stall`` (the program above with one interrupt, halt or ABORT at every cycle from 1 to 100 after the first command, 33-cycle entries before the fix); ``trap_entry_fp_*`` (binary32 horizons held behind other binary32 and rotator work)
   * - 6-3
     - Low
     - A younger stream of VL-8 binary32 instructions into registers that share one bank delays an older MAC write-back into that bank, and nothing stated how long
     - None in the design. The specification states that a younger binary32 stream can slow an older stream's write-back. The longest delay is not measured (known issues in the README)
     - Not covered by a test

Rows R1 to R12 come from the first review, rows 2-1 to 2-5 from the second, and
rows 3-1 to 3-6 from the review of the AXI4 slave that accepts addresses ahead
of its data. Row 3-7 came up when the slave's ready outputs were moved to
flops. Rows 4-1 and 4-2 record gaps found when the specification was read
against nvp_lsu, and row 4-3 came up when the reset was taken out of the
command and APB readies. Row 5-1 records a change of the specification rather
than a review finding. Rows 6-1 and 6-2 came up as trap entries of 33 cycles in
tests, and rows 6-1 to 6-3 were then checked by a review of the two fixes
from the documents alone.
