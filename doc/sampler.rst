Masked sampler
==============

The masked sampler turns a hash stream (the output of a PRF such as SHAKE256
over a seed and a nonce) into the secret and noise polynomials of a lattice
scheme by the centered binomial distribution. It never holds an unmasked input
bit or output coefficient. The stream arrives as two Boolean shares and each
coefficient leaves as two arithmetic shares mod q. It is a block of its own,
with its own top ``ond_smp_top``, package ``ond_smp_pkg`` and file list
``rtl/ond_sampler.f``. It shares the engine's house style and common leaf
modules and instantiates none of the engine's units.

Function
--------

For a polynomial with parameters (n, eta, q), coefficient i is

.. code-block:: none

   c[i] = (sum of stream bits 2i*eta .. 2i*eta+eta-1)
        - (sum of stream bits 2i*eta+eta .. 2i*eta+2*eta-1)   mod q, in [0, q)

where stream bit 8k+m is bit m of stream byte k. A 64-bit beat carries stream
bytes 8j to 8j+7, byte 8j in bits 7:0. The stream bit is the XOR of the same
bit of ``in_share0_i`` and ``in_share1_i``. This is the bit order of
SamplePolyCBD in FIPS 203. One polynomial takes exactly 2*eta*n/64 beats.

===========  ================================================
parameter    values
===========  ================================================
n            256, 512, 1024
eta          2, 3
q            odd, 17 <= q < 2^31, not necessarily prime
===========  ================================================

The output shares of coefficient i satisfy (c0 + c1) mod q = c[i], and each
share lies in [0, q).

Ports
-----

One clock domain (``clk_i``) with one asynchronous active-low reset
(``rst_ni``). While ``rst_ni`` is low every valid and ready output, and
``irq_o``, is low, so no port accepts a transfer while the block is in reset.

``rst_ni`` may be asserted asynchronously but must be released synchronously
to ``clk_i``, within the input delay of the constraints. An AXI4-Lite access
under way when ``rst_ni`` falls gets no response, so the host side must be
reset with the block.

=========================  =====  ================================================
port                       dir    description
=========================  =====  ================================================
``clk_i``                  in     clock, 400 MHz target
``rst_ni``                 in     asynchronous reset, active low
``s_axil_*``               --     AXI4-Lite subordinate, 8-bit address, 32-bit data
``in_valid_i``             in     stream beat valid
``in_ready_o``             out    stream beat taken
``in_share0_i[63:0]``      in     stream beat, Boolean share 0
``in_share1_i[63:0]``      in     stream beat, Boolean share 1
``in_last_i``              in     final beat of a polynomial's stream
``out_valid_o``            out    coefficient valid
``out_ready_i``            in     coefficient taken
``out_share0_o[31:0]``     out    coefficient, arithmetic share 0, in [0, q)
``out_share1_o[31:0]``     out    coefficient, arithmetic share 1, in [0, q)
``out_last_o``             out    beat n of a polynomial, or its closing beat
``out_error_o``            out    the beat belongs to a polynomial that ended in error
``entropy_valid_i``        in     entropy word valid
``entropy_ready_o``        out    entropy word taken
``entropy_data_i[31:0]``   in     entropy word
``irq_o``                  out    level interrupt
=========================  =====  ================================================

The AXI4-Lite port takes one write and one read at a time, and its address and
data channels may arrive in any order. Its ready outputs rise in the second
cycle after reset ends, so an access offered in the first cycle waits one
cycle. Every handshake on the stream and entropy ports follows the valid/ready
rules of AXI4-Stream: a beat offered on ``out_valid_o`` stays, unchanged, until
it is taken.

Registers
---------

All registers are 32 bits wide. Address bits 1:0 are ignored. Reads of
unmapped offsets return 0 with OKAY, and writes to them are ignored. Partial
writes update only the enabled bytes.

=======  ============  ======  ==========  ====================================================
offset   name          access  reset       fields
=======  ============  ======  ==========  ====================================================
0x00     ID            RO      0x4F4E534D  constant
0x04     CTRL          RW      0           [0] ENABLE, [1] ABORT (write 1, reads 0)
0x08     CONFIG        RW      0x00000802  [1:0] ETA, [11:8] LOG2N
0x0C     MODULUS       RW      0x00000D01  [31:0] q
0x10     STATUS        RO      0           [0] BUSY, [1] READY, [6:4] LAST_ERROR
0x14     POLY_COUNT    RO      0           polynomials ended on the output, free running
0x18     ERROR_COUNT   RO      0           errors, free running
0x1C     IRQ_STATUS    W1C     0           [0] DONE, [1] ERROR
0x20     IRQ_ENABLE    RW      0           same bits as IRQ_STATUS
=======  ============  ======  ==========  ====================================================

CONFIG resets to eta 2 and n = 256. Its other bits read 0.

``STATUS.BUSY`` is set while a polynomial has started and its last beat has
not been taken, while input beats are being dropped, and while any beat is on
its way to the output. ``STATUS.READY`` is set while ENABLE is set and the
mask generator is seeded and its FIFOs are filled, so a first input beat can
be taken. ``LAST_ERROR`` holds the code of the most recent error (below), and
an accepted ENABLE clears it.

``POLY_COUNT`` counts every beat with ``out_last_o`` that is taken, with or
without ``out_error_o``. ``ERROR_COUNT`` counts every error: a refused
configuration, and every polynomial whose last beat carries ``out_error_o``.
``IRQ_STATUS.DONE`` is set when a beat with ``out_last_o`` is taken, and
``IRQ_STATUS.ERROR`` on every error. ``irq_o`` is the OR of the
``IRQ_STATUS`` bits enabled in ``IRQ_ENABLE``.

====  ======  ==========================================================
code  name    cause
====  ======  ==========================================================
0     NONE
1     CONFIG  ENABLE written with a configuration out of range
2     SHORT   ``in_last_i`` before the polynomial's last beat
3     LONG    no ``in_last_i`` on the polynomial's last beat
4     ABORT   the polynomial was ended by ABORT
====  ======  ==========================================================

Operation
---------

Software writes CONFIG and MODULUS, then sets ``CTRL.ENABLE``. The write is
checked: ETA must be 2 or 3, LOG2N 8 to 10, and q odd with 17 <= q < 2^31.
When the check passes, ENABLE is set, the uniform source's FIFOs are flushed,
and the mask generator is seeded from the entropy port and the FIFOs refilled
before the first input beat is taken, so no value drawn for another modulus is
ever used. ``STATUS.READY`` rises when that is done.

