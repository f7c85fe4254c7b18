Nyssa-VPU interface specification
==================================

Nyssa-VPU is an eight-lane vector DSP that sits beside a host core. The host
pushes 64-bit instructions with two 32-bit scalars into the command port, and
the unit runs them in program order against 32 vector registers of 64 elements
and 128 KiB of tightly coupled memory (TCM). A DMA engine reaches the TCM
through a 64-bit AXI4 slave. Control, status, trap state and counters sit on
APB. This document is what a user, a verification engineer or the reference
model needs. How the units do it is in the architecture document.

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

AXI4 slave (64-bit data, 32-bit address, 4-bit ID). All AXI4 channel signals
are present: ``s_axi_aw*`` (id, addr, len, size, burst, lock, cache, prot, qos,
valid, ready), ``s_axi_w*`` (data, strb, last, valid, ready), ``s_axi_b*``
(id, resp, valid, ready), ``s_axi_ar*`` (as aw) and ``s_axi_r*`` (id, data,
resp, last, valid, ready). The address selects a byte of the TCM, and bits 31
to 17 must be zero. The AXI4 slave is not built in this release: its ready
outputs are held low and its valid outputs are held low.

Host interrupts

==================== ===== ====== ===============================================
Port                 Dir   Width  Meaning
==================== ===== ====== ===============================================
``irq_o``            out   1      Level interrupt to the host: IRQ_STATUS and
                                  IRQ_EN have a common bit set
``irq_req_i``        in    1      Host interrupt request, a level sampled every
                                  cycle
==================== ===== ====== ===============================================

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
TCM                         128 KiB, byte addressed, 32-bit words
=========================== ====================================================

Reset values: VL 64, rounding half-even, saturation on, binary32 round to
nearest even, flush-to-zero off, traps disabled, all address registers zero,
no loop active, flags clear. Vector registers, accumulators, the loop buffer and
the TCM are not reset and hold unknown values until written.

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
22        POSTMOD   1: add S1 to AR.ADDR (control unit and loads and stores)
21        WB        MAC: also write the rounded accumulator to VD
20:15     SHIFT     Extra right shift of an accumulator or product
14        Q15       Fixed-point format: 0 Q31, 1 Q15 pair
13:12     AMODE     Load and store addressing: 0 unit stride, 1 strided,
                    2 indexed, 3 undefined
11        CIRC      Circular addressing within [BASE, BASE+LENGTH)
10:7      LOG2N     Rotator: N = 2^LOG2N for rotation by index
6:0       IMM       Small immediate (loop body length, slide amount, element)
========= ========= ============================================================

An undefined encoding is one whose UNIT is 6 or 7, whose FUNC is not listed
below, whose SRC is 3, whose AMODE is 3, or which breaks a rule of its own
table (a LOOP body length of 0 or over 64, a SETVL value of 0 or over 64).

Rejected commands
-----------------

A command that decode rejects still takes its place in the command FIFO, as a
NOP, so that the body lengths of the loops around it stay correct. Decode sets
the matching bit of ERROR and IRQ_STATUS.ERROR. The rejected command has no
other effect. Rejections are:

- an undefined encoding (ERROR.UNDEFINED);
- a LOOP that would open a fourth level (ERROR.NESTING);
- a LOOP whose body would make the outermost body longer than 64 entries
  (ERROR.BODY);
- a LOOP whose body ends past the body of the loop around it (ERROR.OVERLAP).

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
2         SETVL   VL = S0[6:0], which must be 1 to 64
3         SETMODE Rounding, saturation, binary32 rounding, flush-to-zero and
                  trap enables from S0, in the MODE register layout. VL is not
                  changed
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
ones. Looping adds no cycle.

Post-modify and circular addressing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With POSTMOD an instruction adds the signed S1 to AR.ADDR after its own use of
it. With CIRC as well the result wraps into [BASE, BASE+LENGTH):

``ADDR' = ADDR + S1 - LENGTH`` if that is at or above ``BASE + LENGTH``,
``ADDR + S1 + LENGTH`` if ``ADDR + S1`` is below ``BASE``, else ``ADDR + S1``.

The circular bound is the specification's rule: ``|S1| <= LENGTH``, and for
loads and stores also ``8 * |stride| <= LENGTH``, with ADDR inside the buffer.
Post-modify takes effect for younger instructions as soon as they are fetched,
and is part of the committed state when the instruction commits.

Fixed-point instructions (UNIT 1)
---------------------------------

Operand a is element i of VS1. Operand b is element i of VS2 (SRC 0), S0
(SRC 1), or element ``AR.ADDR[5:0]`` of register ``VS2 + AR.ADDR[7:6]``
(SRC 2, the register number wraps at 32). An element operand is read once, with
the first group the instruction issues, and is the same value for every
element. Operand c is element i of VS3.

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
shifts x right by ``F + SHIFT`` bits, where F is 31 (Q31) or 15 (Q15), rounds
by the rounding mode, then saturates or wraps to 32 (Q31) or 16 (Q15) bits.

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

With CIRC (unit stride and strided only) every address is wrapped into
[BASE, BASE+LENGTH), as for post-modify. The bound is ``8 * |stride| <=
LENGTH`` and X inside the buffer. CIRC with indexed addressing is undefined.

