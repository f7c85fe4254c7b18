Nyssa-VPU interface specification
==================================

Nyssa-VPU is an eight-lane vector DSP that sits beside a host core. The host
pushes 64-bit instructions with two 32-bit scalars into the command port, and
the unit runs them in program order against 32 vector registers of 64 elements
and 128 KiB of tightly coupled memory (TCM). A DMA engine reaches the TCM
through a 64-bit AXI4 slave. Control, status, trap state and counters sit on
APB. This document is what a user, a verification engineer or the reference
model needs. How the units do it is in "Nyssa-VPU architecture".

Ports of nvp_top
----------------

Every port is synchronous to ``clk_i`` except ``rst_ni``. Widths are in bits.

Clock and reset

=============== ===== ====== ====================================================
Port            Dir   Width  Meaning
=============== ===== ====== ====================================================
``clk_i``       in    1      The single 64 MHz clock
``rst_ni``      in    1      Asynchronous active-low reset, released through a
                             two-stage synchronizer
=============== ===== ====== ====================================================

Command port. A transfer takes place in a cycle in which both ``cmd_valid_i``
and ``cmd_ready_o`` are high.

==================== ===== ====== ===============================================
Port                 Dir   Width  Meaning
==================== ===== ====== ===============================================
``cmd_valid_i``      in    1      A command is offered
``cmd_ready_o``      out   1      The command FIFO can take it
``cmd_instr_i``      in    64     Instruction word
``cmd_scalar0_i``    in    32     First scalar (S0)
``cmd_scalar1_i``    in    32     Second scalar (S1)
==================== ===== ====== ===============================================

Scalar result port. Results come out in program order.

==================== ===== ====== ===============================================
Port                 Dir   Width  Meaning
==================== ===== ====== ===============================================
``res_valid_o``      out   1      A result is offered
``res_ready_i``      in    1      The host takes it
``res_data_o``       out   32     Result value
==================== ===== ====== ===============================================

APB (AMBA APB4 completer, 12-bit byte address, 32-bit data, no wait states
beyond the access phase).

==================== ===== ====== ===============================================
Port                 Dir   Width  Meaning
==================== ===== ====== ===============================================
``psel_i``           in    1      Select
``penable_i``        in    1      Access phase
``pwrite_i``         in    1      Write
``paddr_i``          in    12     Byte address, word aligned
``pwdata_i``         in    32     Write data
``pstrb_i``          in    4      Byte strobes (a write with any strobe low is
                                  refused with PSLVERR)
``pprot_i``          in    3      Ignored
``prdata_o``         out   32     Read data
``pready_o``         out   1      Ready, low during reset
``pslverr_o``        out   1      Error response
==================== ===== ====== ===============================================

AXI4 slave (AXI4 subordinate, 64-bit data, 32-bit byte address, 4-bit ID).
Its behaviour is described under "AXI4 slave" below.

==================== ===== ====== ===============================================
Port                 Dir   Width  Meaning
==================== ===== ====== ===============================================
``s_axi_awid_i``     in    4      Write address ID
``s_axi_awaddr_i``   in    32     Write byte address
``s_axi_awlen_i``    in    8      Burst length minus one
``s_axi_awsize_i``   in    3      Bytes per beat, log2 (0 to 3)
``s_axi_awburst_i``  in    2      FIXED, INCR or WRAP
``s_axi_awlock_i``   in    1      Ignored (exclusive served as normal)
``s_axi_awcache_i``  in    4      Ignored
``s_axi_awprot_i``   in    3      Ignored
``s_axi_awqos_i``    in    4      Ignored
``s_axi_awvalid_i``  in    1      Write address valid
``s_axi_awready_o``  out   1      Write address ready
``s_axi_wdata_i``    in    64     Write data
``s_axi_wstrb_i``    in    8      Write byte strobes
``s_axi_wlast_i``    in    1      Last beat of the burst (checked, not used)
``s_axi_wvalid_i``   in    1      Write data valid
``s_axi_wready_o``   out   1      Write data ready
``s_axi_bid_o``      out   4      Write response ID
``s_axi_bresp_o``    out   2      OKAY or SLVERR
``s_axi_bvalid_o``   out   1      Write response valid
``s_axi_bready_i``   in    1      Write response ready
``s_axi_arid_i``     in    4      Read address ID
``s_axi_araddr_i``   in    32     Read byte address
``s_axi_arlen_i``    in    8      Burst length minus one
``s_axi_arsize_i``   in    3      Bytes per beat, log2 (0 to 3)
``s_axi_arburst_i``  in    2      FIXED, INCR or WRAP
``s_axi_arlock_i``   in    1      Ignored (exclusive served as normal)
``s_axi_arcache_i``  in    4      Ignored
``s_axi_arprot_i``   in    3      Ignored
``s_axi_arqos_i``    in    4      Ignored
``s_axi_arvalid_i``  in    1      Read address valid
``s_axi_arready_o``  out   1      Read address ready
``s_axi_rid_o``      out   4      Read data ID
``s_axi_rdata_o``    out   64     Read data
``s_axi_rresp_o``    out   2      OKAY or SLVERR
``s_axi_rlast_o``    out   1      Last beat of the burst
``s_axi_rvalid_o``   out   1      Read data valid
``s_axi_rready_i``   in    1      Read data ready
==================== ===== ====== ===============================================

Host interrupts

==================== ===== ====== ===============================================
Port                 Dir   Width  Meaning
==================== ===== ====== ===============================================
``irq_o``            out   1      Level interrupt to the host: IRQ_STATUS and
                                  IRQ_EN have a common bit set
``irq_req_i``        in    1      Host interrupt request, a level sampled every
                                  cycle
==================== ===== ====== ===============================================

Port timing
~~~~~~~~~~~

The unit is timed for one 64 MHz clock (15.625 ns period) at the slow corner
of IHP SG13G2 (1.08 V, 125 C) and held against hold violations at the fast
corner (1.32 V, -40 C). The logic around it must meet the budgets below on
every synchronous port, and the layouts are timed against exactly these
figures. Every budget counts from the clock edge as it arrives at the unit's
own flops, so the integrator balances the unit's clock tree with the tree of
the logic around it. A clock edge that reaches the unit late by its insertion
delay is therefore not charged to the unit's port paths.

================================= ===========================================
Budget                            Value
================================= ===========================================
Input valid after the clock edge  at most 3.906 ns (a quarter of the period)
Input held after the clock edge   at least 0.2 ns
Output needed before the next     at most 3.906 ns before it, so the unit's
edge by the receiving flops       outputs settle within 11.719 ns
Output held after the clock edge  at least 0.2 ns
Clock uncertainty                 0.3 ns for setup, 0.1 ns for hold
Input drive                       as an sg13g2_buf_4
Output load                       10 fF
================================= ===========================================

``rst_ni`` is asynchronous and has no timing budget at the ports. Inside the
unit the release of the synchronized reset is timed to every flop's
asynchronous clear, and its assertion is not timed.

Most outputs, every ready and valid output included, are driven by flops. The
outputs in the table below also depend on inputs of the same cycle through
gates alone. Such a path has the rest of the period between the two budgets
above: an input that is valid 3.906 ns after the edge must have reached the
output 11.719 ns after it.

============== ====================================================================
Output         Inputs of the same cycle
============== ====================================================================
``prdata_o``   ``psel_i``, ``pwrite_i``, ``paddr_i``
``pslverr_o``  ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pstrb_i``,
               ``pwdata_i``
============== ====================================================================

PRDATA is selected by PADDR while PSEL is high and PWRITE low, and PSLVERR
refuses a write in its access phase by address, strobes and, for MODE, the
VL field of PWDATA. ``make elab`` checks this table on the elaborated design
with Yosys selections (``syn/elab.ys``) that follow each output's input cone
through gates up to the flops and SRAM macros. It fails when another output
has a top-level input in its cone, or when the inputs in the cone of
``prdata_o`` or ``pslverr_o`` differ from the table.

Architectural state
-------------------

=========================== ====================================================
State                       Contents
=========================== ====================================================
v0 to v31                   64 elements of 32 bits each. An element holds a Q31
                            value, a binary32 value or a pair of Q15 values
                            (low half element ``2i``, high half ``2i+1``)
Element group               Group g of a register holds elements 8g to 8g+7,
                            element 8g+l in lane l
VL                          Vector length, 1 to 64. A vector instruction works
                            on ceil(VL/8) groups. Elements at VL and above are
                            neither read for any effect nor written
Accumulators                Eight 80-bit entries per lane. Entry (a+g) mod 8 of
                            lane l holds element 8g+l of accumulator vector a,
                            so accumulator vectors overlap unless VL is 8
a0 to a7                    Address registers: ADDR, BASE and LENGTH, 32 bits
                            each
Loop state                  Three levels: start, last entry, remaining count,
                            active flag
Modes                       VL, fixed-point rounding and saturation, binary32
                            rounding, flush-to-zero, overflow and invalid trap
                            enables
Sticky flags                binary32 invalid, overflow, underflow, inexact;
                            fixed-point saturation
TCM                         128 KiB, byte addressed, 32-bit words,
                            little-endian (byte 4w+j is bits 8j+7 to 8j of
                            word w)
=========================== ====================================================

Reset values: VL 64, rounding half-even, saturation on, binary32 round to
nearest even, flush-to-zero off, traps disabled, all address registers zero,
no loop active (every LOOPn field 0), FILL 0, flags clear, protection
regions and watchpoints disabled and zero, neither trapped nor halted, and the
trap record (TRAP_CAUSE, TRAP_POS, TRAP_SCALAR) 0. Vector registers,
accumulators, the loop buffer and the TCM are not reset. They hold unknown
values from power-up until written, and a reset changes no TCM word except
those that the accesses it abandons were writing.

