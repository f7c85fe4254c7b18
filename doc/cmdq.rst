Command queue (nvp_cmdq)
========================

nvp_cmdq is the host side of the unit. It takes commands from the command
port, decodes them into ``nvp_uop_t`` and keeps them in a 16-entry command
FIFO until nvp_loop releases them at commit. It also holds the scalar result
FIFO with its port, the APB register file and the host interrupt. Decode is
combinational, so a command is written into the FIFO at the edge that ends
its transfer and can be fetched in the next cycle.

==================== ==========================================================
File                 Contents
==================== ==========================================================
nvp_cmdq.sv          Port readies and the four blocks below
nvp_cmdq_decode.sv   Field decode, resource flags, rejection and loop nesting
nvp_cmdq_fifo.sv     Command FIFO with tail, fetch and commit pointers
nvp_cmdq_result.sv   Result FIFO with allocate, push and read pointers
nvp_cmdq_regs.sv     APB completer, register map, interrupt and request pulses
==================== ==========================================================

Command FIFO
------------

A command is taken whenever the FIFO has a free entry and nvp_trap does not
hold the port. ``cmd_ready_o`` is the ready flop of nvp_cmdq_regs ANDed with
"not full" and with "not ``cmd_hold_i``". nvp_trap raises the hold during an
abort (see "Trap taking and resume", section "Abort"). The internal reset
clears the flop and it sets at the first edge after the reset ends, so the
first command is taken one edge later. The reset net itself reaches only flop
clears. The FIFO has three pointers:

========== ===================================================================
Pointer    Moves when
========== ===================================================================
tail       A command is taken
fetch      ``fetch_ready_i`` takes the entry shown on ``fetch_uop_o``, or
           ``squash_i`` sets it back to the commit pointer
commit     ``release_i`` frees the oldest entry
========== ===================================================================

Fetching does not free an entry, only a release does. A squash in the same
cycle as a release sets the fetch pointer to the entry after the released
one, because the released command has committed and must not run again. For
example, with slots 3 to 7 fetched and slot 3 released in the squash cycle,
fetch starts again at slot 4. ``fetch_slot_o`` is the FIFO slot of the entry
shown, which nvp_trap records for a trap.

An abort (``abort_i``, one cycle) sets the commit and fetch pointers to the
tail, which empties the FIFO. nvp_trap holds the port from the ABORT request
up to and including that cycle, so no command is taken in it.

Decode
------

Decode copies every field of the instruction word and both scalars into the
uop and sets the resource flags from the operand table of each unit. FMA,
rotator and permute functions are decoded from the package's function lists.
``vector`` is set for units 1 to 5.

A command that breaks a rule enters the FIFO as a NOP with ``rejected`` set.
We clear every other field of a rejected uop, so nvp_loop cannot take a
post-modify, a loop count or a result from it. One command sets one ERROR bit,
and IRQ_STATUS.ERROR is set with it.

=========== ====================================================================
ERROR bit   Rule (checked in this order)
=========== ====================================================================
UNDEFINED   UNIT 6 or 7, an unlisted FUNC, SRC 3, AMODE 3, SRC 2 on anything
            but a MAC or binary32 instruction with a b operand, LOOP IMM of 0
            or over 64, SETVL S0[6:0] of 0 or over 64, VROTK LOG2N of 0 or over
            12, VBFLY IMM over 5, a load or store with CIRC and AMODE 2, a
            fixed-point readout with F + SHIFT below 0
NESTING     A LOOP while three bodies are open
BODY        A nested LOOP whose body would end past entry 63 of the outermost
            body
OVERLAP     A nested LOOP whose body would end past the innermost open body
=========== ====================================================================

The readouts are VMUL, VRDACC and the MAC forms with WB set. SHIFT is signed
and F is 31 (Q31) or 15 (Q15), so a Q31 readout is rejected only at SHIFT -32
and a Q15 readout at SHIFT -16 and below. Decode works out F + SHIFT with
``nvp_readout_shift`` from the package, the same function that nvp_mac uses.
SHIFT is not checked on any other instruction, VMAC without WB included.

To check loops we keep, per level, the number of body entries still to come,
and the number of entries of the outermost body seen so far. Every taken
command, rejected or not, counts as one entry of each open body, so a rejected
command keeps its place. For example, in ``LOOP 3 {VADD, <undefined>, LOOP 1
{VSUB}}`` the inner LOOP is the third and last entry of the outer body, so its
body would end one entry past it and the inner LOOP is rejected with OVERLAP.
The two rejected commands still take their entries, so VSUB runs once as a
plain instruction after the loop. A LOOP with a count of 0 has a body like any
other, since decode never sees the counts at run time.

``abort_i`` clears these counts at the same edge that empties the FIFO,
because the rest of a body whose first entries were discarded never arrives.
A command taken in the next cycle is therefore decoded as outside every loop.
For example, when an abort follows a LOOP 6 and the first entry of its body,
the next LOOP 6 opens a new outermost body and is not rejected with OVERLAP.

Scalar results
--------------

The result FIFO has eight slots and three pointers. ``result_alloc_i`` takes a
slot at dispatch, ``result_push_i`` fills the oldest allocated slot at commit,
and a transfer on the result port frees it. ``result_slot_free_o`` is high
while fewer than eight slots are taken, counting slots that hold a value the
host has not read. ``res_valid_o`` and ``res_data_o`` stay unchanged until the
host takes the value.

