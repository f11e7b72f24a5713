Elliptic-curve engine
=====================

The elliptic-curve engine computes the classical half of a hybrid key
exchange: the public key k·G of an ephemeral key pair (KEYGEN) and the shared
secret k·P from a peer's public key (ECDH), on P-256, P-384 and X25519. It is
a block of its own, with its top ``ond_ec_top``, package ``ond_ec_pkg`` and
file list ``rtl/ond_ec.f``, and it instantiates none of the lattice engine's or
the sampler's units. It shares their clock, reset style, house style and
common leaf modules (prefix adder, SECDED, RAM wrapper, FIFO, assertion
macros).

The engine never releases a result that a fault has touched. Every field
operation is checked by a residue code, every stored row carries SECDED over
its data and its row address, the sequencing state runs in two copies that are
compared every cycle, and the ladder's state is checked against the input
point before anything is released.

Function
--------

==========  ==========================================  =================  ==============
curve       field prime p                               operations         result
==========  ==========================================  =================  ==============
P-256       2^256 - 2^224 + 2^192 + 2^96 - 1            KEYGEN, ECDH       affine x and y
P-384       2^384 - 2^128 - 2^96 + 2^32 - 1             KEYGEN, ECDH       affine x and y
X25519      2^255 - 19                                  KEYGEN, ECDH       u
==========  ==========================================  =================  ==============

- KEYGEN computes k·G (NIST) or X25519(k, 9). ECDH computes k·P from the point
  in POINT_X and POINT_Y (NIST) or X25519(k, u) with u in POINT_X.
- NIST curves: the scalar must satisfy 1 <= k <= n - 1, or the operation ends
  with BAD_SCALAR. For ECDH the point is validated in full as in SP 800-56A:
  both coordinates below p and y^2 = x^3 - 3x + b, or the operation ends with
  BAD_POINT. Both curves have cofactor 1, so no order check is made.
- X25519 follows RFC 7748. The scalar is clamped by the engine (bits 0 to 2
  cleared, bit 254 set, bit 255 cleared), bit 255 of u is ignored, and a u in
  [p, 2^255) is reduced mod p. An all-zero output ends the operation with
  ZERO_RESULT, as the RFC permits.
- Operands and results are little-endian 32-bit words, word 0 least
  significant. P-256 and X25519 use words 0 to 7 of each window, and words 8 to
  11 are then ignored on input and read zero in the results. Byte-string
  encodings are the software's job.
- One operation runs at a time. Each command runs a fixed program, so its
  cycle count never depends on the scalar or the point (target E2). It can
  move by a few cycles with the entropy words, because the randomizers are
  drawn by rejection.

Ports
-----

One clock domain (``clk_i``) with one asynchronous active-low reset
(``rst_ni``). While ``rst_ni`` is low every valid and ready output and
``irq_o`` are low, so no port accepts a transfer while the block is in reset.

``rst_ni`` may be asserted asynchronously but must be released synchronously
to ``clk_i``, within the input delay of the constraints. An AXI4-Lite access
under way when ``rst_ni`` falls gets no response, so the host side must be
reset with the block.

==========================  =====  ===================================================
port                        dir    description
==========================  =====  ===================================================
``clk_i``                   in     clock, 400 MHz target
``rst_ni``                  in     asynchronous reset, active low
``s_axil_*``                --     AXI4-Lite subordinate, 12-bit address, 32-bit data
``entropy_valid_i``         in     entropy word valid
``entropy_ready_o``         out    entropy word taken
``entropy_data_i[31:0]``    in     entropy word
``irq_o``                   out    level interrupt
==========================  =====  ===================================================

The AXI4-Lite port has the usual five channels with the names of the
sampler's (``s_axil_awaddr_i``, ``s_axil_awvalid_i``, ``s_axil_awready_o``,
``s_axil_wdata_i``, ``s_axil_wstrb_i``, ``s_axil_wvalid_i``,
``s_axil_wready_o``, ``s_axil_bresp_o``, ``s_axil_bvalid_o``,
``s_axil_bready_i``, ``s_axil_araddr_i``, ``s_axil_arvalid_i``,
``s_axil_arready_o``, ``s_axil_rdata_o``, ``s_axil_rresp_o``,
``s_axil_rvalid_o``, ``s_axil_rready_i``). Address bits 1:0 are ignored. One
read and one write may be outstanding at a time; the order between a read and
a write issued together is free, except that a read of STATUS never returns
a value older than a write whose response has already been given.