Instruction encoding
--------------------

Every command carries a 64-bit instruction word and two scalars, S0 and S1.
The fields below are common to all instructions. A field that an instruction
does not use is ignored.

========= ========= ============================================================
Bits      Field     Meaning
========= ========= ============================================================
63:61     UNIT      0 control, 1 fixed-point (MAC), 2 binary32 (FMA), 3 rotator,
                    4 permute, 5 load and store, 6 and 7 undefined
60:56     FUNC      Operation within the unit
55:51     VD        Destination register
50:46     VS1       First source register (store data for a store)
45:41     VS2       Second source register (index vector of an indexed access)
40:36     VS3       Third source register
35:33     AR        Address register
32:30     ACC       Accumulator vector
29:28     SRC       Second operand: 0 vector VS2, 1 scalar S0, 2 one element of
                    a register chosen by AR (below), 3 undefined
27        RND_EN    1: use RND instead of the mode register
26:25     RND       Fixed-point rounding, or binary32 rounding for UNIT 2
24        SAT_EN    1: use SAT instead of the mode register
23        SAT       1 saturate, 0 wrap
22        POSTMOD   1: add S1 to AR.ADDR after this instruction's own use of it
                    (SETA, GETA, loads and stores, and MAC or binary32
                    instructions with SRC 2)
21        WB        MAC: also write the rounded accumulator to VD
20:15     SHIFT     Signed extra right shift of an accumulator or product,
                    -32 to 31 in two's complement
14        Q15       Fixed-point format: 0 Q31, 1 Q15 pair
13:12     AMODE     Load and store addressing: 0 unit stride, 1 strided,
                    2 indexed, 3 undefined
11        CIRC      Circular addressing within [BASE, BASE+LENGTH)
10:7      LOG2N     Rotator: N = 2^LOG2N for rotation by index
6:0       IMM       Small immediate (loop body length, slide amount, element)
========= ========= ============================================================

An undefined encoding is one whose UNIT is 6 or 7, whose FUNC is not listed
below, whose SRC is 3, whose AMODE is 3, or which breaks a rule of its own
table (a LOOP body length of 0 or over 64, a SETVL value of 0 or over 64,
SRC 2 on an instruction that has no b operand or is not a MAC or binary32
instruction, a VROTK with LOG2N of 0 or over 12, a VBFLY with IMM over 5, CIRC
with indexed addressing, a fixed-point readout with F + SHIFT below 0). SRC 3 and AMODE 3 are undefined on every unit.

Rejected commands
-----------------

A command that decode rejects still takes its place in the command FIFO, as a
NOP, so that the body lengths of the loops around it stay correct. Decode sets
the matching bit of ERROR and IRQ_STATUS.ERROR. The rejected command has no
other effect. Rejections are:

- an undefined encoding (ERROR.UNDEFINED);
- a LOOP that would open a fourth level (ERROR.NESTING);
- a nested LOOP whose body would end past entry 63 of the outermost body
  (ERROR.BODY);
- any other nested LOOP whose body ends past the body of the loop around it
  (ERROR.OVERLAP).

One command sets one bit, in the priority UNDEFINED, NESTING, BODY, OVERLAP.
Decode checks the loop structure as commands arrive, so a command inside a
body that is skipped at run time is still checked.

A rejected LOOP becomes a NOP and its body instructions then run as plain
instructions of the enclosing body or program. A LOOP counts as one entry of
the body it sits in.

Control instructions (UNIT 0)
-----------------------------

========= ======= ==============================================================
FUNC      Name    Effect
========= ======= ==============================================================
0         NOP     Nothing
1         LOOP    Run the next IMM instructions (the body, 1 to 64 entries)
                  S0[15:0] times. A count of 0 skips the body
2         SETVL   VL = S0[6:0], which must be 1 to 64 (S0 above bit 6 is
                  ignored)
3         SETMODE Rounding, saturation, binary32 rounding, flush-to-zero and
                  trap enables from S0[14:7], in the MODE register layout. VL
                  is not changed
4         SETA    AR.ADDR = S0. With POSTMOD, S1 is then added
5         SETAB   AR.BASE = S0, AR.LENGTH = S1
6         GETA    Returns AR.ADDR on the result port, before any POSTMOD of the
                  same instruction. With POSTMOD, AR.ADDR += S1 afterwards
                  (circular if CIRC)
7         RET     Returns S0 on the result port
8         SYNC    Waits until every older instruction has finished all of its
                  effects, including stores landing in the TCM
9         ADDA    AR.ADDR += S1 (circular if CIRC), whatever POSTMOD says
========= ======= ==============================================================

Instructions take effect in program order. A mode or VL change applies to every
younger instruction and to no older one, however many are in flight.

Loops
~~~~~

A loop body is the IMM instructions after the LOOP. Nested LOOPs inside a body
count as entries of it and re-arm their own loop each time they run. At most
three loops are active at once. The whole body of an outermost loop, nested
loops included, must fit in 64 entries.

When the count is 0 the body instructions are fetched once and discarded
without effect. Bodies may end together: an instruction that is the last entry
of two or three levels ends the inner ones first and then steps the outer
ones. Looping adds no cycle beyond the LOOP instruction itself. Unless
dispatch holds fetch, the first entry of the next iteration is fetched in the
cycle after the last entry of the one before, after the first iteration, which
runs from the command FIFO, as after the later ones, which run from the loop
buffer.

Commit order and the committed loop state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Instructions commit one at a time in program order, and the committed state
(LOOPn, FILL, An, MODE) changes only at a commit. Every fetched instruction
commits exactly once: a LOOP once each time it is fetched, a body entry once
per iteration, each entry of a skipped body (count 0) once as a NOP, and a
rejected command once as a NOP.

Level 0 is the outermost loop. Loop buffer positions count from 0 at the first
entry of the outermost body. When a LOOP with a count of 1 or more commits, the
level it opens becomes active with ``remaining`` equal to its count, ``start``
the position of its first body entry and ``last`` the position of its last
body entry. When the last entry of the innermost active level commits, that
level's ``remaining`` drops by one, and at zero the level becomes inactive
(start and last keep their values). Only when a level ends this way does the
same entry step the next level out, if it is that level's last entry too. So an
entry that ends two levels steps the outer one once per full run of the inner
one. A LOOP with a count of 0 leaves its level inactive and its other fields
unchanged.

FILL counts the entries of the outermost body written to the buffer during its
first iteration, as of the last committed instruction (the highest committed
position plus one, skipped entries included). The commit of the outermost LOOP
sets FILL to 0 and FILL.FILLING. An outermost LOOP with a count of 0 opens no
body, so FILL stays 0 and FILLING clear. FILLING clears when the last entry
of the outermost body commits for the first time, and FILL then stays at the
body length until the outermost loop ends, when it returns to 0. A LOOP that
opens a new outermost body starts again at position 0, and it is held until
every instruction fetched from the buffer has committed.

Post-modify and circular addressing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With POSTMOD an instruction adds the signed S1 to AR.ADDR after its own use of
it. With CIRC as well the result wraps into [BASE, BASE+LENGTH):

``ADDR' = ADDR + S1 - LENGTH`` if that is at or above ``BASE + LENGTH``,
``ADDR + S1 + LENGTH`` if ``ADDR + S1`` is below ``BASE``, else ``ADDR + S1``.

The program must keep ``|S1| <= LENGTH``. A load or store checks only its own
bound (see "Load and store instructions"), and a larger post-modify follows the
formula above.
Post-modify takes effect for younger instructions as soon as they are fetched,
and is part of the committed state when the instruction commits.

Fixed-point instructions (UNIT 1)
---------------------------------

Operand a is element i of VS1. Operand b is element i of VS2 (SRC 0), S0
(SRC 1), or element ``AR.ADDR[5:0]`` of register ``VS2 + AR.ADDR[7:6]``
(SRC 2, the register number wraps at 32). An element operand is read once, with
the first group the instruction issues, and is the same value for every
element. Every older instruction must have issued the element's group before
that read, and a younger writer of the group waits until it has been read. The element index may be at or above VL. With POSTMOD, S1 is then
added to AR.ADDR (circular with CIRC), which steps through a table of
coefficients. Operand c is element i of VS3.

In Q31 format an element is one signed 32-bit value with 31 fraction bits. In
Q15 format an element is two signed 16-bit values, each with 15 fraction bits,
and every operation below works on each half separately. A scalar b in Q15
format is the pair in S0 (or in the chosen element).

Products and accumulators. The product ``p = a * b`` is exact: 64 bits for Q31
(62 fraction bits) and 32 bits for each Q15 half (30 fraction bits). A Q31
accumulator is 80 bits with 62 fraction bits. A Q15 pair uses the two 40-bit
halves of the entry (low half for the low element), each with 30 fraction
bits. Accumulation wraps modulo 2^80 (2^40 per half).

Readout. ``R(x)`` turns an accumulator or product value into an element. It
shifts x right by ``n = F + SHIFT`` bits, where F is 31 (Q31) or 15 (Q15) and
SHIFT is signed, rounds by the rounding mode, then saturates or wraps to 32
(Q31) or 16 (Q15) bits. A negative SHIFT reads out coefficients with fewer
fraction bits than the samples: a Q2.30 coefficient times a Q31 sample reads
out as Q31 with SHIFT = -1, and a Q3.29 one with SHIFT = -2. The readouts are
VMUL, VRDACC and the MAC forms with WB set, and each needs ``0 <= n``, so n
runs from 0 to 62 in Q31 and from 0 to 46 in Q15. A readout with n below 0 is
an undefined encoding. SHIFT has no effect on the other fixed-point
instructions and is not checked on them.