While ENABLE is set each input packet, up to and including the beat with
``in_last_i``, is one polynomial, and polynomials run back to back. The first
beat of a packet is taken only while ENABLE and READY are set. Every
polynomial gives exactly n output beats, the last with ``out_last_o``, unless
it is aborted. Each polynomial takes a new seed of five entropy words, held
ahead during the previous one. If the entropy port is not valid, the sampler
waits; it never runs on stale, reused or missing randomness.

Where requests meet, the outcome is as follows.

==================================================================  ==========================================================
case                                                                outcome
==================================================================  ==========================================================
ENABLE written with a configuration out of range                    ENABLE stays clear, LAST_ERROR is CONFIG, ERROR_COUNT
                                                                    and IRQ_STATUS.ERROR are set, the write completes OKAY
CONFIG or MODULUS written while ENABLE is set or the block is busy  SLVERR, no change
ENABLE set by a write while ENABLE is clear and the block is busy   SLVERR, no change
ENABLE written 1 while it is already set                            no effect, OKAY
``in_last_i`` before the polynomial's last beat                     every coefficient whose 2*eta bits all arrived goes out
                                                                    as usual; the remaining coefficients go out with zero
                                                                    shares and ``out_error_o``, so the output still has n
                                                                    beats; LAST_ERROR SHORT, ERROR_COUNT, IRQ_STATUS.ERROR
no ``in_last_i`` on the polynomial's last beat                      the n coefficients go out, beat n carries
                                                                    ``out_error_o``, and input beats are taken and dropped up
                                                                    to and including the next ``in_last_i``; LAST_ERROR LONG
ABORT                                                               ENABLE is cleared and no new packet is started. Every
                                                                    polynomial that has started and whose beat n has not been
                                                                    taken ends with one beat of zero shares, ``out_last_o``
                                                                    and ``out_error_o``, after the beat already offered, if
                                                                    any, has been taken. Its other coefficients in flight are
                                                                    dropped and their registers zeroed. If the current input
                                                                    packet has not ended, the rest of it is taken and dropped.
                                                                    LAST_ERROR ABORT, counted once per ended polynomial
ABORT and ENABLE written 1 in the same write                        as ABORT
ENABLE cleared while busy                                           takes effect after the current polynomial
entropy port idle                                                   the sampler waits
==================================================================  ==========================================================

When ENABLE is clear and the block is not busy, the mask generator's state
and the FIFOs are cleared. A share register whose stage holds no valid
coefficient loads zero, so no share or mask outlives its polynomial in the
block. The unpacker, the bit adder, the converter and the output buffer each
assert this rule for every one of their stages.

Performance
-----------

With input valid, output ready and entropy valid in every cycle, polynomials
run back to back at one coefficient a cycle. From one polynomial's first input
beat to the next polynomial's first input beat takes at most n + 32 cycles,
for every allowed q and eta (target S1).

Datapath
--------

A coefficient passes five units, one coefficient a cycle once the pipeline is
full. Two polynomials can be in flight at once, so every stage carries a
public control word (``smp_ctrl_t``: valid, polynomial tag, last, error kind,
zero) and every decision follows it. The whole pipeline advances in step on
one enable. It stops while the output buffer is full or while a stage that
holds a coefficient lacks its randomness.

===================  ====================  ==============================================================
unit                 module                function
===================  ====================  ==============================================================
registers            ``ond_smp_regs``      AXI4-Lite registers, configuration check, k and m, status,
                                           counters, interrupt
mask generator       ``ond_smp_prng``      four Trivium instances, 64 bits a cycle each, reseeded from
                                           the entropy port for every polynomial
uniform source       ``ond_smp_uniform``   values uniform mod q for three converter lanes, eight fresh
                                           bits a coefficient, their FIFOs
unpacker             ``ond_smp_unpack``    one gearbox per share from 64-bit beats to 2*eta-bit groups,
                                           packet length check, input drop
masked adder         ``ond_smp_popcount``  y = HW(a) + 3 - HW(b) as three Boolean-shared bits, from
                                           first-order DOM AND gadgets (``ond_smp_and``)
converter            ``ond_smp_b2a``       Boolean to arithmetic mod q of each bit of y, weighted
                                           modular sums, the -3 offset
top                  ``ond_smp_top``       pipeline enable, output buffer, closing beats, zeroization
===================  ====================  ==============================================================

The adder always takes three a bits and three b bits. At eta 2 the third bit of
a and of b is zero in both shares. The b bits are complemented in share 0 only,
so y = HW(a) + 3 - HW(b) lies in [0, 6] for both eta, and the converter
subtracts 3.

For each bit y_j of y, held as b0 (share 0) and b1 (share 1), and a fresh
r_j uniform mod q, the converter forms z_j = (b1 - r_j) mod q from registered
b1 and r_j, and registers it. Then A0_j = b0 ? (1 - z_j) mod q : z_j and
A1_j = b0 ? (q - r_j) mod q : r_j, so A0_j + A1_j = y_j mod q. The output
shares are c0 = (A0_0 + 2 A0_1 + 4 A0_2 - 3) mod q and
c1 = (A1_0 + 2 A1_1 + 4 A1_2) mod q.

A value uniform mod q is made from a (k+2)-bit candidate x, where k is the bit
length of q. The candidate is accepted when x < m*q, with
m = floor(2^(k+2) / q) in 4 to 7, and reduced by conditional subtraction of 4q,
2q and q. Each lane takes two candidates a cycle.

Pipeline
--------

Every register stage below holds one coefficient and its ``smp_ctrl_t``. All
stages load on one enable (``advance``) and hold while it is low. A stage
whose control word is not valid, or marks a zero beat, loads zero into its
share registers.

=====  ===================  ===============================================================
stage  unit                 registers
=====  ===================  ===============================================================
1      unpacker             gearbox of each share (``buf_s0_q``, ``buf_s1_q``, up to 68 bits)
2      unpacker             the coefficient's a and b bits (``group_s0_q``, ``group_s1_q``)
3      masked adder         five gadgets: the carries of the two full adders and the
                            product of their sums, bit 0 of y
4      masked adder         gadget c_a c_b, the refreshed g, c_a ^ c_b
5      masked adder         gadget g (c_a ^ c_b), bit 1 of y, the weight-4 partial
6      converter            y of each share, the three masks r (``mask_q``)
7      converter            z in share 1 (``z_s1_q``), b0 and r delayed
8      converter            A0 and A1 of each bit (``arith_s0_q``, ``arith_s1_q``)
9      converter            A0_0 - 3 and A1_0, twice A_1, twice A_2
10     converter            A_0 + 2 A_1, four A_2
11     converter            c0 and c1 (``sum_s0_q``, ``sum_s1_q``)
12     top                  two-entry output buffer per share (``out_s0_q``, ``out_s1_q``)
=====  ===================  ===============================================================