A squash sets the allocate pointer back to the push pointer (after a push in
the same cycle), because every allocated slot without a value belongs to a
squashed instruction that will dispatch again. An allocation in the squash
cycle is dropped for the same reason.

Registers
---------

Every APB access completes in its access phase. ``pready_o`` is the ready flop
that also gates ``cmd_ready_o`` (see "Command FIFO"). It is not gated with
PSEL, because PREADY only counts in an access phase. A write counts only when ``pready_o`` is high,
so an access phase that waits through the end of reset writes once. A write with any strobe low is refused with PSLVERR, and so
is a write to MODE, FLAGS or a listed PROTn or WATCHn word while the unit runs
(BUSY and neither halted nor trapped). A refused write changes nothing.
The byte offset bits of ``paddr_i`` are ignored.

CTRL writes and MODE writes leave as one-cycle pulses in the cycle after the
access (``halt_req_o``, ``resume_req_o``, ``abort_req_o``, ``mode_wr_valid_o``
with ``mode_wr_o``). MODE reads return ``mode_i``, so a MODE write shows up on
a read only once nvp_loop has applied it.

When a sticky bit of ERROR, FLAGS or IRQ_STATUS is set in the same cycle as a
write-one-to-clear of it, the bit stays set, so no event is lost. IRQ_STATUS.IDLE
is set on a rising edge of STATUS.IDLE. The unit leaves reset idle, and the
edge detector starts from "idle" so that leaving reset raises no interrupt.
``irq_o`` is the OR of IRQ_STATUS AND IRQ_EN.

Two details are easy to miss in the register map:

- FILL is at 0x064 and not at 0x058, the word after LOOP1, because LOOP2
  takes 0x058 to 0x060. ``sw/nvp_regs.h`` gives the same offsets, and the
  top-level harness takes its register addresses and bits from that header.
- STATUS.QUIESCENT follows ``quiescent_i`` while the command FIFO is empty or
  the unit is halted or trapped, and is low otherwise. Queued commands hold it low only while they can still run,
  because after a trap the FIFO keeps the squashed commands for resume, and
  the host still has to see the committed work land.

Verification
------------

``make unit-cmdq`` runs ``tb_cmdq`` against a model written from the
specification (``cmdq_model_pkg.sv``). The model decodes every command by
itself, follows loop nesting as a list of open body ends, and tracks the FIFO,
the result slots and every register. Every cycle the testbench compares all
outputs with it. Random stimulus comes from a fixed-seed generator, and
``+seed=N`` on the simulator command line picks another seed. Besides the
fixed seed, 66 other seeds were run by hand on an earlier tree and passed.

================================ ==============================================
Phase                            Contents
================================ ==============================================
Registers                        ID, unlisted and read-only offsets, IRQ_EN,
                                 strobe refusals, writes refused while running
                                 and allowed while halted or trapped, PROTn and
                                 WATCHn, FLAGS and ERROR W1C, every interrupt
                                 source, committed-state views
Set and clear                    A sticky set and its W1C in the same cycle
Decode, directed                 Flags of 34 instructions, written by hand
Rejections                       Every UNDEFINED rule, NESTING, BODY and
                                 OVERLAP, sticky accumulation. The readout
                                 shift at both sides of its limit in both
                                 formats for VMUL, VRDACC and WB forms, and
                                 SHIFT -32 on VMAC without WB, VADD, VSHR, a
                                 binary32 instruction and a load
Rejected entry in a body         The LOOP 3 example above, entry by entry
Abort                            Bodies left open by an abort (one entry of
                                 LOOP 6, taken in the cycle of the ABORT
                                 write, 60 entries of LOOP 64, three open
                                 levels), each followed in the first cycle
                                 after the abort by a LOOP that must open an
                                 outermost body
FIFO, directed                   Full FIFO, fetch without release, squash,
                                 squash with release
Results, directed                Eight slots taken, backpressure, squash
Reset edges                      An APB read and a command held through
                                 reset, both complete at edge 4 and not at
                                 edge 3, and a CTRL write and an IRQ_EN write
                                 whose access phase starts before edge 3
                                 each land once, at edge 4
Decode sweep                     All UNIT, FUNC, SRC, AMODE, WB and CIRC
                                 values (16,384 commands), SHIFT at -32, -31,
                                 -16, -15, 0 or 31 in half of them
Random                           Three runs of 20,000 cycles with different
                                 fetch, release, squash and host rates, with 14
                                 resets asserted in mid-cycle
================================ ==============================================

The test fails if the sweep has fewer than 20 readouts rejected for their shift
or fewer than 20 accepted readouts with a negative SHIFT, or if a random run
never reaches one of these: each ERROR kind, a full FIFO, squash with release,
squash of several fetched entries, result backpressure, all result slots taken,
both kinds of refused write, an IDLE interrupt, or the planned number of
resets. Sixteen one-line faults were applied by hand to copies of the RTL
of an earlier tree (decode flags and loop limits, pointer updates, refusal and
set-over-clear rules, reset values), and the test caught each of them. That
run is not part of CI. A copy of decode without the readout shift rule, a
deliberate fault run on an earlier tree (recorded at commit 1ad1169), failed
in the rejection phase.

The reset edges are counted as in the interface specification ("Reset"),
where the testbench's release of ``rst_ni`` stands for edge 2.