================ ================================================================
Rounding (RND)   Result of a right shift by n of x
================ ================================================================
0 floor          ``floor(x / 2^n)``
1 half up        ``floor(x / 2^n + 1/2)``
2 half even      nearest, ties to the even result
3 toward zero    ``trunc(x / 2^n)``
================ ================================================================

Saturation clamps to [-2^31, 2^31-1] (or [-2^15, 2^15-1]) and sets the sticky
saturation flag when it changes the value. Wrap keeps the low bits and sets no
flag. With n = 0 rounding has no effect.

================ ================================================================
FUNC             Effect on element i (i below VL)
================ ================================================================
0 VMUL           ``VD = R(p)``
1 VMAC           ``ACC += p``
2 VMSU           ``ACC -= p``
3 VMACS          ``ACC = p``
4 VMACR          ``ACC = c * 2^F + p`` (c sign-extended)
5 VMSUR          ``ACC = c * 2^F - p``
6 VRDACC         ``VD = R(ACC)``
8 VADD           ``VD = S(a + b)``
9 VSUB           ``VD = S(a - b)``
10 VSHL          ``VD = S(a * 2^k)``, k = b[4:0] (Q31) or b[3:0] of each half
11 VSHR          ``VD = S(round(a / 2^k))`` with the rounding mode, k as VSHL
12 VSEQ          ``VD = -1`` (all ones) if a = b, else 0
13 VSLT          all ones if a < b (signed), else 0
14 VSLE          all ones if a <= b, else 0
15 VMIN          ``min(a, b)``
16 VMAX          ``max(a, b)``
17 VABS          ``S(|a|)``
18 VAND          ``a & b`` (bitwise, format ignored)
19 VOR           ``a | b``
20 VXOR          ``a ^ b``
================ ================================================================

ACC is element i of accumulator vector ACC. S() saturates or wraps to the
element width as above. Compares, min and max work per half in Q15 format.
With WB set, VMAC, VMSU, VMACS, VMACR and VMSUR also write ``VD = R(ACC)``
from the new accumulator value in the same pass. Every fixed-point
instruction is a vector instruction and cannot trap.

Load and store instructions (UNIT 5)
------------------------------------

==== ===== ======================================================================
FUNC Name  Effect
==== ===== ======================================================================
0    VLD   ``VD[i] = TCM word at address A(i)`` for i below VL
1    VST   ``TCM word at A(i) = VS1[i]`` for i below VL
==== ===== ======================================================================

The element address A(i) is a byte address. X is AR.ADDR as fetched by this
instruction, before its own post-modify.

========================= ====================================================
AMODE                     A(i)
========================= ====================================================
0 unit stride             ``X + 4i``
1 strided                 ``X + i * S0`` (S0 a signed byte stride)
2 indexed                 ``X + VS2[i]`` (a signed byte offset)
========================= ====================================================

With CIRC (unit stride and strided only) every address is reduced into
[BASE, BASE+LENGTH), that is ``BASE + ((X - BASE + i * stride) mod LENGTH)``.
The bound is ``8 * |stride| <= LENGTH`` and X inside the buffer. Within the
bound one conditional correction per group base and one per element are
enough, which is how the hardware does it.

Each group is checked as a whole before any of its data moves. An element
fails if its address is not a multiple of 4 (alignment), lies outside the TCM
(range), is refused by an enabled protection region, or breaks the circular
bound, and the fault detail names the first of these in that order. A broken
circular bound fails every element of the group. Address arithmetic wraps at
2^32 before the range check. The first failing element of the group is
reported, and later groups of the same instruction are neither checked nor
reported. The failing element is the trap point (cause 1, or 3 for a
watchpoint), see "Traps". The lanes of the failing group below it still load
or store, and the group's other lanes and every later group do not. A
watchpoint that traps stops the access at the matching element, so that
element is neither loaded nor stored until the resume.

Post-modify with POSTMOD adds S1 to AR.ADDR (circular with CIRC).

Memory order. Loads and stores of the unit take effect in program order as
seen by the unit itself. When two elements of one store write the same word,
the higher element wins. Every word access is atomic.

Latency. When nothing stalls, a load group asks for its register write seven
cycles after the unit accepts its operands. A word that waits for its bank
adds its wait, for example one cycle when it reaches the TCM in phase 3 (see
the service rule below). A store word is written into its bank at the end of
the cycle after the TCM takes it, and it has landed, for STATUS.QUIESCENT and
for AXI reads, only from then on.

Load and store rates
~~~~~~~~~~~~~~~~~~~~

A group moves from the check stage of nvp_lsu into per-bank queues, and each
bank hands its oldest word to the TCM. A unit-stride stream keeps up one group
per cycle. Groups that put several words into one bank, or streams that keep
returning to the same banks, run slower. The rules below set the rate when no
AXI beat is waiting and no other unit holds the LSU up. They are the same for
loads and stores, except for the return ports, which only loads use.

============== ================================================================
Rule           Effect
============== ================================================================
Entry          One group enters the bank queues per cycle, and it writes at
               most one word into each bank per cycle, lowest lane first. A
               group whose busiest bank gets k of its words therefore holds the
               entry for k cycles (k is 1 to 8), and no other group enters
               meanwhile
Room           Each bank has room for eight words, counted from the cycle
               their group enters until the TCM takes them. A group enters only
               when every bank it touches has room for all of its words
Held words     A bank holds at most four written words. A word that finds its
               bank full stays at the entry, which extends the entry of its
               group by a cycle per cycle it waits
Service        The TCM takes one word per cycle from each bank queue, oldest
               first, in phases 0 to 2 of the bank's four-cycle frame. The
               word reaches the bank in the next cycle (phases 1 to 3), and
               load data comes back in the cycle after that. Phase 0 belongs
               to the AXI slave whether it is used or not (see
               "Concurrency"), so no word is taken in phase 3. A word can be
               taken from the cycle after it was written
Return ports   Every lane takes at most one load word per cycle from banks 0
               to 7 and one from banks 8 to 15. When the oldest words of
               several banks in one half are loads for the same lane, the
               lowest of those banks is served and the others wait a cycle
============== ================================================================

Take W as the number of words the busiest bank receives per group, averaged
over the stream. A stream then needs ``max(k, 4W/3, 1)`` cycles per group,
because each bank serves three words per frame. The one exception is a group
with all eight words in one bank. It needs all eight places of room, so it
enters only once the bank is empty, and the bank is idle in that cycle. Such a
stream runs at one group per three frames, 12 cycles.

For a stride of s words (S0 = 4s bytes, either sign), W is ``gcd(s, 16) / 2``.
An odd stride puts each group into eight banks and the next group into the
other eight, so W is one half and k is 1. An even stride puts every group into
the same banks, and each lane always meets the same bank, so the return ports
never hold such a stream up.

============ ============ ============== =================================
Stride (s)   S0 (bytes)   Busiest bank   Cycles per group
============ ============ ============== =================================
1            4            1/2            1
2            8            1              4/3 (4 cycles per 3 groups)
3            12           1/2            1
4            16           2              8/3 (8 cycles per 3 groups)
8            32           4              16/3 (16 cycles per 3 groups)
16           64           8              12
64           256          8              12
============ ============ ============== =================================

These are steady-state figures for a long stream of VL-64 instructions in
which each instruction starts 64 strides after the previous one (for example
with POSTMOD), so that every group meets the same banks. The LSU takes up to
about twelve groups ahead of its bank queues when a stream starts, so the
rate is measured from the 32nd group on. Over any span of groups after that,
the cycles between taking the first and the last group of the span must equal
the span times the figure above, to within four cycles.

With indices drawn evenly from at least 256 words, the queues rarely run out
of room, and each group costs its own k. A stream of N groups (N at least
500) is then taken in ``sum(k_g)`` cycles to within 3 percent, where k_g is the
word count of the busiest bank of group g. When the indices crowd into a few
banks, the return ports and the room can slow the stream further. No figure
is given for that case beyond the lower bound. Groups enter the bank queues in
never fewer than ``sum(k_g)`` cycles, nor fewer than 4/3 cycles per word of the
busiest bank, and the takes can run up to about twelve groups ahead of the
entry.

Loads behind waiting stores
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A store group waits in a store buffer of four groups from its check until the
horizon lets it write, and the buffer keeps the word range of each group, from
the lowest to the highest word address of its active lanes. A load group
whose own word range meets the range of any group in the buffer waits in the
check stage. It enters the bank queues no earlier than the cycle after the
last such store group has entered them, and its reads then queue behind the
store's writes in every bank. A bank keeps its words in order on the way to
the macro, so such a read reaches the bank after the write has landed.

The compare uses ranges only. A load that reads none of the store's words but
lies between its lowest and highest word waits exactly as long as a load that
overlaps. For example, an indexed store whose active offsets are 0x0 and
0x1000 from X holds a load of the eight words from X + 0x800 until that store
group has drained, although no word is shared. The check stage is in order,
so every group checked after a waiting load, load or store, waits behind it.
A load group whose range meets no group in the buffer is not held by the
compare. It still waits while a store group holds the entry of the bank
queues, which is k cycles or more for a store group whose busiest bank gets
k words (see the entry and held-word rules above), because a store group that
has room goes ahead of a load in the same cycle.

binary32 instructions (UNIT 2)
------------------------------

Elements are IEEE 754 binary32 values. Operand a is VS1, b is chosen by SRC as
for the fixed-point unit, and c is VS3. The rounding mode is RND (0 to nearest
even, 1 toward zero, 2 down, 3 up) when RND_EN is set, and MODE.FRM otherwise.

=========== ====================================================================
FUNC        Effect on element i
=========== ====================================================================
0 VFADD     ``a + b``
1 VFSUB     ``a - b``
2 VFMUL     ``a * b``
3 VFMA      ``a * b + c`` with a single rounding
4 VFMS      ``a * b - c`` with a single rounding
5 VFNMA     ``-(a * b) + c`` with a single rounding
6 VFMIN     The smaller operand, -0 below +0. With one quiet NaN the other
            operand is returned