A coefficient leaves on ``out_valid_o`` 12 cycles after the cycle in which its
packet's first beat is taken, with the output ready. The unpacker gives one
coefficient a cycle. It takes the next beat of a packet in the same cycle in
which it gives the coefficient that leaves fewer than 2*eta bits behind, and
the first beat of the next packet in the cycle in which it gives the last
coefficient of the current one, so polynomials follow each other without a gap.

The pipeline waits in two cases:

* The output buffer holds two beats. This is judged from the buffer's own
  registers, so ``out_ready_i`` never reaches the enable in the same cycle.
  With ``out_ready_i`` high in every cycle the buffer holds at most one beat
  and the pipeline never waits on it.
* Stage 2 holds a coefficient and the eight fresh bits are not there, or
  stage 5 holds a coefficient and not all three masks are there. Zero beats
  take no randomness.

Within a packet, ``in_ready_o`` is high only when fewer than 2*eta bits will
be left in the gearbox at the end of the cycle. The unpacker never takes a
first beat while ENABLE or READY is clear, while input beats are being
dropped, or while the polynomial tag it would use still belongs to an open
polynomial. A polynomial is open from its first beat until its beat with
``out_last_o`` is taken. Tags alternate, so at most two polynomials are open.
At n of 256 and more a tag is always free by the time it is needed.

Randomness control
------------------

The top holds its own copy of the configuration, taken when ENABLE is
accepted, because a polynomial may still run after ENABLE is cleared.

* The uniform source is flushed in the cycle ENABLE is accepted and the
  next, in which the held configuration changes, and held flushed while
  ENABLE is clear and the block is idle.
* The mask generator is held cleared while ENABLE is clear and the block is
  idle. It is reseeded one cycle after ENABLE is accepted and again when the
  first beat of every packet is taken.
* ``STATUS.READY`` is set once the uniform source reports its FIFOs filled
  after the last start, and cleared with ENABLE.

ABORT sequence
--------------

In the cycle of the ABORT pulse:

* Stages 2 to 11 are emptied and zeroed, and the unpacker clears its gearbox
  and counters. If the current input packet has not ended, the unpacker
  switches to dropping beats up to and including ``in_last_i``.
* The output buffer keeps its head entry if it holds one and it is not taken
  in that cycle, since that beat is already offered. The second entry is
  dropped and zeroed.
* The top counts the open polynomials, less the one whose beat n is the kept
  head entry, and queues one closing beat for each, oldest first. A closing
  beat has zero shares, ``out_last_o`` and ``out_error_o`` (error ABORT).

The closing beats enter the output buffer as it has room. No packet can start
while they are queued, because ENABLE is clear and the block is busy. A second
ABORT before they are all taken recounts the open polynomials and queues
their closing beats again, so none is lost or doubled.

Small ring dimensions
---------------------

The top has one parameter, ``MinLogDim`` (default 8). The ring dimension is
n = 2^(MinLogDim + LOG2N - 8), so the registers and their check are unchanged.
It lets a formal proof run the whole top at n of 4 or 8 (``MinLogDim`` 2 or 3
at LOG2N 8) without changing the default build. In general a packet has
ceil(2*eta*n/64) beats, which is one beat at these sizes, and the unused bits
of its last beat are dropped.

Synthesis and layout
--------------------

We synthesize the block at 400 MHz with the ASAP7 slow-corner RVT cells and
the engine's synthesis constraints, each unit kept as its own level. Every
add of the converter that depends on the shares is an instance of the common
prefix adder (``ond_prefix_add``), and q and -q are held in a few register
copies so that no copy drives more than one stage and share. For layout the
block is synthesized flat and placed and routed whole with the stock OpenROAD
flow, from the engine's layout config and constraint file (slow corner WC and
fast corner BC), which its synthesis for layout reads as well. Every port keeps
the 500 ps maximum delay of the synthesis constraints, and the minimum delays
give no hold credit (0 ps on inputs, −25 ps on outputs). The block has no
memory macro. ``make sampler-signoff`` runs every step below in
order.

Synthesis, measured by ``make sampler-synth`` (``make sampler-synth-met``
fails on a negative worst slack). The slack is from the synthesis timing
report with an ideal clock. Synthesis gives the same result for the same
source, but small source changes that keep the logic move the converter's
slack by up to 240 ps. A unit's worst path is the worst path that ends in it.

=================  ======  =========  =========  ==========  ==================================================
unit               cells   registers  area µm²   slack (ps)  worst path
=================  ======  =========  =========  ==========  ==================================================
``u_regs``          1,438        333      236.3      +191.2  ``modulus_q`` to ``times7_q`` (7q)
``u_prng``          6,680      1,323    1,112.8      +448.5  ``u_regs/start_q`` to ``seed_q``
``u_uniform``      18,036      5,263    3,226.0      +556.2  ``q4_q`` to ``result_q``
``u_unpack``          920        185      148.0      +676.2  ``u_regs/start_q`` to ``buf_s0_q``
``u_popcount``        263         64       43.4    +1,084.2  ``u_regs/start_q`` to ``fresh_p1_q``
``u_b2a``           7,177      1,137    1,051.2      +410.9  ``four_p1_s0_q`` to ``four_s0_q``
top level             631        189      110.9
whole block        35,145      8,494    5,928.7      +191.2  as ``u_regs``
=================  ======  =========  =========  ==========  ==================================================

No endpoint lies within 150 ps of the clock. The four worst endpoints are
bits 33, 31, 32 and 30 of ``times7_q`` in the register unit (+191.2, +211.9,
+242.9 and +278.7 ps). Synthesis's own estimate after placement, clock tree
and buffering meets the clock with 138 ps to spare.

Layout, measured by ``make sampler-pnr``. Cells exclude fill and tap cells.
Recovery and removal are the checks at the asynchronous reset pins.

=======================================  ============================
figure                                   value
=======================================  ============================
cells                                    40,897
cell area                                6,444.4 µm²
core area, utilization                   13,056.3 µm², 49 %
setup slack WC, BC                       +424.7 ps, +1,250.2 ps
hold slack WC, BC                        +40.5 ps, +4.9 ps
recovery slack WC, BC                    +1,176.9 ps, +1,592.6 ps
removal slack WC, BC                     +149.3 ps, +47.6 ps
clock skew (setup, WC)                   71.2 ps
nets routed                              42,132 of 42,132
router DRC violations                    0
slew and capacitance violations          0
=======================================  ============================

