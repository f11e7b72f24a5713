Synthesis
=========

Both builds are synthesized at full size with ``ond_top`` as the top. We use the
ASAP7 RVT standard cells at the slow corner (SS), the same set the OpenROAD flow uses
for its worst-case corner, plus the Liberty views of the two SRAM macros
(``fakeregfile_128x64`` and ``fakeram7_2048x39``). The platform's don't-use cells are
excluded. The constraints are in ``syn/ond_top.sdc``:

=========================  ==================================================
item                       value
=========================  ==================================================
clock ``clk_i``            2,500 ps (400 MHz), 50 ps uncertainty
input delay                500 ps maximum, 50 ps minimum, every input but the clock
output delay               500 ps maximum, 50 ps minimum, every output
``rst_ni``                 false path until placement (the reset net is not buffered before then)
=========================  ==================================================

``make synth`` runs both builds and writes to ``build/synth/small`` and
``build/synth/large``. Each folder holds the netlist ``ond_top.v`` and these reports:

===================  ========================================================
file                 contents
===================  ========================================================
``cells.rpt``        cell count and area of every unit, by cell type
``paths.rpt``        the twelve worst endpoints, one full path each
``unit_paths.rpt``   the three worst endpoints inside each unit
``macro_paths.rpt``  the worst paths out of and into the SRAM macros
``registers.tsv``    every register bit of the RTL and what became of it
===================  ========================================================

Settings
--------

* The eight units (``u_host``, ``u_dma``, ``u_seq``, ``u_param_gen``,
  ``u_scratchpad``, ``u_twiddle``, ``u_bfly_array``, ``u_checker``) are kept as
  separate levels of hierarchy, so area and paths can be given per unit.
* Registers keep the polarity of the RTL. The equivalence check pairs registers by
  name and value, and fails on a register that synthesis stores inverted.
* Registers that equal other registers are kept. Without this setting, synthesis
  joins check copies with their primaries, including copies that are held inverted,
  because it also joins a register with the complement of another.

Duplicated registers
--------------------

The sequencer's address generator is instantiated twice (``u_agen`` and
``u_agen_check``), and the sequencer pipeline, parameter generator and DMA keep
inverted check copies of their steering registers. We checked that these survive as
separate flip-flops by reading ``registers.tsv``, which gives the fate of every
register bit (kept, merged with another bit, or removed). With equal registers kept,
no bit in either build is merged. The copy bits that are removed have no reader, and
apart from the three below their primaries are removed as well.

Without that setting, these copy bits of the small build are merged into their
primaries:

* ``u_seq/u_agen_check``: 24 bits of ``pass_q`` and 9 bits of ``linear_end_q``
* ``u_seq/u_pipe/pg_ctrl_check_inv_q``: 1 bit
* ``u_param_gen/lane_ctrl_check_n_q``: 5 bits
* ``u_dma/u_burst_copy/setup_q`` and ``u_dma/u_write/u_pack_copy/setup_q``

Keeping every equal register costs 1,093 registers and 2.2% of the small build's
area. A ``dont_touch`` attribute on the check copies in the RTL would protect them
alone and let the other equal registers merge.

Three bits of ``u_seq/u_agen_check/pass_q`` (the two checker tap enables and the
domain) have no reader in the check copy, while the primary copy uses them. The counter
compare therefore does not cover them.

Memories
--------

Every array over 4,096 bits is mapped onto a macro through the RAM wrappers. No
inferred memory is left in either netlist.

=====  ======================  ====================  ===================================
build  ``fakeregfile_128x64``  ``fakeram7_2048x39``  largest array built from flip-flops
=====  ======================  ====================  ===================================
small  24 (scratchpad)         2 (twiddle store)     DMA store FIFO, 800 bits
large  64 (scratchpad)         4 (twiddle store)     DMA store FIFO, 4,096 bits
=====  ======================  ====================  ===================================

The macro read paths have slack to spare: 326 ps from a scratchpad macro to the
decode register in the small build, and 279.6 ps in the large one.

Results
-------

The slack is from the synthesis timing report, which takes the clock as ideal,
estimates wire load from fan-out and leaves the buffering of high fan-out nets to
layout. Synthesis also gives an estimate of the whole design after placement, clock
tree and buffering. That estimate meets the clock with 15 ps to spare in the small
build and 40 ps in the large build. The report slacks move by up to about 100 ps
from one run to the next after small RTL changes. Areas are in square micrometres
and include the macros. A unit's worst path is the worst path that ends in it, so it
may start in another unit.

Small build, measured by ``make synth``:

================  ======  ========  ==========  ==========================================================
unit              cells   area      slack (ps)  worst path
================  ======  ========  ==========  ==========================================================
``u_host``        11,070   1,724.4      −149.3  ``u_seq/u_ctrl/prep_index_q`` to ``u_regs/ecc_count_q``
``u_dma``         14,880   2,208.9       −76.4  burst address increment, ``u_burst/beat_addr_q``
``u_seq``         12,864   2,302.1      +145.5  ``u_ctrl/prep_index_q`` to ``u_agen_check/mask_q``
``u_param_gen``    8,221   1,329.0       +99.5  lane output to ``chain_end_q``
``u_scratchpad``   8,886   7,838.3      +211.4  ``rd_slot_hot_2_q`` to ``rd_decoded_3_q``
``u_twiddle``      2,881   7,187.9      +190.6  macro read data to ``decoded_3_q``
``u_bfly_array``   8,585   1,292.7        +7.8  ``u_mont_mul/m_copy_q`` to ``u_mont_mul/mp_parts_q``
``u_checker``     32,024   5,100.6      −181.5  ``u_shadow/mul_b_q`` to ``u_shadow/u_mul/ab_parts_q``
whole design      99,467  28,989.0      −181.5  as ``u_checker``
================  ======  ========  ==========  ==========================================================