7 VFMAX     The larger operand, as VFMIN
8 VFEQ      All ones if a = b, else 0. Quiet compare
9 VFLT      All ones if a < b, else 0. Signalling compare
10 VFLE     All ones if a <= b, else 0. Signalling compare
11 VFABS    a with the sign bit cleared, no flags
12 VFNEG    a with the sign bit inverted, no flags
13 VFCVTQ   Q31 a to binary32, ``a * 2^-31`` rounded
14 VQCVTF   binary32 a to Q31, ``a * 2^31`` rounded to an integer and clamped to
            [-2^31, 2^31-1]. A NaN gives 2^31-1. A clamped or NaN input raises
            invalid alone. Otherwise a rounding that changes the value raises
            inexact
=========== ====================================================================

A NaN result is always the quiet NaN 0x7FC00000. Invalid, overflow, underflow
and inexact follow IEEE 754, with tininess detected after rounding. Without
flush-to-zero subnormal inputs and results are handled in full. With
MODE.FTZ set a subnormal input is read as a zero of the same sign, and a result
that would be subnormal after rounding is written as a zero of the same sign
and raises underflow and inexact. The sticky flags collect the flags of every
element below VL when its group writes.

With MODE.TRAP_OVF (or TRAP_INV) set, an element that raises overflow (or
invalid) traps instead of writing. The instruction then clears group by group
at its rounding stage, so younger instructions wait for it at the horizon.

The unit takes one element group per cycle. When nothing stalls, a group asks
for its register write seven cycles after the unit accepts its operands, and
nine cycles after with TRAP_OVF or TRAP_INV set, because each group must clear
before it writes.

Rotator instructions (UNIT 3)
-----------------------------

The rotator works on Q31 coordinates and on angles in turns, where an angle is
an unsigned 32-bit fraction of a full turn (0x40000000 is a quarter turn). It
runs the CORDIC iteration in its circular, hyperbolic and linear modes, as in
the generalized CORDIC of "Design of FFTs using CORDIC and Parabolic Synthesis
as an alternative to Twiddle Factor Rotations" (section 3.5), unrolled into
fixed-shift stages (section 3.3) with the constant gain compensated by shift
and add (section 3.4). The top two bits of an angle select the quadrant, which
is folded away before the iterations, so any angle is exact to fold. x is VS1,
y is VS2 and the third input z is VS3 (SRC 0) or S0 (SRC 1). Two-output
instructions write VD and VD+1.

=========== ====================================================================
FUNC        Effect on element i
=========== ====================================================================
0 VROTK     Rotation by the twiddle angle ``t = -k/N`` turn, N = 2^LOG2N (LOG2N
            1 to 12), k the low LOG2N bits of z.
            ``VD = x cos t - y sin t``, ``VD+1 = x sin t + y cos t``
1 VROTA     The same rotation by the angle ``t = z`` in turns
2 VMAGPH    ``VD = sqrt(x^2 + y^2) / 2`` (Q31), ``VD+1 = atan2(y, x)`` in turns
3 VLN       ``VD = ln(x)`` as a signed value with 25 fraction bits, for x above
            0. x at or below 0 gives 0x80000000
4 VEXP      ``VD = exp(x)`` in Q31 for x with 25 fraction bits at or below 0.
            x above 0 gives 0x7FFFFFFF
5 VCROT     Circular rotation of (x, y) by the angle z in turns, computed
            exactly as VROTA
6 VCVEC     Circular vectoring: ``VD = sqrt(x^2 + y^2) / 2``,
            ``VD+1 = z + atan2(y, x)`` in turns
7 VHROT     Hyperbolic rotation by the Q31 value z:
            ``VD = x cosh z + y sinh z``, ``VD+1 = y cosh z + x sinh z``
8 VHVEC     Hyperbolic vectoring: ``VD = sqrt(x^2 - y^2)``,
            ``VD+1 = z + artanh(y / x)`` (Q31)
9 VLROT     Linear rotation: ``VD = x``, ``VD+1 = y + x * z``
10 VLVEC    Linear vectoring: ``VD = x``, ``VD+1 = z + y / x``
=========== ====================================================================

Results are rounded to nearest and saturated to Q31, and the saturation flag is
set when that changes a value. VLN of x at or below 0 and VEXP of x above 0
also set it. Rotation by index and by angle (VROTK, VROTA, VCROT) stays within
``2^-27 * |v| + 2^-31`` of the exact result, where ``|v| = sqrt(x^2 + y^2)``,
and every circular result within 2^-24 of full scale (of a turn, for an angle),
which is the customer's acceptance limit. The tighter bound is needed because
the ten stages of a 1,024-point FFT add up the twiddle error. The rotator takes
two cycles per group. When nothing stalls, a group asks for its register writes
18 cycles after the unit accepts its operands.

The iterations converge inside the domains below. Outside them the results
still follow the arithmetic of the next section exactly, but they are not
accurate.

=========== ====================================================================
FUNC        Domain
=========== ====================================================================
VHROT       Every Q31 z, because ``|z| < 1`` lies inside the hyperbolic
            convergence range of about 1.118
VHVEC       ``|y| <= 0.8 |x|`` (the convergence limit is tanh(1.118) = 0.807)
VLROT       Every input
VLVEC       ``|y| < |x|``
=========== ====================================================================

Inside these domains the results below stay within the bounds given, in
units of 2^-31 (of 2^-25 for VLN), where x and y are the input values in Q31.
Each bound adds up the error terms of the arithmetic in the next section:

- the output rounding, half a unit;
- the angle left after the last iteration, at most e(30) = 32 units of
  2^-35, and the rounding of the constants, half a unit of 2^-35 per
  iteration;
- the floors of the shifted copies, less than 2^-35 per coordinate and
  iteration. Later iterations grow such an error by at most the product of
  ``1 + 2^-s``, so less than 33.5 units of 2^-35 reach xn and yn in the
  hyperbolic mode;
- the floors of the gain terms, less than 10 units of 2^-35, and the rounding
  of 2^35 / Kh, at most 2^-36 of the result.

A floor can also turn a vectoring step the wrong way, but only while the
angle still to go is below the error divided by x. That ratio is therefore
added to the angle left at the end.

=========== ========================== =========================================
FUNC        Bound                      Largest terms
=========== ========================== =========================================
VHROT       ``3.7 + 4.7 (|x| + |y|)``  An angle error of 1.5 * 2^-30, times at
            for each result            most ``cosh(1) (|x| + |y|)``, and the
                                       floors of the iterations (2.53 after Ch)
VHVEC       3.7 for VD, 12 for VD+1    VD sees no angle error. For VD+1, xn is
                                       at least ``Kh * 0.6 * 2^34`` after the
                                       scaling by 2^n, so the wrong turns add up
                                       to ``33.5 * 2^35 / xn`` = 135 units of
                                       2^-35
VLROT       ``2.2 + 2 |x|``            The z left at the end, at most 32 units
                                       of 2^-35, times x, and 26 floors (shifts
                                       5 to 30, because 16X is exact up to shift
                                       4)
VLVEC       5.8                        The y left at the end, at most x0 times
                                       2^-30 plus 26 floors, divided by x0 of
                                       at least 2^34
VLN         0.67 of 2^-25              Twice the VHVEC angle error with xn of at
                                       least ``Kh * 2^35.5``, and half a unit of
                                       2^-35 of LN2 for each of the n halvings
VEXP        6.7                        As VHROT with x = y = 1 and z at most 0,
                                       where ``e^z <= 1``, before the shift by q
=========== ========================== =========================================

FFT scaling. A Q31 FFT must halve its data at every radix-2 stage, and once
more before the first stage with a rotation other than a multiple of a quarter
turn. Without that extra halving a full-scale input such as a = 0.9+0.9j,
b = -0.9-0.9j gives (a-b)/2 = 0.9+0.9j, which rotated by 45 degrees needs 1.27
and clips. The reference for accuracy tests is numpy.fft scaled the same way.

Rotator arithmetic
~~~~~~~~~~~~~~~~~~

Every rotator result is defined bit for bit by the integer arithmetic below. X,
Y and Z are the three 32-bit inputs read as signed integers, and Z is read as
unsigned where it is an angle. ``a >> n`` is the arithmetic right shift, that
is ``floor(a / 2^n)``. ``R_n(a) = (a + 2^(n-1)) >> n`` rounds half up.
``SAT(a)`` clamps a to [-2^31, 2^31-1] and sets the saturation flag when that
changes a. All other arithmetic is exact unless a wrap is stated.

================== ======= ======================================================
Internal value     Width   Unit
================== ======= ======================================================
x, y               38      2^-35, so Q31 with 4 guard bits and 2 more integer
                           bits
z, circular        38      2^-36 turn
z, other modes     38      2^-35
================== ======= ======================================================

x, y and z are signed and wrap modulo 2^38 after every iteration. Inside the
domains they never wrap.

Iterations. The circular and linear modes run 31 iterations with the shifts
s = 0, 1, 2, ..., 30. The hyperbolic mode runs 32 iterations with the shifts
1, 2, 3, 4, 4, 5, ..., 13, 13, 14, ..., 30, so shifts 4 and 13 are repeated and
there is no shift 0. One iteration is

.. code-block:: text

   x' = x - m * d * (y >> s)
   y' = y + d * (x >> s)
   z' = z - d * e(s)

with m = 1 (circular), 0 (linear) or -1 (hyperbolic). A rotating instruction
takes d = +1 when z >= 0 and d = -1 otherwise. A vectoring instruction takes
d = +1 when y < 0 and d = -1 otherwise. The three new values are computed from
the old ones. The constants are