Registers
---------

========  ===========  ======  ==============  ===============================================
offset    name         access  reset           fields
========  ===========  ======  ==============  ===============================================
0x000     ID           RO      0x45430101      "EC" and the release, 1.1
0x004     CTRL         RW      0               0 START (W), 1 ABORT (W), 2 CLEAR (W),
                                               3 RETRY_EN (RW)
0x008     COMMAND      RW      0               3:0 CURVE, 11:8 OPERATION
0x00C     STATUS       RO      0               0 BUSY, 1 DONE, 2 SUCCESS, 7:4 ERROR,
                                               9:8 ATTEMPT, 12 READY
0x010     FAULT_CAUSE  RO      0               3:0 FIRST, 30:16 SEEN
0x014     OP_COUNT     RO      0               operations ended
0x018     FAULT_COUNT  RO      0               attempts ended by a detection
0x01C     IRQ_STATUS   RW1C    0               0 DONE, 1 ERROR
0x020     IRQ_ENABLE   RW      0               0 DONE, 1 ERROR
0x100     SCALAR       WO      0               twelve words, read zero
0x140     POINT_X      RW      0               twelve words
0x180     POINT_Y      RW      0               twelve words
0x1C0     RESULT_X     RO      0               twelve words
0x200     RESULT_Y     RO      0               twelve words
========  ===========  ======  ==============  ===============================================

Word w of a window is at its offset plus 4w. Every other address reads zero
with SLVERR, and a write to it is dropped with SLVERR. Unused register bits
read zero and ignore writes.

- CTRL: START, ABORT and CLEAR act on a write of one and read zero. RETRY_EN
  is kept and reads back.
- COMMAND: CURVE 0 is P-256, 1 is P-384 and 2 is X25519. OPERATION 0 is
  KEYGEN and 1 is ECDH. Other values are reserved. The fields read back as
  written.
- STATUS: BUSY is set from an accepted START or CLEAR until its last scrub
  ends. DONE, SUCCESS and ERROR are cleared by START and CLEAR and set when an
  operation ends. BUSY falls in the cycle in which DONE rises, so every STATUS
  read after a START shows one of the two. ATTEMPT is 1 during and after a
  first attempt and 2 during and after a retry. READY is set once the register
  file has been cleared after reset and no operation or CLEAR is running, that
  is, when the windows can be reached.
- FAULT_CAUSE: FIRST is the detector class of the first detection of the most
  recent operation (table below); SEEN has bit 16 + c set for every class c
  that fired in it. Both are cleared by START and CLEAR.
- OP_COUNT counts operations ended with any outcome, BAD_COMMAND included.
  FAULT_COUNT counts attempts ended by a detection. Both wrap at 2^32 and are
  cleared only by reset.
- IRQ_STATUS: DONE is set when an operation ends with success and ERROR when
  it ends with any error. ``irq_o`` is the OR of IRQ_STATUS AND IRQ_ENABLE.

An access is answered as follows.

===========================================================  ===========================================
access                                                       outcome
===========================================================  ===========================================
CTRL with START while idle                                   operation starts (or ends at once with
                                                             BAD_COMMAND), OKAY
CTRL with START or CLEAR, with or without ABORT, while BUSY  SLVERR, no field changes, nothing aborted
CTRL with START and CLEAR together while idle                SLVERR, no field changes
CTRL with ABORT while BUSY with an operation                 operation aborted, OKAY
CTRL with ABORT while idle or clearing                       no effect, OKAY
COMMAND write while BUSY                                     SLVERR, no change
window write while BUSY or not READY                         SLVERR, no change
window read while BUSY or not READY                          zero, OKAY
write to SCALAR, POINT_X or POINT_Y                          the word (bytes by WSTRB) is written, OKAY
write to RESULT_X or RESULT_Y                                SLVERR, no change
write to ID, STATUS, FAULT_CAUSE, OP_COUNT or FAULT_COUNT    OKAY, no change
read of SCALAR                                               zero, OKAY
read of RESULT when the last operation did not succeed       zero, OKAY
read with a double error in the word's row                   zero, SLVERR
write with a double error in the word's row                  SLVERR, no change
===========================================================  ===========================================