Large build, measured by ``make synth``:

================  =======  ========  ==========  ==========================================================
unit              cells    area      slack (ps)  worst path
================  =======  ========  ==========  ==========================================================
``u_host``         11,121   1,722.6       −95.7  ``u_ring_mgr/pf_ring_q`` to ``u_ring_mgr/pf_addr_q``
``u_dma``          41,979   6,079.0       +13.5  burst address increment, ``u_burst_copy/beat_addr_q``
``u_seq``          22,987   4,389.6       −15.1  ``u_ctrl/prep_index_q`` to ``u_agen_check/mask_q``
``u_param_gen``     9,826   1,598.8       +53.5  ``segment_q`` to ``chain_end_q``
``u_scratchpad``   45,274  23,894.2       +70.6  ``rd_slot_hot_2_q`` to ``rd_decoded_3_q``
``u_twiddle``       5,639  14,319.0      +250.4  macro read data to ``decoded_3_q``
``u_bfly_array``   45,312   6,876.9       −90.6  ``u_lane/mul_a_q`` to ``u_mont_mul/ab_parts_q``
``u_checker``     102,056  16,432.7      −137.3  ``u_shadow/mul_b_q`` to ``u_shadow/u_mul/ab_parts_q``
whole design      284,267  75,319.9      −137.3  as ``u_checker``
================  =======  ========  ==========  ==========================================================

Failing paths
-------------

These paths fail in the synthesis timing report. None is covered by a timing
exception. Two rounds of RTL fixes have been made (job constants registered at the
checker and per lane, per-product copies and a split final add in the Montgomery
multiplier, a one-hot slot select in the scratchpad, registered steps in the
parameter generator), and these remain:

* Multiplier operands (checker −181.5 ps small and −137.3 ps large, butterfly
  −90.6 ps large). An operand register outside the multiplier (``mul_b_q`` of the
  shadow unit, ``factor_q`` of a Horner lane, ``mul_a_q`` of a lane) drives every
  16 × 16 partial product of the first stage. The fix is a copy of each operand per
  group of partial products at the multiplier's input, with the stages behind it
  merged so that the latency stays at eight; a trial of it gave about −70 ps
  (checker) and −52 ps (butterfly) in the large build.
* Result ECC count into the host (small −149.3 ps). The count that ``u_seq`` sends
  with a job result comes out of many levels of logic behind ``u_ctrl/prep_index_q``,
  and ``u_host/u_regs`` adds it to ``ecc_count_q`` in the same cycle. It should leave
  ``u_seq`` from a register.
* Descriptor address in the ring manager (large −95.7 ps): the selected ring base
  plus the wrapped index in one cycle. Splitting the add over two states of the
  prefetch machine removes it.
* DMA burst address (small −76.4 ps): the 64-bit beat address increment in one
  stage. The upper 52 bits change only at a 4 KB page and can take a registered
  carry.
* Sequencer pass setup (large −15.1 ps): ``prep_index_q`` to the check copy's
  ``mask_q``.

Layout
------

No layout has been run on the full design. The large build's checker, scratchpad and
butterfly array exceed 40,000 cells each, so ``make pnr`` lays out one unit at a
time, synthesized alone with the same libraries and constraints, and every unit of
the small build is below that size. The stock OpenROAD flow takes the settings in
``syn/pnr/config.mk`` and the constraints in ``syn/pnr/constraint.sdc``, which time
the reset from placement on. A unit alone sees the port delays of the top at its own
ports, which is pessimistic for setup and optimistic for hold at the unit borders.

Small build, measured by ``make pnr PNR_BUILD=small PNR_UNIT=<module>``:

==================  =================  ================  ===============  ========================
unit                setup slack, slow  hold slack, fast  router DRC       result
==================  =================  ================  ===============  ========================
``ond_bfly_array``  +96.9 ps           +1.6 ps           0                pass
``ond_checker``     +101.8 ps          −1.6 ps           0                fails hold (14 endpoints)
``ond_twiddle``     +713.6 ps          −1.1 ps           0                fails hold (1 endpoint)
``ond_scratchpad``  not timed          not timed         3,047            fails routing
==================  =================  ================  ===============  ========================

The butterfly array alone shows how far apart the figures are: its synthesis report
gives −46.1 ps, the synthesis estimate +12 ps and the routed layout +96.9 ps. The
synthesis report slacks in the tables above are therefore pessimistic, and the
failing paths are the ones to fix first rather than a measure of the final clock.

The hold failures come from the constraints and the repair limit, not from the RTL.
The 50 ps clock uncertainty applies to hold as well as setup, so at the fast corner
nearly every direct register-to-register path needs added delay (1,135 of the
butterfly array's 1,589 register endpoints, 4,726 of the checker's 5,967). Hold
repair stops at its buffer limit in every unit (1,832 buffers in the butterfly array
and 6,935 in the checker), and the last few endpoints stay short. A separate hold
uncertainty, taken from the skew that the clock tree actually reaches, would
remove most of that work.

The scratchpad fails detailed routing at 45% and at 30% utilization, with the
violations on M4 and M5 at the pins of the register file macros (pins hemmed in by
obstructions and supply straps). Its macro placement most likely needs wider
channels than the 2 µm halo gives. The other units (``ond_host``, ``ond_dma``, ``ond_seq``,
``ond_param_gen``) have not been laid out, and neither the netlists nor the layouts
have been checked for equivalence. Synthesis does not time hold, so the minimum port
delays are checked in layout only.