================== ============================================================
Mode               e(s)
================== ============================================================
Circular           ``A(s) = round(atan(2^-s) / (2 pi) * 2^36)``
Hyperbolic         ``H(s) = round(artanh(2^-s) * 2^35)``
Linear             ``2^(35-s)``
================== ============================================================

where round() is to the nearest integer. No entry lies within 0.01 of a tie, so
double-precision evaluation gives the same integers. For example A(0) =
8589934592, A(1) = 5070934490, A(30) = 10, H(1) = 18874015403, H(30) = 32.

Gain compensation. The circular and hyperbolic iterations scale the vector by
``Kc = prod sqrt(1 + 2^-2s)`` over the circular shifts (about 1.6467602581) and
``Kh = prod sqrt(1 - 2^-2s)`` over the hyperbolic shifts, repeats included
(about 0.8281593609). Shift and add takes the gain out again:

.. code-block:: text

   Cc(a) = (a >> 1) + (a >> 3) - (a >> 6) - (a >> 9) - (a >> 12) + (a >> 14)
         + (a >> 16) - (a >> 20) - (a >> 23) - (a >> 25) + (a >> 27)
         + (a >> 29) + (a >> 34)
   Ch(a) = a + (a >> 2) - (a >> 4) + (a >> 6) + (a >> 8) + (a >> 11)
         - (a >> 15) + (a >> 17) + (a >> 21) - (a >> 24) + (a >> 27)

The terms are the non-adjacent form of round(2^35 / Kc) = 20865051970 and of
round(2^35 / Kh) = 41489283328. Each term is shifted on its own and the sum is
exact, without a wrap.

Per instruction. Each instruction forms x0, y0 and z0, runs the iterations in
its mode and direction, and writes the results below, where xn, yn and zn are
the values after the last iteration. LN2 is
round(ln 2 * 2^35) = 23816355775. The rotating instructions VROTK, VROTA and
VCROT and the vectoring instructions VMAGPH, VCVEC, VHVEC and VLVEC first scale
x and y by a common power of two, so that a small vector keeps its precision.
n is the smaller of the numbers of redundant sign bits of X and of Y (the bits
below the sign bit that equal it, 0 to 31), and ``X' = X * 2^n``,
``Y' = Y * 2^n``. Their x and y results are shifted back by n as they are
rounded.

=========== ====================================================================
FUNC        Start values, mode and results
=========== ====================================================================
VROTK       ``T = (-k * 2^(32-LOG2N)) mod 2^32``, k = Z mod 2^LOG2N, then as
            VROTA with the angle T
VROTA VCROT Angle T = Z. With Q = T[31:30], (x0, y0) is (16X', 16Y') for
            Q = 0, (-16Y', 16X') for Q = 1, (-16X', -16Y') for Q = 2 and
            (16Y', -16X') for Q = 3. z0 = 16 * T[29:0]. Circular, rotating.
            ``VD = SAT(R_(4+n)(Cc(xn)))``, ``VD+1 = SAT(R_(4+n)(Cc(yn)))``
VMAGPH      As VCVEC with Z = 0
VCVEC       If X' < 0, x0 = -16X', y0 = -16Y' and z0 = 16Z + 2^35, else
            x0 = 16X', y0 = 16Y' and z0 = 16Z (Z unsigned). Circular,
            vectoring. ``VD = SAT(R_(5+n)(Cc(xn)))``,
            ``VD+1 = R_4(zn) mod 2^32``, with no saturation. When X = Y = 0,
            VD = 0 and VD+1 = Z
VHROT       x0 = 16X, y0 = 16Y, z0 = 16Z. Hyperbolic, rotating.
            ``VD = SAT(R_4(Ch(xn)))``, ``VD+1 = SAT(R_4(Ch(yn)))``
VHVEC       If X' < 0, x0 = -16X' and y0 = -16Y', else x0 = 16X' and
            y0 = 16Y'. z0 = 16Z. Hyperbolic, vectoring.
            ``VD = SAT(R_(4+n)(Ch(xn)))``, ``VD+1 = SAT(R_4(zn))``
VLROT       x0 = 16X, y0 = 16Y, z0 = 16Z. Linear, rotating.
            ``VD = X``, ``VD+1 = SAT(R_4(yn))``
VLVEC       x0 and y0 as VHVEC, z0 = 16Z. Linear, vectoring.
            ``VD = X``, ``VD+1 = SAT(R_4(zn))``
VLN         If X <= 0, VD = 0x80000000. Otherwise n is the number of leading
            zeros of X[30:0] (0 to 30), M = X * 2^n, x0 = 16 * (M + 2^31),
            y0 = 16 * (M - 2^31), z0 = 0. Hyperbolic, vectoring.
            ``VD = SAT(R_10(2 * zn - n * LN2))``
VEXP        If X > 0, VD = 0x7FFFFFFF. Otherwise t = -X (0 to 2^31),
            ``q = (1477 * t) >> 35`` (0 to 92), z0 = q * LN2 - 1024 * t,
            x0 = y0 = 2^35. Hyperbolic, rotating.
            ``VD = SAT(R_(4+q)(Ch(xn)))``
=========== ====================================================================

Note that VROTK's angle is exact, so a twiddle factor needs no stored angle.
VLN reduces x by a power of two to M in [1/2, 1), whose logarithm is twice
artanh((M - 1) / (M + 1)). VEXP splits x into ``-q * ln 2`` and a remainder z0
between about -0.71 and 0, and then shifts ``exp(z0)`` right by q.

Permute instructions (UNIT 4)
-----------------------------

The amount s is IMM, or S0[6:0] when SRC is 1. An s above VL acts as VL.
Indices below refer to elements below VL.

=========== ====================================================================
FUNC        Effect
=========== ====================================================================
0 VSLUP     ``VD[i] = VS1[i-s]`` for i at or above s, else ``VS2[VL-s+i]``
1 VSLDN     ``VD[i] = VS1[i+s]`` for i+s below VL, else ``VS2[i+s-VL]``
2 VREDSUM   Every element of VD is the sum of VS1's elements, exact and then
            saturated or wrapped to 32 bits (each half in Q15 format)
3 VREDMAX   Every element of VD is the signed maximum of VS1's elements
            (of each half separately in Q15 format, so the low half of the
            result is the largest low half)
4 VREDMIN   The signed minimum, likewise
5 VZIP      Interleave: element i of the 2VL-element sequence VS1[0],
            VS2[0], VS1[1], VS2[1], ... goes to ``VD[i]`` for i below VL and
            to ``VD+1[i-VL]`` above
6 VUNZIP    Element i of the 2VL-element sequence VS1[0], ..., VS1[VL-1],
            VS2[0], ..., VS2[VL-1] goes to ``VD[i/2]`` for even i and to
            ``VD+1[(i-1)/2]`` for odd i
7 VBFLY     Butterfly exchange at distance d = 2^IMM (IMM 0 to 5): for each
            pair (i, i+d) with bit d of i clear, ``VD[i] = VS1[i]``,
            ``VD[i+d] = VS2[i]``, ``VD+1[i] = VS1[i+d]``,
            ``VD+1[i+d] = VS2[i+d]``
8 VMV       ``VD = VS1``
9 VSPLAT    Every element of VD is S0
10 VMVS     Element IMM[5:0] of VS1 goes to the result port
11 VINS     ``VD = VS1`` with element IMM[5:0] replaced by S0
=========== ====================================================================

VZIP and VUNZIP take any VL, odd ones included. Each writes elements 0 to
VL-1 of both VD and VD+1, and VUNZIP with the same VL undoes VZIP. With an odd
VL, one pair of the interleaved sequence is split between the two registers.
For example, at VL 3 VZIP writes VS1[0], VS2[0] and VS1[1] to VD and VS2[1],
VS1[2] and VS2[2] to VD+1, and VUNZIP writes VS1[0], VS1[2] and VS2[1] to VD
and VS1[1], VS2[0] and VS2[2] to VD+1.

An output group that needs a later input group (a slide down, an unzip or a
reduction) is written once that input has been read.

A source element at or above VL reads as 0. This happens for the partner of a
VBFLY pair that lies past VL, and for VMVS when IMM[5:0] is at or above VL.
VINS with IMM[5:0] at or above VL replaces nothing. A VREDSUM that saturates
sets the saturation flag.

VMVS returns its element like GETA and RET return theirs (see "Scalar
results"). It is held at the horizon until the permute unit has read the
element, so younger instructions do not write until then, and a host interrupt
can stop at a VMVS and run it again on resume.

Scalar results
--------------

GETA, RET and VMVS produce one 32-bit result each. A result takes a slot of the
result FIFO when its instruction is dispatched and becomes visible on the
result port when the instruction commits. The FIFO has the number of slots
given in ID.SLOTS (8). A squash frees the slots of squashed instructions. The
host must have at most that many results outstanding, counted from the
command transfer to the result transfer. A result-producing command in a loop
body counts once for every iteration that has not yet returned its result. When every slot is taken, dispatch waits and STATUS.RESULT_WAIT is
set. A host that stops reading results never blocks commit.

Traps
-----

Six events stop the unit at one instruction and one element, the trap point.
The instruction at the trap point is the trapping instruction, T, and the
element is e.

================================ ===============================================
Cause (TRAP_CAUSE)               Trap point
================================ ===============================================
1 protection fault               The first failing element of the load or
                                 store (see "Load and store instructions")
2 binary32 overflow or invalid   The first excepting element, when enabled in
                                 the instruction's mode (MODE.TRAP_OVF,
                                 MODE.TRAP_INV as fetched with it)
3 watchpoint                     The first element whose address matches an
                                 enabled watchpoint