The worst setup path after layout runs from ``out_ready_i`` to
``ERROR_COUNT``, through the hold buffers that the 0 ps minimum input delay
needs, and the worst hold path from the uniform source's ``limit_low_q`` to
``limit_q`` at BC.

Equivalence, measured by ``make sampler-equiv`` against the RTL of
``rtl/ond_sampler.f``:

==========================  =========================  =========================  ========
netlist                     make target                result                     unknowns
==========================  =========================  =========================  ========
synthesized, units kept     ``sampler-equiv-synth``    proved equivalent, 35 s    matched
routed, flat                ``sampler-equiv-pnr``      proved equivalent, 11 s    matched
==========================  =========================  =========================  ========

The reference holds unknown values in one place, the default of the select
that loads the closing-beat count and tag in ``ond_smp_top``, which no state
reaches. Both proofs match them like any other value rather than taking them
as don't care. The routed proof holds ``rst_ni`` low in the first cycle. The
synthesized proof pairs registers freely from any start state. Both proofs
were run with the equivalence script as it now stands, which gives the checker
the macros as Liberty views, and the routed proof is of the layout in the table
above.

Netlist test, measured by ``make sampler-gls`` (synthesized netlist) and
``make sampler-gls-pnr`` (routed netlist). The testbench runs the netlist with
the ASAP7 cell models, without timing, from unknown values in every register.
Every valid, ready and interrupt output must be known from the second clock
edge in reset onward and at the release.

=================  ===========  ============  ========================  ==============
test               polynomials  output beats  checks                    result
=================  ===========  ============  ========================  ==============
``vectors``        26           12,800        64,796 passed, 0 failed   pass, both
``back_to_back``   30           16,640        66,816 passed, 0 failed   pass, both
=================  ===========  ============  ========================  ==============

``vectors`` is the default test, and ``back_to_back`` runs with
``SAMPLER_GLS_TEST=back_to_back``. Both were run on the synthesized netlist
and on the routed netlist of the layout above. A netlist has no parameters,
so the testbench sets the block's ``MinLogDim`` only on the RTL.

Not run: timing simulation with extracted delays, a DRC deck beyond the
router's own check, LVS, and any check that the netlist keeps the two shares
apart in separate cells (the masking rules below are stated for the RTL).

Masking rules
-------------

These rules hold for every register and every combinational cone up to a
register:

* No register, wire or bus carries both shares of one value, at the same time
  or one after the other. Share 0 and share 1 live in separate registers and
  on separate ports from input to output.
* The two shares of one value meet only inside a gadget, after fresh
  randomness has been added and registered.
* A fresh random bit or value is used for one gadget or one conversion only.
* Control (counters, valid, last, error) is public and depends on no share.

Unit interfaces
---------------

Every unit has ``clk_i`` and ``rst_ni``. Share 0 and share 1 always travel on
ports of their own. The datapath units take ``advance_i``, the pipeline
enable, and hold their registers while it is low.

``ond_smp_regs``

====================  =====  ==========================================================
port                  dir    description
====================  =====  ==========================================================
``s_axil_*``          --     the block's AXI4-Lite port
``cfg_o``             out    ``smp_cfg_t``, valid from ``start_o`` until ENABLE is clear
``enable_o``          out    CTRL.ENABLE
``start_o``           out    one-cycle pulse: ENABLE accepted, ``cfg_o`` holds k and m
``abort_o``           out    one-cycle pulse: ABORT written
``busy_i``            in     STATUS.BUSY
``ready_i``           in     generator seeded and FIFOs filled since the last start
``event_i``           in     ``smp_event_t``, one polynomial end a cycle at most
``irq_o``             out    interrupt
====================  =====  ==========================================================

A write to CTRL that sets ENABLE is checked over four cycles (range and k,
then 5q, 6q and 7q, then their compare with 2^(k+2), then the update), and its
write response follows the check. m is the largest of 5, 6 and 7 whose
multiple of q does not exceed 2^(k+2), else 4. ``start_o`` and ``enable_o``
rise in the same cycle. A CTRL write whose byte 0 is not enabled has no
effect. ``ERROR_COUNT`` and ``LAST_ERROR`` take an event only when
``event_i.poly_done`` is set.

``ond_smp_prng``

====================  =====  ==========================================================
port                  dir    description
====================  =====  ==========================================================
``clear_i``           in     zero every state bit and drop the held seed
``reseed_i``          in     one-cycle pulse: reseed from the held seed words
``entropy_*``         --     the block's entropy port
``stream_valid_o``    out    256 keystream bits valid
``stream_ready_i``    in     keystream bits taken
``stream_o[255:0]``   out    keystream bits of the four instances
====================  =====  ==========================================================

Entropy words are taken whenever fewer than five are held and ``clear_i`` is
low. Word w fills bits 32w+31 to 32w of a 160-bit seed. Bits 79:0 are the key
and bits 159:80 the IV. Key bit j is loaded into Trivium state bit s(j+1) and
IV bit j into s(j+94), and instance i takes the IV XOR i. Bit 64i+j of
``stream_o`` is keystream bit j of instance i in that cycle. With this
mapping, instance 0 gives the published eSTREAM Trivium vectors when the seed
is built from their key and IV strings, as ``dv/scripts/smp_trivium.py`` does.

* ``reseed_i`` ends the current stream at once. The seed is loaded as soon
  as all five words are held, possibly in the same cycle, and the held words
  are then zeroed so that the next seed can be taken.
* The 1,152 warm-up steps take the 18 cycles after the load. With the seed
  already held, the keystream pauses for exactly 18 cycles at a reseed.
* A reseed during the warm-up restarts it with the next seed.
* The state advances only while ``stream_valid_o`` and ``stream_ready_i``
  are both high, so no keystream bit is offered twice.

``ond_smp_uniform``

======================  =====  ========================================================
port                    dir    description
======================  =====  ========================================================
``flush_i``             in     empty every FIFO
``cfg_i``               in     ``smp_cfg_t`` (q, k, m)
``stream_*``            --     from the mask generator
``r_valid_o[2:0]``      out    lane j holds a value
``r_pop_i[2:0]``        in     lane j's value taken
``r_o[2:0]``            out    one ``coef_t`` per lane, uniform mod q
``fresh_valid_o``       out    eight fresh bits held
``fresh_pop_i``         in     fresh bits taken
``fresh_o[7:0]``        out    fresh bits
``filled_o``            out    every FIFO is at its start level
======================  =====  ========================================================