A CTRL write that arrives in the cycle in which BUSY falls is held for that
cycle and then taken as while idle.

Window accesses go through the register file's host port only while the
engine is idle. A word write is a read-modify-write of its 128-bit row and
updates the element's residue.

Outcomes
--------

=====================================================================  ==============================================
case                                                                   outcome
=====================================================================  ==============================================
START with a reserved curve or operation                               nothing run, every element cleared as by
                                                                       CLEAR, then DONE, ERROR BAD_COMMAND
NIST scalar 0 or >= n                                                  ERROR BAD_SCALAR
NIST ECDH point with a coordinate >= p or not on the curve             ERROR BAD_POINT
X25519 all-zero output, every low-order u included                     ERROR ZERO_RESULT, results zero
detection                                                              ERROR FAULT with FAULT_CAUSE, retried once
                                                                       when RETRY_EN is set
double error in an operand element (SCALAR, POINT) read by the engine  ERROR FAULT, cause ECC, never retried
ABORT                                                                  in-flight operations dropped, every element
                                                                       cleared, DONE with ERROR ABORTED within 500
                                                                       cycles of the write response
entropy port idle                                                      the operation waits, with no fault; ABORT
                                                                       still works
reset                                                                  every element, register and counter cleared;
                                                                       an access in the first cycle after reset is
                                                                       served (a window access once READY is set)
=====================================================================  ==============================================

ERROR codes: 0 none, 1 BAD_COMMAND, 2 BAD_SCALAR, 3 BAD_POINT, 4 ZERO_RESULT,
5 FAULT, 6 ABORTED.

After every operation, whatever its outcome, the scalar, the operands and
every working element are cleared to zero. The result elements are kept on
success and cleared on any error. STATUS shows DONE only after this clearing.
CLEAR while idle clears every element, results included.

Detector classes
----------------

=====  ===========  ==========================================================
class  name         fires when
=====  ===========  ==========================================================
1      MUL          a product breaks its residue identity
2      ADD          an adder result breaks its residue identity
3      LOAD         the words a unit loaded do not match their stored residue
4      ECC          a read finds a double error or the row of another address
5      WRITE_ADDR   the two copies of a result's write address differ
6      SEQUENCER    the two sequencer copies differ
7      SCALAR       the used-scalar record differs from the scalar
8      COHERENCE    the ladder's two points are not P apart
9      INVERSE      Z times its inverse is not one
10     OUTPUT       the NIST output is off the curve, or u·Z0 differs from X0
11     CONVERSION   the input point converted back differs from the operand
12     READBACK     a result slot read back differs from the checked value
13     WATCHDOG     no progress for 1,024 counted cycles
14     ENTROPY      the entropy unit's two state copies differ
=====  ===========  ==========================================================

Every detection ends the attempt. Operations in flight are dropped, the result
and working elements are cleared, FAULT_COUNT counts, and with RETRY_EN set
the operation runs once more from the kept operands with fresh randomizers.
The engine is ready for the next START, or has started its retry, within 500
cycles of the detection (target E4).

The watchdog counts a cycle only while progress is possible: an instruction
waits to issue, or an operation is owed a write-back, and the entropy unit is
not waiting on an idle entropy port. It restarts at every issue, write-back
and entropy word taken. A long entropy stall is therefore never a fault, and
an entropy unit that stops taking offered words is one.

Field arithmetic
----------------

Elements are held in Montgomery form with R = 2^(32s), s = 8 words for P-256
and X25519 and s = 12 for P-384, and every unit's output lies in [0, p). Inputs
are converted by a product with R^2 mod p and results by a product with 1.