4 host interrupt (``irq_req_i``) The interrupt rule below
5 debug halt (CTRL.HALT)         The interrupt rule below
6 abort (CTRL.ABORT)             The interrupt rule below (see "Abort")
================================ ===============================================

When causes meet, the lowest element wins, then protection, binary32,
watchpoint, interrupt and halt in that order. Within one group of a load or
store, the lowest failing lane is reported and protection wins over a
watchpoint in that lane.

Uncleared instructions and the horizon
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only loads, stores and binary32 instructions whose mode enables a trap can
trap by themselves. Such an instruction is uncleared until every one of its
groups has passed its checks. A VMVS cannot trap but is uncleared until the
permute unit has read its element (see "Permute instructions (UNIT 4)"). Every other instruction is
cleared when it is dispatched. The horizon is the oldest uncleared instruction. A protection,
binary32 or watchpoint cause is detected in the cycle in which it is the first
fault of the horizon instruction and every lower group of that instruction has
passed its checks. A fault of a younger instruction waits until that
instruction becomes the horizon, and it is lost if an older trap point squashes
it.

Requests
~~~~~~~~

The unit samples ``irq_req_i`` at every rising clock edge. A sample of 1 is a
host interrupt request when, in the cycle after that edge, the unit is running
or idle: neither trapped nor halted, with no entry and no abort in progress.
Other samples are ignored, so ``irq_req_i`` acts as a level: a request that is
still high when the unit runs again is taken then. An APB write with
CTRL.HALT set is a halt request when the same holds in the cycle after its
access phase, and is lost otherwise. Detection of an interrupt or a halt is
that cycle after the edge or after the access phase. An interrupt and a halt
detected in the same cycle trap with cause 4, and the halt is lost.

Interrupt rule
~~~~~~~~~~~~~~

From the detection cycle no instruction is dispatched and no further group of
an uncleared instruction is issued. Cleared instructions in the window go on
issuing. The trap point is then found as follows, starting with H, the horizon
instruction:

1. If H is a VMVS, the trap point is H at element 0, or at the resume element
   if H is the resumed instruction, whatever H has issued or read. The
   following steps apply to the other instructions.
2. Wait until every group of H that has issued has passed its checks.
3. If one of them faulted, the trap point is that fault, with its own cause
   (the interrupt or halt is not taken).
4. Otherwise, if H has groups that have not issued, the trap point is H at the
   first element of its first unissued group. If H is the resumed instruction
   (see Resume), the element is never below the resume element.
5. Otherwise H clears, and the rule applies again to the next uncleared
   instruction.
6. With no uncleared instruction left in the window, the trap point is the
   next instruction to dispatch, at element 0, or at the resume element if it
   is the resumed instruction.

So an interrupt, halt or abort point has e a multiple of 8 or equal to the
resume element, and an e above 0 only on a load, a store or a binary32
instruction with a trap enabled. The next instruction to dispatch may be any
instruction, a NOP of a skipped body or a command that has not arrived yet.

Entry
~~~~~

Entry runs from detection until STATUS.TRAPPED or STATUS.HALTED rises, which
is at most 32 cycles after detection. During entry STATUS shows BUSY 1, IDLE 0,
TRAPPED 0 and HALTED 0. The unit counts as running, so writes to MODE, FLAGS,
PROTn and WATCHn are refused, the command port goes on accepting commands, and
instructions older than T go on committing and returning their results. When
entry ends:

- Every instruction older than T has committed: its results are on the result
  port or in the result FIFO, and LOOPn, FILL, An and MODE hold the state
  after it, which is the state before T.
- Of T, the elements below e take effect: the groups below e's group and, in
  e's group, the lanes below e. They count as cleared, so their register
  writes and stores are allowed.
- Every element of T from e on and every younger instruction is squashed. It
  has no effect at all: no register, accumulator or TCM write, no result, no
  sticky flag, no change of LOOPn, FILL, An or MODE. T's own post-modify,
  SETVL, SETMODE and loop effects are not applied either; T applies them when
  it runs again. The result slots that T and younger instructions had taken
  are freed. Their commands stay in the command FIFO (or loop buffer) to be
  fetched again.
- The trap record (TRAP_CAUSE, TRAP_POS, TRAP_SCALAR) describes the trap
  point, and STATUS.TRAPPED (causes 1 to 4) or STATUS.HALTED (cause 5) rises.
  IRQ_STATUS.TRAP (or HALT) is set in the same cycle and raises ``irq_o`` if
  enabled.

Work allowed before the squash may still be landing after entry: stores of
older instructions and of T's kept lanes in the store buffer and bank queues,
register file writes and accumulator updates. STATUS.QUIESCENT rises once all
of it has landed. It stays high until the unit resumes or is aborted. The host
must wait for QUIESCENT before it reads the TCM over AXI or relies on the
register contents.

Trap record
~~~~~~~~~~~

The record is written at the end of every entry, aborts included, and keeps
its value until the next entry or reset. Reset clears it to 0.

===================== ==========================================================
Field                 Contents
===================== ==========================================================
TRAP_CAUSE[2:0]       Cause, 1 to 6 as above (0 after reset)
TRAP_CAUSE[6:4]       Protection fault detail: 1 alignment, 2 range, 3 region,
                      4 circular bound. 0 for every other cause
TRAP_CAUSE[13:8]      e, the trap element
TRAP_CAUSE[16]        WATCH_TAKEN, the watchpoint taken flag
TRAP_CAUSE[17]        FP_TAKEN, the binary32 taken flag
TRAP_CAUSE[20]        SCALAR_VALID: TRAP_SCALAR holds T's element operand
TRAP_POS[5:0]         T's loop buffer position: positions count from 0 at the
                      first entry of the outermost body, and the field is 0
                      when LOOP0 is not active
TRAP_POS[11:8]        Command FIFO slot of the oldest command that has not
                      committed. Commands take slots in arrival order, slot =
                      number of commands accepted since reset, modulo 16
                      (rejected commands count, an abort does not restart the
                      count). This is T's own slot when TRAP_POS[16] is 0
TRAP_POS[16]          FROM_BUFFER: T is fetched from the loop buffer (a later
                      pass of a loop body), not from the command FIFO
TRAP_SCALAR           T's element operand when SCALAR_VALID, else 0
===================== ==========================================================

The other bits read 0. The record, LOOPn, FILL, An and MODE together identify
T and its loop iteration. The committed state registers are read live, so
while trapped or halted they show the state before T.

Element operand. An instruction with SRC 2 reads its element operand with the
first group it issues. If T had issued a group before the trap, SCALAR_VALID
is 1 and TRAP_SCALAR holds the value it read. When T is the resumed
instruction and was resumed with a saved operand, the record keeps that
operand (SCALAR_VALID 1) whatever T did since.

Taken flags. WATCH_TAKEN and FP_TAKEN belong to the element e of the record.
At the end of an entry they are set as follows. If T is the resumed
instruction and e equals the resume element, each flag keeps its value from
the previous record, and the flag of this entry's cause (3 or 2) is set as
well. Otherwise both flags are cleared and only the flag of this entry's
cause, if any, is set. A flag therefore stays set through later traps at the
same element, such as an interrupt or a protection fault that arrives before
the element completes, and is gone once the instruction has moved past the
element.

Resume
~~~~~~

A write of CTRL.RESUME while the unit is trapped or halted requests a resume.
The request is pending from the second cycle after the access phase and waits
for STATUS.QUIESCENT. The resume takes effect in the first cycle in which the
request is pending and QUIESCENT is high, and from the next cycle
STATUS.TRAPPED and HALTED read 0. The resume:

- sets every register ready bit and empties the dispatch window;
- restores the run-ahead loop, address and mode state from the committed
  copies (LOOPn, FILL, An, MODE, including APB writes made while stopped);
- restarts fetch at T, from the FIFO slot or the loop buffer position of the
  record;
- runs T from e: T's groups below e's group do not run, and in e's group the
  lanes below e are masked. T's other effects (post-modify, results, loop
  effects) happen as in an uninterrupted run. If SCALAR_VALID is set, T uses
  TRAP_SCALAR as its element operand instead of reading the register again;
- checks T's protection again at every element, e included;
- suppresses a watchpoint at e if WATCH_TAKEN is set, and a binary32 overflow
  or invalid at e if FP_TAKEN is set. A suppressed watchpoint lets the access
  go ahead. A suppressed binary32 element writes its IEEE default result and
  sets its sticky flag. Suppression applies to element e of T only.

T is "the resumed instruction" from the resume until it commits or the unit
traps at a younger instruction. Every event therefore traps exactly once,
however often interrupts arrive in between. With MODE.VL changed while stopped,
T runs elements e to VL-1 of the new VL, and none if e is at or above it.

A resume does not mask interrupts. If ``irq_req_i`` is still high it is
sampled at the first edge after the resume takes effect, and the unit traps
again with cause 4, usually at T and e before anything of T has run, with the
taken flags and the saved operand kept. The handler must remove the request
before it resumes.

CTRL.RESUME while the unit is running, idle, in an entry or in an abort has no
effect. A second RESUME while one is pending has no further effect.

Abort
~~~~~

An ABORT write discards every queued command, every instruction in flight that
has not committed and every queued result, and leaves the unit idle. Work
older than the abort point and stores that have reached the TCM stay. The
abort is detected in the cycle after the access phase of the write, in any
state.

- While running or idle (no entry in progress), ABORT is an entry with cause 6
  and the interrupt rule. At its end the record is written as for any entry,
  but STATUS.TRAPPED and HALTED stay 0 and no IRQ_STATUS bit is set. Then the
  command FIFO is emptied, every result not yet taken by the host is dropped
  (``res_valid_o`` falls), and the loop state is cleared: LOOPn and FILL read
  0. An and MODE keep their committed values. The taken flags and the saved
  operand are forgotten: the next trap starts a new record.