The uniform source takes the keystream in every cycle it is valid. Candidate
slot c (0 to 5) is ``stream_i[33c+32:33c]`` masked to k+2 bits, and lane j
uses slots 2j and 2j+1. Bits 205:198 and 213:206 are two bytes of fresh bits.
The remaining 42 bits are not used.

* After the mask stage, three steps subtract 4q, 2q and q where the result
  is not negative. The first also compares the candidate with m*q. Every
  subtraction is split over two stages, so an accepted candidate reaches its
  FIFO seven cycles after the keystream word is taken.
* Each slot and each fresh byte has its own 16-entry FIFO (``ond_fifo`` with
  ``ClearStorage`` set). A lane pops its two FIFOs in turn, and takes the
  other one while its turn's FIFO is empty. An accepted candidate whose FIFO
  is full is dropped.
* ``filled_o`` is high while all eight FIFOs are full.
* ``flush_i`` empties every FIFO and the pipeline in one cycle, and zeroes
  every FIFO entry and pipeline register, so no mask is left once the block
  is idle with ENABLE clear. Candidates are taken from the fifth cycle after
  a flush on, once the multiples of q follow ``cfg_i``.

A reseed stops the keystream for 18 cycles. Every lane then holds up to 32
values against a demand of one a cycle, and the supply of two candidates a
cycle, of which at least 80 % are accepted, refills them within the
polynomial. The uniform source's unit test (``make sampler-unit``) finds no
missing value at full demand with a reseed every 256 cycles, for q of 17,
27, 97, 3,329, 8,380,417, 2^30 + 1, 1,717,986,919 and 2^31 - 1.

``ond_smp_unpack``

======================  =====  ========================================================
port                    dir    description
======================  =====  ========================================================
``cfg_i``               in     ``smp_cfg_t`` (eta, log2 n)
``start_allowed_i``     in     a packet's first beat may be taken
``abort_i``             in     ABORT pulse
``in_*``                --     the block's stream input
``advance_i``           in     pipeline enable
``ctrl_o``              out    ``smp_ctrl_t`` of the group
``group0_o``            out    ``smp_group_t``, share 0
``group1_o``            out    ``smp_group_t``, share 1
``poly_start_o``        out    one-cycle pulse: a packet's first beat taken
``busy_o``              out    a packet is being unpacked or dropped
======================  =====  ========================================================

``ond_smp_popcount``

======================  =====  ========================================================
port                    dir    description
======================  =====  ========================================================
``advance_i``           in     pipeline enable
``flush_i``             in     ABORT: every stage is emptied and zeroed
``ctrl_i``, ``ctrl_o``  --     control in and out
``group0_i``            in     share 0 of a and b
``group1_i``            in     share 1 of a and b
``fresh_i[7:0]``        in     fresh bits, taken when ``ctrl_i`` is valid, is not a
                               zero beat, and the pipeline advances
``y0_o[2:0]``           out    y, share 0
``y1_o[2:0]``           out    y, share 1
======================  =====  ========================================================

``ond_smp_b2a``

======================  =====  ========================================================
port                    dir    description
======================  =====  ========================================================
``advance_i``           in     pipeline enable
``flush_i``             in     ABORT: every stage is emptied and zeroed
``cfg_i``               in     ``smp_cfg_t`` (q)
``ctrl_i``, ``ctrl_o``  --     control in and out
``y0_i[2:0]``           in     y, share 0
``y1_i[2:0]``           in     y, share 1
``r_i[2:0]``            in     one value uniform mod q per lane, taken when ``ctrl_i``
                               is valid, is not a zero beat, and the pipeline advances
``c0_o``                out    ``coef_t``, share 0
``c1_o``                out    ``coef_t``, share 1
======================  =====  ========================================================

Leakage
-------

Target S2 is checked by a fixed-versus-random Welch t-test in simulation.
Verilator builds the RTL with every register and the two data inputs public
(``dv/sampler/leak/public.vlt``), and a C++ harness
(``dv/sampler/leak/leak_main.cpp``) reads every register named ``*_q`` in
every cycle. Both input shares are random, and the entropy port offers a new
random word in every cycle, so the mask generator is reseeded with fresh
entropy for every polynomial. The fixed class is one input stream, drawn once
per run, and the random class takes a new stream for every polynomial. The
class of each polynomial is drawn at random, and polynomials run back to back.
Every output beat is checked against the centered binomial distribution of
its stream, and a mismatch fails the run.

A trace is one polynomial, seen over a window of cycles that starts when its
first input beat is taken. The first coefficient leaves 12 cycles after that
beat, so a window of W cycles follows coefficients 0 to W - 13 through every
stage of the pipeline. The tests are:

* (a) the value of every register bit, and the Hamming distance of every
  register from the cycle before, at every cycle of the window;
* (b) one glitch-extended probe for every register cell of the datapath,
  taken from the synthesized netlist: the register bits and data input bits in
  the combinational fan-in of the cell's data input
  (``dv/sampler/leak/probes.py``). Every pair of bits of a probe is tested
  through its centred product, and a probe of at most eight varying bits is
  also tested as a whole tuple, with one test per tuple value. A wider probe
  is tested as a tuple of the lowest varying bit of each share or mask
  register in it (names ending in ``_s0_q`` or ``_s1_q``, or holding
  ``fresh`` or ``mask``), because two arithmetic shares mod an odd q and
  their mask relate through their low bits, which no pair of bits shows.

The register file, the mask generator and the uniform source get no probe of
their own, because they hold public configuration or randomness that never
meets the data. Their bits are still tested in (a) and as members of other
probes. Bits that do not change in a calibration set of 128 polynomials
(configuration, and share bits above the bit length of q) are left out of the
pairs, and such a bit that changes later fails the run.

A run makes millions of tests, so a leak-free design crosses 4.5 in a few
points by chance (about 7 in a million tests). As in the usual test vector
leakage assessment, we split the traces by polynomial number into two
independent halves, and a point fails when abs(t) exceeds 4.5 in both halves with
the same sign. The report gives the largest abs(t) over all traces and the
largest that both halves reach.