Every element carries its residue mod M = 2^17 - 1. Word i has weight
2^(32i mod 17), so the residue of an element is the sum of its words rotated
by 32i mod 17 bits. A multiplier result r = T - cp, with T = (a·b + q·p)/R and
q the sum of the quotient digits m_i·2^(32i), is checked by

  res(a)·res(b) + res(q)·res(p) = (res(r) + c·res(p))·res(R)  (mod M)

and an adder result by res(r) = res(a) ± res(b) ∓ c·res(p) (mod M), with c the
correction taken. The predicted side uses the residues stored with the
operands. A unit that loads an operand also recomputes the residue of the
words read and compares it with the stored one.

Register file
-------------

The register file holds 42 elements of up to 384 bits, element e at rows 3e to
3e + 2 of two 1R1W RAM copies (126 rows of 128 bits and 9 check bits), written
together, so it has two read ports and one write port. Each row's check bits
cover its data and its 7-bit row address and are formed where the data is
produced. A single error is corrected on every read; a double error or a row
read at the wrong address is reported. Residues are kept in registers beside
the RAMs, one per element; the five host elements keep the residue of words 8
to 11 apart, so that a 256-bit operation sees the residue of words 0 to 7.

==========  =================================================================
element     use
==========  =================================================================
0           SCALAR (host)
1           POINT_X (host)
2           POINT_Y (host)
3           RESULT_X (host, read-only)
4           RESULT_Y (host, read-only)
5 to 41     working elements and constants of the programs
==========  =================================================================

The write port is shared by fixed priority: multiplier, adder, entropy unit,
sequencer (constants), scrub, host. The multiplier is never held. The two
write address copies of every row are compared at the port.

Programs
--------

A program is a list of instructions in a constant table; the program of a
curve and command starts at its entry in the table. Instructions issue in
order. An instruction is held while an earlier one still has to write one of
its sources or its destination (the compare flags count as an element).
Issuing an instruction reads its operands over s/4 cycles on both read ports.

=============  =========================================================
instruction    action
=============  =========================================================
MUL d, a, b    d = a·b/R mod p
ADD d, a, b    d = a + b mod p
SUB d, a, b    d = a - b mod p
REDUCE d, a    d = a mod p for a < 2p; X25519 clears bit 255 first
CLAMP d, a     d = a clamped as an X25519 scalar
COPY d, a      d = a
CSWAP a, b     a and b exchanged when the swap bit is set
CMP a, b       flags lt = (a < b), eq = (a == b), as integers
ZERO a         flags lt = 0, eq = (a == 0)
CONST d, k     d = constant k of the curve
RAND d         d = a randomizer from the entropy unit, 1 <= d < p
SCALAR a, i    scalar register = a, next bit i
SCALAR_CHECK   used-scalar record compared with a
BIT            next scalar bit taken; swap bit = bit XOR previous bit
BIT_FINAL      swap bit = previous bit, for the closing swap
LOOP n         the body up to ENDLOOP runs n times
ENDLOOP        end of the loop body
JUMP t         continue at t
CHECK c        end the operation unless the flags meet condition c
RELEASE        wait for every write-back, then end with success
=============  =========================================================

Each program clears the result elements, loads the curve constants, checks the
command's scalar (NIST range, X25519 clamp), reduces or validates the input
point, converts it into Montgomery form in working elements (the operand
elements are never written, so a retry starts from them), converts it back by
a product with 1 and compares. It then randomizes the projective starting
points with two randomizers, runs the ladder over a fixed number of bits
(256, 384, or bits 254 to 0 for X25519) with the swap done on data, checks the
coherence of the two points and the used-scalar record, inverts Z by a fixed
addition chain and checks Z·Z^-1 = 1, checks the output, converts the result
out of Montgomery form into the result elements, reads each back, converts it
into Montgomery form again and compares it with the checked value, and
releases. The NIST ladder uses the complete formulas for a = -3 of Renes,
Costello and Batina, "Complete addition formulas for prime order elliptic
curves" (Algorithms 4 and 6); X25519 uses the ladder step of RFC 7748,
section 5.

Unit interfaces
---------------

The types are those of ``ond_ec_pkg``. Every unit has ``clk_i`` and
``rst_ni``; the datapath units also take ``curve_i`` (``curve_e``), stable
while an operation runs, and ``flush_i``, after whose first cycle a unit holds
no operation, raises no detection and requests no write until it is issued
again. A row the register file had already taken is still written, so the
write-back of an element owed when the flush rose can still be reported in the
first cycles of the flush.