- During an entry, the entry finishes at its own trap point, then ends as an
  abort: the record is written with cause 6, detail 0 and the flags computed
  as for cause 6, TRAPPED and HALTED stay 0 and no IRQ_STATUS bit is set.
- While trapped or halted, with or without a pending resume, STATUS.TRAPPED
  and HALTED read 0 from the second cycle after the access phase, and at the
  end of that cycle the FIFO, the results and the loop state are discarded as
  above. A pending resume is cancelled and the record keeps its value. Older
  work still landing goes on landing.
- During an abort, a second ABORT has no further effect.

``cmd_ready_o`` is low from the cycle after the ABORT write until the abort is
complete. Commands accepted up to and including the cycle of the write are
discarded, and so are the loop bodies that decode had open for them: decode
checks the first command after the abort as outside every loop. The abort is
complete when ``cmd_ready_o`` is high again, at most
34 cycles after the write; STATUS.IDLE then rises once QUIESCENT is high, and
sets IRQ_STATUS.IDLE. ERROR, FLAGS, IRQ_EN and IRQ_STATUS are not changed by
the abort itself.

CTRL writes with several bits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A CTRL write with ABORT set acts as an ABORT alone. Otherwise HALT and RESUME
each act by their own rule, judged in the same cycle: running, HALT starts a
halt and RESUME has no effect; trapped or halted, RESUME requests a resume and
HALT has no effect.

Cases
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - HALT while trapped or halted
     - No effect
   * - HALT during an entry or an abort
     - No effect, the halt is lost
   * - Interrupt while trapped, halted, in an entry or in an abort
     - Not sampled. Taken after the resume if ``irq_req_i`` is still high
   * - Interrupt and halt detected in the same cycle
     - Cause 4, the halt is lost
   * - A fault among the issued groups during an interrupt, halt or abort entry
     - The fault wins: the unit traps with the fault's cause. The halt is lost,
       an interrupt level is sampled again after the resume, an abort still
       ends the entry as an abort
   * - Protection, binary32 or watchpoint cause while halted
     - Cannot arise: nothing issues while halted
   * - ABORT in any state
     - See "Abort"
   * - RESUME while not trapped or halted
     - No effect
   * - ``irq_req_i`` still high at resume
     - Traps again with cause 4 (see "Resume")
   * - MODE, FLAGS, PROTn or WATCHn written while trapped or halted
     - Accepted. MODE applies to T and every younger instruction. PROTn and
       WATCHn apply to every check after the resume, T's included. Work older
       than T was checked before the trap and is not checked again
   * - The same registers written during an entry or an abort
     - Refused with PSLVERR, since the unit is running
   * - Commands sent while trapped or halted
     - Accepted into the FIFO behind the kept ones
   * - Reset during an entry, a pending resume or an abort
     - Reset wins: all control state and the record return to their reset
       values, and the first APB access after reset is served normally

AXI4 slave
----------

The slave gives a DMA engine the whole TCM, byte addressed from 0x00000 to
0x1FFFF. Read and write bursts run independently of each other, each
direction through its own 64-byte buffer, and the slave reaches the banks only
in the AXI slot (see Concurrency), so DMA traffic never changes the timing of
the core. Within one direction the slave serves bursts strictly in the order
of their address handshakes, and it accepts the next address while the data
of earlier bursts is still moving.

Bursts and beats
~~~~~~~~~~~~~~~~

============== =================================================================
Burst          Served
============== =================================================================
INCR           1 to 256 beats. The start address need not be aligned to the size
WRAP           2, 4, 8 or 16 beats, start address aligned to the size
FIXED          1 to 16 beats, every beat at the start address
============== =================================================================

Sizes of 1, 2, 4 and 8 bytes are served. Beat addresses and byte lanes are
those of the AXI4 protocol, so a narrow beat uses the lanes of its address
within the 64-bit bus. Write strobes outside a beat's lanes are ignored. In a
FIXED write burst a later beat wins over an earlier one byte by byte. A read
beat returns the bytes of its lanes, and the other bytes of RDATA are
undefined.

Handshakes
~~~~~~~~~~

A read burst is open from its AR handshake to its last R handshake, and a
write burst from its AW handshake to its B handshake. A write burst lacks
beats until the W handshake of its last beat. The rules below count bursts
at the start of a cycle, after the handshakes of the rising edge that begins
it.

- ``s_axi_awready_o``, ``s_axi_arready_o`` and ``s_axi_wready_o`` are each
  driven by a flop and do not depend on any input in the same cycle. A ready
  can be high in a cycle in which its valid is low.
- ``s_axi_awready_o`` is high in exactly the cycles in which fewer than two
  write bursts lack beats, apart from reset (see "Reset" below). The slave
  therefore holds one write burst that waits for its first W beat while the
  beats of the one before are still coming, and any number of write bursts
  waiting for B, up to the limit below. For example, a second AW handshake
  while the first burst still lacks beats takes AWREADY low from the next
  cycle on, and it rises again in the cycle after the W handshake of the
  first burst's last beat.
- ``s_axi_arready_o`` is always high while at most one read burst is open,
  apart from reset, and it is low while ten are open. Beyond the first
  burst the slave holds one more read burst that has not started, and a
  burst starts when the beat addresses of the read bursts before it have all
  been generated, which runs up to eight beats ahead of R.
- At most ten read bursts and ten write bursts are open at any time.
- ``s_axi_wready_o`` is low in every cycle in which no write burst lacks
  beats, so W beats offered ahead of their address wait. The first W beat of a
  burst can be taken at the earliest at edge n + 1, where n is the edge of its
  AW handshake, or at the edge after the one that takes the last beat of the
  burst before, whichever is later. With AWVALID and WVALID raised together
  and held, a one-beat write to an idle slave thus completes AW at edge n and
  W at edge n + 1. WREADY can also be low while the write buffer is full, and
  the last beat of a burst is held while eight earlier write bursts wait for
  their B. The slave counts beats from AWLEN and does not use WLAST. WLAST
  must be high on the last beat and only there.
- R beats come in address order, burst after burst in the order of the AR
  handshakes and never interleaved, each beat with its burst's ID and RLAST on
  the last beat of each burst. Exactly one B comes for each write burst, in
  the order of the AW handshakes, with the burst's ID, once every beat has
  been written into the TCM, so any AXI or core read that starts after the B
  handshake sees the written data. IDs do not change the order.
- ``s_axi_awlock_i`` and ``s_axi_arlock_i`` are ignored. An exclusive access is
  carried out as a normal one and answered OKAY, never EXOKAY, which the
  protocol defines as an exclusive sequence that failed. The write of an
  exclusive store does take place.
- Cache, protection and QoS attributes have no effect on data, order or timing.

Errors. Every beat is checked on its own address. A beat at or above 0x20000
(128 KiB) moves no data: a read beat returns RDATA 0 with RRESP SLVERR, and a
write beat writes nothing. The other beats of the burst are served normally,
and BRESP is SLVERR when any beat of the write burst was refused, otherwise
OKAY. A legal burst lies entirely below or entirely above 0x20000, because the
protocol keeps a burst within a 4 KiB page. An INCR burst that breaks that
rule and runs across 0x20000 is served up to 0x1FFFF and refused from there.
An INCR burst whose address carries out of bit 31 is refused from the beat
after the carry to the end of the burst, although the low 32 bits of those
addresses lie in the TCM. For example, an INCR read of four 4-byte beats at
0xFFFFFFF8 returns four beats of RDATA 0 with RRESP SLVERR (the first two
because they lie above 0x20000, the last two because they follow the carry),
and the same write changes no byte of the TCM and is answered SLVERR.
A burst with a size above 8 bytes, the reserved burst type 3, a FIXED burst of
more than 16 beats, or a WRAP burst of another length or with an unaligned
start is refused on every beat in the same way. Handshakes, beat counts and
order are those of a served burst in every case.

Rate. In the steady state a burst alone moves one beat per cycle on its
channel, for every size and burst type, while the master holds its valid or
ready high. INCR bursts sent back to back, each at the address where the one
before ended and each address offered as soon as the one before is taken,
also move one beat per cycle in the steady state, across the burst
boundaries, whatever their length and size. Other address sequences can need
one bank twice in a slot and then move more slowly. The delay from the
address handshake to the first R beat is not part of this specification. Read
and write bursts in progress together share the 16 bank accesses of each AXI
slot, and when both need one bank the two take turns slot by slot, so in the
steady state each still moves at least one beat every two cycles.

Reset. A reset abandons every open burst, including those whose address was
accepted but whose data has not started: no further R or B beat comes for any
of them. A byte that an abandoned write burst would write with its strobe set
holds either its value from before the burst or the value of a beat for it that
was taken before the reset, and every other byte is unchanged. The AXI4
protocol does not let a master withdraw a transfer it has offered, so the
unit's reset may be asserted alone only while the port is idle (no burst open
and no valid high). In mid-traffic the DMA master must be reset together with
the unit. The first handshakes after a reset complete at the edges given
under "Reset" below.

Register map
------------

All registers are 32 bits wide at word-aligned offsets. A read of an offset not
listed returns 0. A write to a read-only or unlisted offset has no effect and
returns no error. Bits that the table does not name read 0, and writes to
them have no effect. "Running" means that the unit is neither idle, halted nor
trapped; a trap entry and an abort count as running. Writes to MODE, FLAGS, the protection regions and the watchpoints are
refused with PSLVERR while the unit is running, and then have no effect.

============ ============== ==== ===============================================
Offset       Name           Acc  Contents
============ ============== ==== ===============================================
0x000        ID             RO   [31:16] 0x4E56, [15:12] version 1, [7:0] SLOTS
0x004        CTRL           WO   [0] HALT, [1] RESUME, [2] ABORT: write 1 to
                                 request (see "Traps"). Reads 0