The masked adder is also checked exactly, by enumeration rather than by
sampling (``make sampler-leak-exact``, part of ``make sampler-leak``). The
adder is synthesized alone, and ``probes.py`` places a probe on every register
cell and on every output bit of that netlist. Its members are register bits
and bits of the share and fresh inputs. A second harness
(``dv/sampler/leak/exact_main.cpp``) drives a Verilator model of the adder
with every sharing of one coefficient and every value of its eight fresh
bits: 64 secrets of 2^14 sharings each at eta 3, and 16 secrets of 2^12 each
at eta 2. A coefficient enters every fourth cycle, so the other stages are
empty and zero. The members of one probe that sit at different stages belong
to different coefficients, whose masks and fresh bits are independent, so
each stage group of a probe is checked on its own. A group passes when the
counts of its values are exactly the same for every secret. The check covers
the adder only, and takes its inputs as ideal shares and fresh bits.

Formal
------

A bounded proof (``make sampler-formal``, SymbiYosys) checks that the output
stream follows the input packets. The harness ``formal/sampler`` instantiates
``ond_smp_top`` with ``MinLogDim`` 2, so n is 4 and a polynomial takes one
beat at both eta. The unpacker uses 16 or 24 bits of that beat and drops the
rest. The registers, the unpacker, the masked adder, the converter and the top
are the RTL. Both randomness units are replaced by stand-ins:

* The mask generator's keystream valid is free in every cycle and its
  keystream bits are zero.
* The uniform source's lane valids, fresh-bit valid and filled flag are free
  in every cycle, and its values and fresh bits are zero, which is what the
  real source makes of a zero keystream.

The free valids cover every timing that the real units can show, including
randomness that runs dry at any point and READY that rises two cycles after
a start. With zero values every mask is zero, so the shares carry the plain
values and the data checks stay within reach of the solver. The masking itself
is checked by the leakage test, and the uniform source's FIFOs and rejection
by the simulation tests. Because the uniform source's FIFOs no longer fill
before the first packet, the first polynomial reaches its beat n at step 27.
With the real source the first output beat alone came at step 52.

The environment is free, with these limits:

* writes go to CTRL and CONFIG only, with LOG2N 8, so q stays at its reset
  value of 3,329 while ENABLE, ABORT and eta change at any time;
* an input beat offered stays until it is taken, and every packet is exactly
  one polynomial long;
* ``out_ready_i`` is free.

===============================  ==============================================================
property                         statement
===============================  ==============================================================
AtMostNBeats                     no polynomial has more than n output beats
LastOnBeatN                      beat n carries ``out_last_o``
EarlyLastIsAbort                 a last beat before beat n has ``out_error_o``, and ABORT was
                                 written while its polynomial was open
EarlyLastZeroShares              a last beat before beat n has zero shares
OutputOfStartedPolynomial        every output beat belongs to a polynomial whose first input
                                 beat was taken, and at most two are in flight
TwoPolynomialsInFlight           at most two polynomials are open at any time
CoefficientInPlace               for one coefficient index i, free but fixed for the run, beat
                                 i of every polynomial without ``out_error_o`` has shares in
                                 [0, q) whose sum is c[i] of that polynomial's own input bits
SharesInRange                    both shares of every beat lie in [0, q)
OfferedBeatHeld                  a beat offered stays, unchanged, until it is taken
===============================  ==============================================================

Because i is free, CoefficientInPlace covers every coefficient of every
polynomial, so an input beat lost, used twice or taken for the wrong
polynomial makes it fail.

``make sampler-formal`` runs three tasks. The task ``counts`` checks the five
properties that read no share, so the data path falls out of its cone and it
reaches a deeper bound. The task ``data`` checks all nine properties, and the
task ``cover`` shows when the states that matter are first reached.

========  =====================================  ===================================  ========
task      properties                             result                               CPU time
========  =====================================  ===================================  ========
counts    the five that read no share            no failure to a depth of 34 cycles   62 s
data      all nine                               no failure to a depth of 28 cycles   326 s
cover     the eight states below                 all reached within 60 cycles         43 s
========  =====================================  ===================================  ========

The CPU times are those that SymbiYosys reports, measured on a shared and
loaded machine. Each further cycle of depth roughly doubles the time of the
bounded tasks.

==========================================================================  ====
state                                                                       step
==========================================================================  ====
closing beat of an aborted polynomial taken                                 15
ABORT with two polynomials open                                             17
a last beat taken with a beat behind it                                     20
two polynomials ended at the output                                         21
both closing beats taken after such an ABORT                                21
beat n of a polynomial taken without an error                               27
beat n of a second such polynomial taken                                    31
beat n of a polynomial started after an ABORT that found a polynomial open  39
==========================================================================  ====

Both bounds therefore cover a whole polynomial to its beat n, two polynomials
in flight, and ABORT with both open up to both closing beats. The count and
order properties also cover a second polynomial to its beat n, but neither
bound reaches a polynomial started after such an ABORT (see below).

``make sampler-formal-unbounded`` runs the five properties of ``counts`` in
prove mode with the PDR engine of ABC, which proves them for traces of any
length, a polynomial started after an ABORT included. Of four runs of the
same model, three proved them, in 60 s, 733 s and 1,219 s of CPU time, and one
was stopped unfinished after 11 minutes. The engine's anytime schedule
sets its time-outs by the wall clock, so its run time follows the machine's
load. A run without that schedule had not finished after 4 minutes. The
target therefore stays outside continuous integration, and the bounded
``counts`` task stands in CI.

The proof leaves these cases to simulation: packets of more than one beat
(n of 16 and up at eta 3, 32 and up at eta 2), SHORT and LONG packets, LOG2N
above 8, other values of q, nonzero masks and the uniform source's own logic.
The properties are also bound into the top-level testbench through
``formal/sampler/sampler_props.f``, where the checked index moves on by five
with every polynomial. The same file list is part of the top-level testbench,
so every test of ``make sampler-test`` also runs these properties as
concurrent assertions.

Every property is a safety property. A polynomial that never ends, for
example because its closing beat is lost, leaves the block busy and breaks
none of them. Such a hang is caught only by the testbench's watchdog.

``make sampler-leak`` runs two configurations, both at n = 256 with a window
of 40 cycles and the output always ready: 6,000 traces at eta 3 and
q = 3,329, and 3,000 traces at eta 2 and q = 17. Its results:

=================  ======================  ======  ===========  ==============  ===========
configuration      test                    traces  tests        largest abs(t)  both halves
=================  ======================  ======  ===========  ==============  ===========
eta 3, q = 3,329   register bits           6,000   344,840      5.90            2.80
\                  Hamming distances       6,000   7,840        3.42            2.10
\                  probe bit pairs         6,000   5,792,960    5.06            3.10
\                  probe tuples            6,000   501,680      4.72            3.04
eta 2, q = 17      register bits           3,000   344,840      4.19            2.82
\                  Hamming distances       3,000   7,840        4.00            2.01
\                  probe bit pairs         3,000   3,319,560    5.11            2.97
\                  probe tuples            3,000   310,960      4.78            2.62
=================  ======================  ======  ===========  ==============  ===========