Reads. The sequencer drives ``rd_req_t`` on the read ports; the rows of one
instruction's operands are requested in consecutive cycles, rows 0 to s/4 - 1,
and never interleaved with another instruction's. The register file answers on
``rd_rsp_a`` and ``rd_rsp_b`` in request order, with the corrected data, the
requester's target and the stored residue of the element. A unit takes the
rows whose target is its own, in the order they arrive after its issue.

Writes. A producer offers ``wr_req_t`` rows and holds each until
``wr_ready``. The check bits are those of ``ond_ec_row_enc`` over
``row_address(elem, row)`` and the data, formed ahead of any register of the
write port. The last row of an element carries its residue. The register file
reports each element written whole on ``wb_o``; the adder reports flags on
``flags_o``, which count as the write-back of ``ElemFlags``.

==================  ===========================================================
unit                ports beyond clock, reset, curve and flush
==================  ===========================================================
``ond_ec_regs``     AXI4-Lite; ``host_req_o``, ``host_ready_i``, ``host_rsp_i``
                    to the register file; ``start_o``, ``command_o``,
                    ``abort_o``, ``clear_o``, ``retry_en_o`` to the checker;
                    ``status_i`` from the checker; ``irq_o``
``ond_ec_rf``       ``rd_req_i``, ``rd_rsp_a_o``, ``rd_rsp_b_o``; ``mul_wr_i``,
                    ``add_wr_i``, ``rng_wr_i``, ``seq_wr_i`` with their
                    ``*_wr_ready_o``; ``wb_o``; ``host_*``; ``scrub_i``,
                    ``scrub_done_o``; ``ready_o``; ``ecc_error_o``,
                    ``operand_error_o``, ``wr_addr_error_o``
``ond_ec_mul``      ``issue_i`` (``mul_issue_t``), ``ready_o``, ``rd_rsp_a_i``,
                    ``rd_rsp_b_i``, ``wr_o``, ``busy_o``, ``residue_error_o``,
                    ``load_error_o``
``ond_ec_add``      ``issue_i`` (``add_issue_t``), ``ready_o``, ``rd_rsp_a_i``,
                    ``rd_rsp_b_i``, ``wr_o``, ``wr_ready_i``, ``flags_o``,
                    ``busy_o``, ``residue_error_o``, ``load_error_o``
``ond_ec_rng``      ``entropy_*``; ``issue_i`` (``rng_issue_t``), ``ready_o``,
                    ``wr_o``, ``wr_ready_i``, ``waiting_o``, ``taken_o``,
                    ``error_o``
``ond_ec_seq``      ``start_i``, ``command_i``; ``rd_req_o``, ``rd_rsp_a_i``;
                    ``mul_issue_o``, ``mul_ready_i``, ``add_issue_o``,
                    ``add_ready_i``, ``rng_issue_o``, ``rng_ready_i``;
                    ``seq_wr_o``, ``seq_wr_ready_i``; ``wb_i``, ``flags_i``;
                    ``end_o`` (``seq_end_t``); ``compare_error_o``,
                    ``scalar_error_o``; ``waiting_o``, ``outstanding_o``,
                    ``progress_o``
``ond_ec_check``    ``start_i``, ``command_i``, ``abort_i``, ``clear_i``,
                    ``retry_en_i`` from the registers; ``detect_i``
                    (``detect_t``), ``operand_error_i``; ``seq_end_i``;
                    ``waiting_i``, ``outstanding_i``, ``progress_i``,
                    ``rng_waiting_i``, ``entropy_valid_i``, ``entropy_taken_i``;
                    ``seq_start_o``, ``flush_o``, ``scrub_o``,
                    ``scrub_done_i``, ``rf_ready_i``; ``status_o``
==================  ===========================================================

Side channels
-------------

The cycle count and every register-file address are independent of the scalar
and the point, and the projective coordinates are randomized per operation.
The engine is not masked, so it is not protected against higher-order or
profiled power analysis.