0x008        STATUS         RO   [0] BUSY, [1] IDLE, [2] TRAPPED, [3] HALTED,
                                 [4] QUIESCENT, [5] RESULT_WAIT
0x00C        ERROR          W1C  [0] UNDEFINED, [1] NESTING, [2] BODY,
                                 [3] OVERLAP
0x010        FLAGS          W1C  [0] invalid, [1] overflow, [2] underflow,
                                 [3] inexact, [4] saturation
0x014        IRQ_EN         RW   [0] TRAP, [1] HALT, [2] IDLE, [3] ERROR
0x018        IRQ_STATUS     W1C  Same bits as IRQ_EN. TRAP is set when
                                 STATUS.TRAPPED rises, HALT when
                                 STATUS.HALTED rises
0x020        MODE           RW   [6:0] VL, [8:7] RND, [9] SAT, [11:10] FRM,
                                 [12] FTZ, [13] TRAP_OVF, [14] TRAP_INV. A
                                 write with VL outside 1 to 64 is refused
                                 with PSLVERR
0x030        TRAP_CAUSE     RO   [2:0] cause, [6:4] fault detail, [13:8]
                                 element, [16] WATCH_TAKEN, [17] FP_TAKEN,
                                 [20] SCALAR_VALID (see "Trap record")
0x034        TRAP_POS       RO   [5:0] loop buffer position, [11:8] command
                                 FIFO slot, [16] FROM_BUFFER
0x038        TRAP_SCALAR    RO   Saved element operand of the trapping
                                 instruction, 0 unless SCALAR_VALID
0x040+12n    LOOPn          RO   Committed loop level n (0 outermost): +0
                                 [15:0] remaining, [16] active; +4 [5:0] start;
                                 +8 [5:0] last entry
0x064        FILL           RO   [6:0] committed loop buffer fill position,
                                 [8] filling
0x100+12n    An             RO   Committed a_n: +0 ADDR, +4 BASE, +8 LENGTH
0x200+16n    PROTn          RW   Region n: +0 BASE, +4 LIMIT (exclusive), +8
                                 [0] enable, [1] deny load, [2] deny store
0x240+16n    WATCHn         RW   Watchpoint n: +0 ADDR, +4 MASK (address bits
                                 compared where MASK is 1), +8 [0] enable,
                                 [1] on load, [2] on store
0x280+4n     COUNTn         RO   Utilization counters, n from 0 to 10 (below)
0x2C0        COUNT_CTRL     RW   [0] FREEZE, [1] CLEAR (write 1 to clear, reads
                                 as 0)
============ ============== ==== ===============================================

STATUS bits

============= ==================================================================
Bit           Set when
============= ==================================================================
BUSY          A command is in the command FIFO (commands kept for resume
              included), a loop is active in the run-ahead state, an entry or
              an abort is in progress, or a dispatched instruction or older
              work is still in flight. While trapped or halted BUSY is high
              until QUIESCENT rises, and after that while a command is kept or
              LOOP0 is active
IDLE          Not BUSY, and not halted or trapped
TRAPPED       A trap with cause 1 to 4 was taken and the unit has not resumed
              or been aborted. Low during entry
HALTED        A halt was taken and the unit has not resumed or been aborted.
              Low during entry
QUIESCENT     No dispatched instruction is still in flight and the store
              buffer is empty. While the unit runs, the command FIFO must be
              empty too. Halted or trapped, the commands kept for resume do
              not count: QUIESCENT rises once everything allowed before the
              squash has landed (see "Entry") and stays high until resume or
              abort
RESULT_WAIT   Dispatch waits for a result slot
============= ==================================================================

Utilization counters. Each COUNTn is 32 bits wide, counts one event per cycle
in which its event is seen, and stops at 0xFFFFFFFF until it is cleared. A
group is taken by a unit in the cycle the unit accepts the group's operands.

====== ============= ===========================================================
n      Name          Counts cycles in which
====== ============= ===========================================================
0      CYCLES        Always
1      MAC_Q31       nvp_mac takes a group of a Q31 fixed-point instruction (any
                     function)
2      MAC_Q15       nvp_mac takes a group of a Q15 fixed-point instruction
3      FMA           The binary32 unit takes a group
4      ROT           The rotator takes a group
5      PERM          The permute unit takes a group
6      LOAD          nvp_lsu takes a group of a load
7      STORE         nvp_lsu takes a group of a store
8      STALL_ISSUE   An instruction other than SYNC waits at dispatch because
                     the dispatch window does not take it
9      STALL_SYNC    A SYNC waits at dispatch for older work to finish
10     STALL_RESULT  An instruction waits at dispatch for a result slot
                     (STATUS.RESULT_WAIT)
====== ============= ===========================================================

A write to COUNT_CTRL takes effect from the cycle after its access phase. With
CLEAR set every counter restarts from 0 and counts the events of that cycle
onwards. FREEZE set stops every counter in the same cycle, and FREEZE clear
lets them all count again. A write with both bits set leaves the counters at 0
and frozen. A read of COUNTn returns the events of the cycles up to two
cycles before its access phase, so a frozen set of counters reads as one
snapshot. The counters reset to 0 with FREEZE clear, and they can be written
at any time. For example, the Q31 MAC utilization of a kernel is COUNT1 divided
by COUNT0, with CLEAR written just before the kernel's first command and FREEZE
once STATUS.IDLE is set.

ERROR bits are set by decode as listed under rejected commands. IRQ_STATUS.IDLE
is set on a rising edge of STATUS.IDLE. Leaving reset is not such an edge. A
sticky bit that is set in the same cycle as a write of 1 clears it stays set.
IRQ_STATUS.ERROR is set whenever an ERROR bit is set.

A group's sticky flags reach FLAGS in the cycle after the group is written into
the register file. For a rotator instruction, which writes two registers, that
is the cycle after the later of the two writes. An APB read of FLAGS whose access
phase is that cycle or later returns them. STATUS.QUIESCENT and STATUS.IDLE
are never reported while a flag is still on its way, so a read of FLAGS after a
read of STATUS that shows either bit returns the flags of every group written
before it.

Concurrency
-----------

- The register file gives at most four group reads per cycle, one per bank. A
  three-source binary32 stream beside a two-source MAC stream asks for five,
  and the older stream is served first. Peak rates of different formats are
  not all available at once.
- Each bank takes one group write per cycle. A binary32 write goes first and
  the other writes go oldest first, so a younger binary32 stream can slow the
  write-back of an older stream of another unit.
- Each bank runs a frame of four cycles, counted by a free-running counter
  from reset. Phase 0 belongs to the AXI slave, used or not, and phases 1 to 3
  to the core, whose accesses are taken a cycle ahead, in phases 0 to 2.
  Within one frame the AXI access to a word therefore comes
  before any core access to it: a core read in the same frame sees the AXI
  write, and an AXI read sees only core writes of earlier frames. Which frame
  carries a given beat is not visible at the ports, so at the ports the order
  of a core access and an AXI access to the same word is free. Every word
  access is atomic. A word that both write holds either the core's word, or
  the core's word with the strobed bytes of the AXI beat on top, never a mix
  of other bytes. The host orders them by waiting for STATUS.QUIESCENT (or
  IDLE) before it reads results over AXI, and by finishing its AXI writes (all
  B responses received) before it sends the commands that read the data.
- Accesses to one word take effect one at a time. Core stores reach the TCM
  in program order, and AXI write beats in the order of their bursts and
  beats, so a word written by several of each ends as its last core store
  with the strobed bytes of every AXI beat that landed after that store on
  top. An AXI read never returns an older core value of a word than an
  earlier AXI read of it did, nor an older value that AXI wrote.
- Two elements of one store that address the same word leave the higher
  element in it, as stated under "Memory order". An AXI read between the two
  writes may return the lower element.
- An AXI read and an AXI write to the same address, both in progress, are
  ordered freely. The master orders them by waiting for the write response.
- APB writes to MODE, FLAGS, PROTn and WATCHn are refused while running, so
  they never meet an instruction in flight. CTRL, IRQ_EN, IRQ_STATUS and
  ERROR may be written at any time. A mode change by instruction reaches every
  younger instruction and no older one, because each instruction carries the
  modes in effect when it was fetched.
- Two commands meet only through the command FIFO, in arrival order. A result
  leaves the result FIFO in program order.

Limits
------

- Result slots: at most ID.SLOTS results outstanding.
- Circular addressing: ``8 * |stride| <= LENGTH``, ``|post-modify| <= LENGTH``
  and the address inside the buffer.
- Four group reads per cycle across all units.
- Loops: three levels, the outermost body at most 64 entries, counts up to
  65,535.

Reset
-----

While ``rst_ni`` is low, and until the synchronizer releases the internal
reset two rising clock edges after ``rst_ni`` rises, ``cmd_ready_o``,
``pready_o``, ``res_valid_o``, ``irq_o`` and every AXI ready and valid output
are low. Reset discards every queued command and result and returns all
control state to its reset value. What it leaves in the registers, the
accumulators, the loop buffer and the TCM is given under "Architectural
state".

Every ready output comes from a flop that the internal reset clears.
``s_axi_wready_o`` waits for an AW handshake (see "AXI4 slave"), and the other
readies set at the first rising edge after the internal reset ends. Counting the
rising edges of ``clk_i`` from the first one at which the synchronizer sees
``rst_ni`` high, the internal reset ends at edge 2, ``cmd_ready_o``,
``pready_o``, ``s_axi_awready_o`` and ``s_axi_arready_o`` rise after edge 3,
and the first command transfer, the first APB access phase and the first AW
and AR handshakes complete at edge 4, and the first W beat at edge 5. No
transfer completes at an earlier edge.