The exact check of the adder finds no probe group that depends on the
secret: 98 stage groups of 80 probes at eta 3 and 95 at eta 2, the widest of
9 bits. The whole of ``make sampler-leak``, from an empty build folder and
with both syntheses and model builds, took 444 s, and 380 s of processor
time, while the machine ran about twenty other jobs on its eight cores. It
was not timed on a quiet machine.

``make sampler-leak-full`` runs 20,000 traces in each of three
configurations, with a window of 64 cycles: eta 3 at q = 3,329, eta 2 at
q = 17, and eta 3 at q = 2^31 - 1 with the output ready in 80% of the cycles,
so that the pipeline stalls.

=========================  ======================  ===========  ==============  ===============
configuration              test                    tests        largest abs(t)  both halves
=========================  ======================  ===========  ==============  ===============
eta 3, q = 3,329           register bits           551,744      4.25            2.80
\                          Hamming distances       12,544       3.82            2.67
\                          probe bit pairs         9,268,736    5.36            3.57
\                          probe tuples            802,688      4.45            2.91
eta 2, q = 17              register bits           551,744      4.56            2.87
\                          Hamming distances       12,544       3.81            2.22
\                          probe bit pairs         5,315,072    4.52            3.04
\                          probe tuples            497,536      4.96            3.14
eta 3, q = 2^31 - 1,       register bits           551,744      4.66            2.76
output ready 80%           Hamming distances       12,544       4.51            2.77
\                          probe bit pairs         21,483,200   5.00            3.32
\                          probe tuples            1,638,272    5.08            3.06
=========================  ======================  ===========  ==============  ===============

No point of any run crosses 4.5 in both halves, and every output beat of
every run matched the reference. A rerun on the final RTL, with the harness
that makes only the registers public, gave every figure of this table again.
With stalls the first coefficient leaves 12
to 27 cycles after the first beat, so that window follows coefficients 0 to
36 whole. Later coefficients of a polynomial are not followed through their
whole passage, and no run used n above 256.

Masking bugs are planted in copies of the RTL by the mutant script (rows M35
to M40 of ``dv/mutants/table.tsv``) and run through ``make sampler-leak``,
which stops at the first configuration that finds a leak. M39 also names the
adder's unit bench (``sampler_unit_popcount``), which runs when the leakage
test does not catch it.

====  ==================================================  ===============================================
row   bug                                                 largest abs(t) of the short run (both halves)
====  ==================================================  ===============================================
M35   two gadgets share one fresh bit                     caught at q = 3,329: bits 27.5 (19.4), distances
                                                          36.0 (25.1), pairs 12.5 (8.6), tuples 13.3 (9.1)
M36   two generator instances take one IV                 caught at q = 17 only: pairs 15.3 (10.6), with
                                                          3.3 at most in both halves at q = 3,329
M37   a gadget without its share-0 cross-domain register  caught at q = 3,329 by (b) only: pairs 57.6
                                                          (40.1), tuples 11.0 (7.8)
M38   z not registered before it meets b0                 caught at q = 3,329 by (b) only: pairs 77.3
                                                          (54.0), tuples 25.5 (17.5)
M39   the refresh before the third-level gadget removed   no leak: 3.1 at most in both configurations,
                                                          and no exact-check group depends on the secret
M40   z written into the share-1 register of a lane       caught at q = 3,329 by the low-bit tuples only:
                                                          17.7 (12.3)
====  ==================================================  ===============================================

M40 also breaks the output values, which the run reports as mismatches. M37
and M38 show the point of part (b): the register values stay masked, and
only a probe on the cone of the next register sees both shares. The exact
check of the adder, run by hand on copies with M35 and M37, finds 10 and 7
probe groups that depend on the secret.

M36 leaks at first order. Lane 1's candidates become lane 0's shifted by two
bits, so where both lanes pop entries of one keystream step, the probe on
``partial_s0_q`` holds both lanes' share-0 values under related masks. At
q = 3,329 the relation passes through more reductions mod q and a random sign
per lane, and 6,000 traces do not show it. At q = 17 it shows in the bit
pairs of ``low_s0_q`` and ``twice_s0_q``, which is why the short run has its
second configuration. The full run's q = 17 configuration, run by hand on
the mutant, gave abs(t) 26.0 in both halves on the same pair.

M39 opens no first-order leak, so no first-order leakage test can catch it.
Without the refresh, the shares of g = s_a s_b are s_a0 s_b ^ f and
s_a1 s_b ^ f, where f is the sum gadget's own fresh bit and no other gadget
uses it. A probe that holds one share of g therefore sees it uniform and
independent of its other members, since the carry bits arrive under their own
fresh bits or in share 0 only. The output of a first-order DOM gadget is
already a fresh sharing, and the refresh adds nothing at first order. We
checked this in three ways:

* the exact check of the adder on the mutant, at eta 2 and 3, finds no probe
  group that depends on the secret (96 and 93 groups of 79 probes);
* the short run finds no point over 4.5 in both halves (3.10 at most, in
  the probe bit pairs at q = 3,329);
* ``make sampler-leak-full`` on the mutant, 20,000 traces in each of its
  three configurations, finds none either. Its largest abs(t) in both halves
  is 3.57 (probe bit pairs at q = 3,329), and 5.36 in one set.

We keep the refresh as a margin, because it keeps g masked if the sum
gadget's fresh bit is ever reused, and at higher order. M39 is caught instead
by the adder's unit bench (``sampler_unit_popcount``), which checks that every
fresh bit reaches the adder's output shares. With M39 the refresh bit
changed the sharing in none of 740 trials, so the bench fails (``make
mutants``). The same check, run by hand on M35, fails on its unused bit and on
the reused one, whose two effects cancel.

Verification
------------

We verify the sampler from this specification alone, with a class-based
testbench (``tb_smp``) of the whole block, unit testbenches of the masked
adder and converter, the mask generator, the uniform source and the
registers, and vector files. The unit testbenches share their clock, reset,
watchdog, check counts and AXI4-Lite access (``dv/sampler/unit/common``).
``make sampler-test`` runs every test once from reset and once more from
random register contents, with assertions on. The start seed is ``flint``
for the block's tests (contents of ``ond_smp_top``) and the converter's unit
test (``ond_smp_b2a``), and ``ember`` for the other unit tests (the module
each one tests). ``SEED`` sets the testbench's own random choices as well as
the simulator's.
``make sampler-vectors`` rewrites the vector files and compares them with the
committed ones.