Each group is checked as a whole before any of its data moves. An element
fails if its address is not a multiple of 4 (alignment), lies outside the TCM
(range), is refused by an enabled protection region, or breaks the circular
bound. The first failing element of the group is reported. Trap taking is not
built in this release (see the README), so a failing check stops the unit.

Post-modify with POSTMOD adds S1 to AR.ADDR (circular with CIRC).

Memory order. Loads and stores of the unit take effect in program order as
seen by the unit itself. Every word access is atomic.

Scalar results
--------------

GETA and RET produce one 32-bit result each. A result takes a slot of the
result FIFO when its instruction is dispatched and becomes visible on the
result port when the instruction commits. The FIFO has the number of slots
given in ID.SLOTS (8). The host must have at most that many result-producing
commands outstanding, counted from the command transfer to the result
transfer. When every slot is taken, dispatch waits and STATUS.RESULT_WAIT is
set. A host that stops reading results never blocks commit.

Register map
------------

All registers are 32 bits wide at word-aligned offsets. A read of an offset not
listed returns 0. A write to a read-only or unlisted offset has no effect and
returns no error. "Running" means that the unit is neither idle, halted nor
trapped. Writes to MODE, FLAGS, the protection regions and the watchpoints are
refused with PSLVERR while the unit is running, and then have no effect.

============ ============== ==== ===============================================
Offset       Name           Acc  Contents
============ ============== ==== ===============================================
0x000        ID             RO   [31:16] 0x4E56, [15:12] version 1, [7:0] SLOTS
0x004        CTRL           WO   [0] HALT, [1] RESUME, [2] ABORT: write 1 to
                                 request
0x008        STATUS         RO   [0] BUSY, [1] IDLE, [2] TRAPPED, [3] HALTED,
                                 [4] QUIESCENT, [5] RESULT_WAIT
0x00C        ERROR          W1C  [0] UNDEFINED, [1] NESTING, [2] BODY,
                                 [3] OVERLAP
0x010        FLAGS          W1C  [0] invalid, [1] overflow, [2] underflow,
                                 [3] inexact, [4] saturation
0x014        IRQ_EN         RW   [0] TRAP, [1] HALT, [2] IDLE, [3] ERROR
0x018        IRQ_STATUS     W1C  Same bits as IRQ_EN
0x020        MODE           RW   [6:0] VL, [8:7] RND, [9] SAT, [11:10] FRM,
                                 [12] FTZ, [13] TRAP_OVF, [14] TRAP_INV
0x030        TRAP_CAUSE     RO   [2:0] cause, [6:4] fault detail, [13:8]
                                 element
0x034        TRAP_POS       RO   [5:0] loop buffer position, [12:8] command
                                 FIFO slot, [16] from buffer
0x038        TRAP_SCALAR    RO   Saved element operand of the trapping
                                 instruction
0x040+12n    LOOPn          RO   Committed loop level n (0 outermost): +0
                                 [15:0] remaining, [16] active; +4 [5:0] start;
                                 +8 [5:0] last entry
0x058        FILL           RO   [6:0] committed loop buffer fill position,
                                 [8] filling
0x100+12n    An             RO   Committed a_n: +0 ADDR, +4 BASE, +8 LENGTH
0x200+16n    PROTn          RW   Region n: +0 BASE, +4 LIMIT (exclusive), +8
                                 [0] enable, [1] deny load, [2] deny store
0x240+16n    WATCHn         RW   Watchpoint n: +0 ADDR, +4 MASK (address bits
                                 compared where MASK is 1), +8 [0] enable,
                                 [1] on load, [2] on store
0x280+4n     COUNTn         RO   Utilization counters (not built)
============ ============== ==== ===============================================

STATUS bits

============= ==================================================================
Bit           Set when
============= ==================================================================
BUSY          A command is queued or any instruction is in flight
IDLE          Not BUSY, and not halted or trapped
TRAPPED       A trap was taken and not yet resumed (not built)
HALTED        A debug halt was taken and not yet resumed (not built)
QUIESCENT     Every committed load, store and arithmetic has landed and the
              store buffer is empty
RESULT_WAIT   Dispatch waits for a result slot
============= ==================================================================

ERROR bits are set by decode as listed under rejected commands. IRQ_STATUS.IDLE
is set on a rising edge of STATUS.IDLE. IRQ_STATUS.ERROR is set whenever an
ERROR bit is set.

Concurrency
-----------

- The register file gives at most four group reads per cycle, one per bank. A
  three-source binary32 stream beside a two-source MAC stream asks for five,
  and the older stream is served first. Peak rates of different formats are
  not all available at once.
- An APB write to a refused register while running has no effect, so its
  order against in-flight instructions cannot matter.
- Two commands meet only through the command FIFO, in arrival order.

Reset
-----

While ``rst_ni`` is low, and until the synchronizer releases the internal
reset two rising clock edges after ``rst_ni`` rises, ``cmd_ready_o``,
``pready_o``, ``res_valid_o``, ``irq_o`` and every AXI ready and valid output
are low. Reset discards every queued command and result and returns all
control state to its reset value. The contents of registers, accumulators,
the loop buffer and the TCM are not reset. The first transfer on any port can
take place in the first cycle after the internal reset ends.