The testbench has these parts:

* A stream source that splits every beat into two Boolean shares with a fresh
  64-bit mask, with random gaps between beats.
* An output sink with random stalls and longer held periods.
* The engine's entropy model, with random gaps and full stalls.
* An AXI4-Lite driver that sends address and data in a random order.
* A reference model that computes every coefficient from the unmasked beats,
  and the registers, counters, ``LAST_ERROR`` and interrupt from the
  outcome table.
* A scoreboard that takes every handshake in order. For each output beat it
  checks that both shares lie in [0, q), that their sum mod q is the model's
  coefficient, and the last, error and zero-share flags.

The scoreboard reads the outcome table as follows where it leaves timing open:

* ABORT and a cleared ENABLE take effect by the write response. After it no
  first beat is taken, and at most one ordinary beat (the one offered) leaves
  before the closing beats.
* For a long packet, beat n carries coefficient n - 1 with ``out_error_o``.
* ``LAST_ERROR`` is not checked after an ABORT that found nothing started.
* A write to a read-only register may answer either way, but changes nothing.

Tests
~~~~~

=========================  ==============================================================
test                       covers
=========================  ==============================================================
model_selftest             the model's CBD against every vector file
registers                  reset values, unmapped offsets, partial writes, read-only
                           registers, W1C, interrupt enable and ``irq_o``
vectors                    every vector file, recombined, under stalls on all ports
back_to_back               back-to-back polynomials with output held in bursts (M1)
target_s1                  target S1 for every n, eta and q of 17, 3,329 and 2^31 - 1
reduced_n                  the block built with ``MinLogDim`` 3 (bench ``tb_smp_reduced``,
                           n of 8, 16 and 32): back-to-back polynomials within n + 32
                           cycles at full rate, then under output stalls
short_packet               SHORT at several lengths, followed at once by a packet
long_packet                LONG by one beat and more, with the tail dropped
abort_in_flight            ABORT with two polynomials in flight and the output held,
                           in mid-input, while draining, while idle, and with ENABLE
                           in the same write, with and without stalls (M1); a held
                           output offers a beat when ABORT is written
abort_edges                ABORT with the last beat of a polynomial offered, a second
                           ABORT while closing beats wait, ABORT and ENABLE cleared
                           during seeding, and ABORT while a long packet's tail is
                           dropped
enable_clear_in_flight     ENABLE cleared with two polynomials in flight and the output
                           held; the next packet waits and runs under a new eta and n
config_errors              ENABLE with each field out of range while a packet waits
config_refused             CONFIG, MODULUS and ENABLE refused while enabled or busy (M3)
modulus_change             q from 17 to 3,329 and back, with a share check (M3)
eta_change                 eta and n changed between polynomials
entropy_stall              no READY and no first beat before seeding, and full entropy
                           stalls in mid-stream
reset_traffic              reset in mid-polynomial, some with a write response owed,
                           then a register read and an offered packet in the first
                           cycle after it; with no entropy given, ``in_ready_o`` stays
                           low while ENABLE is clear and for 200 cycles after it is
                           accepted, and READY stays clear
share_stats                uniform shares for one fixed stream
random_traffic             random configurations, lengths, stalls, aborts and clears
unit adder_b2a             ``ond_smp_popcount`` and ``ond_smp_b2a`` together: every a,
                           b and share split at 3 bits, random fresh bits and r, stalls,
                           flushes and zero beats, for q of 17, 19, 3,329, 8,380,417,
                           2^30 + 1, 2^31 - 1 and four random q; empty stages hold
                           zero shares
unit popcount              the adder and converter as two copies on the same inputs,
                           one fresh bit or mask changed in one copy: the value never
                           changes, and every fresh bit and mask changes the output
                           sharing in some trial; the sum, its encoding and the latency
                           under random traffic, flushes, holds and reset
unit prng                  ``ond_smp_prng`` against the Python Trivium model and the
                           published eSTREAM vector: reseeds that wait for all five
                           seed words, a reseed during warm-up, clear, and reset in
                           mid-stream
unit uniform               ``ond_smp_uniform`` against a cycle model of its FIFOs: no
                           missing value at full demand for eight q, chi-square of one
                           lane, flush and idle clear zeroing every entry, and reset in
                           mid-stream
unit regs                  ``ond_smp_regs``: reset values, a read in the first cycle
                           after reset, k and m for edge and random q, refused and
                           locked configurations, ABORT, counters, interrupts, an event
                           beside a W1C write, and reset in mid-transfer
=========================  ==============================================================

S1 is measured by ``target_s1`` with input valid, output ready and entropy
valid in every cycle. For each of the 18 settings it runs four polynomials and
takes the largest number of cycles between two first input beats. The test
prints each figure and fails above n + 32.

``share_stats`` sends one fixed stream (seed ``granite``, n = 1,024, eta 2)
eight times at q = 17 and again at q = 97. It forms the chi-square statistic
of share 0, of share 1, and of share 0 over the coefficients equal to 0. The
test fails at or above the 0.001 critical value.

=====  ==================  ===========================  ==============
q      degrees of freedom  samples                      critical value
=====  ==================  ===========================  ==============
17     16                  8,192 (3,064 where c = 0)    39.252
97     96                  8,192 (3,064 where c = 0)    144.567
=====  ==================  ===========================  ==============

``modulus_change`` makes eight changes from 17 to 3,329. If the three
converter values of a coefficient were all below 17, its share 1 would lie
within 112 of 0 mod q, which a uniform share does with probability 225/3329.
The test fails if the first coefficient after a change does so in 4 or more of
the 8 changes, or if 10 or more of the first four coefficients of the 8
changes do.

Cover points
~~~~~~~~~~~~

``make sampler-coverage`` builds the testbench with Verilator, runs every test
but ``model_selftest`` and ``reduced_n``, and requires 90 % of the sampler
RTL's lines and branches and every bin below.

================  =================================================================
covergroup        bins
================  =================================================================
smp_poly_cg       eta 2 and 3; q below 256, below 2^24, from 2^24; error none,
                  CONFIG, SHORT, LONG and ABORT
smp_abort_cg      ABORT while idle, in mid-input, while draining, with two
                  polynomials in flight, and with a beat offered
smp_stall_cg      polynomials that met no stall, an input gap, a held output and an
                  entropy gap
================  =================================================================

The leakage targets (S2) and the glitch-extended probes are not covered by
these tests.
