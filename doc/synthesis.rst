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

``make synth`` runs both builds (``make synth-small`` and ``make synth-large`` run
one) and writes to ``build/synth/small`` and ``build/synth/large``. Each folder
holds the netlist ``ond_top.v`` and these reports:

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
* Check copies, multiplier operand copies and the per-lane copies of the modulus
  constants are kept apart from the registers they equal. Every other register
  that equals another may be joined with it. The tool settings that do this are
  described in ``tools/README.rst``.

Duplicated registers
--------------------

Three kinds of register are deliberately held twice or more:

* Check copies. The sequencer's address generator is instantiated twice
  (``u_agen`` and ``u_agen_check``), the DMA has copies of its burst, pack and
  unpack datapaths (``u_burst_copy``, ``u_pack_copy``, ``u_unpack_copy``), and the
  sequencer pipeline, parameter generator and DMA keep inverted check copies of
  their steering registers (``*_check_inv_q``, ``*_check_n_q``, ``*_copy_q``).
* Multiplier operand copies. Every operand of a Montgomery multiplier is held as
  four registers, one for each 16 x 16 partial product (``mul_a_q`` and
  ``mul_b_q`` in each butterfly lane, ``t_copy_q``, ``p_inv_neg_copy_q``,
  ``m_copy_q`` and ``p_copy_q`` inside the multiplier).
* Modulus copies. Each lane holds its own ``p_pre_q``, ``p_post_q``, ``p_mul_q``,
  ``p_inv_neg_q`` and ``p_residue_q``, each multiplier its own ``p_final_q``, and
  each checker lane its own ``add_p_q`` and ``mul_p_q``, so that no single
  register drives every adder that needs the modulus.

We checked the result in ``registers.tsv``, which gives the fate of every register
bit (kept, merged with another bit, or removed). In the last runs of both builds no
bit of these registers is merged with another. The copy bits that are removed are
either unread (the upper bits of the truncated low-half products) or constant, and
their primaries are constant as well.

Joining the other equal registers saves area against keeping every equal register,
as the synthesis script did before. Both rows of a build come from the same RTL:

=====  ===========================  =========  ==========  ==========
build  setting                      registers  area (µm²)  slack (ps)
=====  ===========================  =========  ==========  ==========
small  every equal register kept       23,206    30,227.0        +8.6
small  only the copies kept            22,011    29,672.9      −107.8
large  every equal register kept       60,269    80,492.5      −136.8
large  only the copies kept            56,114    78,340.9      −117.7
=====  ===========================  =========  ==========  ==========

The worst slacks of these runs lie in the host and checker paths listed under
"Failing paths", and they differ within the spread from one run to the next.

In an earlier run that kept only the check and operand copies, the modulus copies
of all lanes and checker lanes were joined into one register each, and the final
subtraction of the checker's multipliers missed the clock by 189 ps in the large
build. The modulus copies are therefore kept as well.

Three bits of ``u_seq/u_agen_check/pass_q`` (the two checker tap enables and the
domain) have no reader in the check copy, while the primary copy uses them. The counter
compare therefore does not cover them.

Datapath arithmetic
-------------------

Synthesis builds its own products and wide sums with ripple carry chains where its
layout estimate shows time to spare. In the timing report these chains made the
first stage of every Montgomery multiplier and the lane's modular adders miss the
clock. The RTL now fixes the form of the critical arithmetic:

* Each 16 x 16 partial product is built from AND rows and three 4:2 levels of
  carry-save adders and is registered as two words whose sum is the product. The
  next stage adds the words together with the other partial products. This holds
  for the three multiplying stages of ``ond_mont_mul`` (a·b, the low half of
  T·(−p⁻¹) and m·p), and the latency stays at eight cycles.
* The 62-bit sum that forms T, and the candidates of the lane's modular adders
  (x + y, x + y − p, x − y, x − y + p), use Kogge-Stone carry networks written
  out in the RTL.
* The residue predictor forms its quotient term (the quotient residue times the
  scale, mod 127) from rotated copies of the quotient's two carry-save words in
  one residue tree, without a residue of m and a 7 x 7 product in a row.
* The residue generator selects between the sum and the sum plus one for its
  end-around carry instead of adding the carry in a second chain.

Synthesis still reshapes written-out adders when its estimate shows slack, so a
Kogge-Stone network can come out partly as a chain. This is why the operand stage
of the lanes varies from run to run (see below).

The cost is area. With every equal register kept in both runs, the butterfly array
grew from 1,291.3 to 1,613.3 µm² in the small build and from 6,870.7 to 8,706.2 µm²
in the large build, and the checker, which holds ten multipliers in the large
build, from 5,100.3 to 6,022.3 µm² (small) and from 16,523.4 to 19,784.4 µm²
(large). The whole design grew by 4.3% (small) and 6.8% (large).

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

The macro read paths have slack to spare: 293.3 ps from a scratchpad macro to the
decode register in the small build, and 314.0 ps in the large one.

Results
-------

The slack is from the synthesis timing report, which takes the clock as ideal,
estimates wire load from fan-out and leaves the buffering of high fan-out nets to
layout. Synthesis also gives an estimate of the whole design after placement, clock
tree and buffering. That estimate meets the clock with 58 ps to spare in the small
build and 63 ps in the large build. The report slacks move by up to about 100 ps
from one run to the next after small RTL changes. Areas are in square micrometres
and include the macros. A unit's worst path is the worst path that ends in it, so it
may start in another unit.

Small build, measured by ``make synth-small``:

================  =======  ========  ==========  ==========================================================
unit              cells    area      slack (ps)  worst path
================  =======  ========  ==========  ==========================================================
``u_host``         10,548   1,641.9      −107.8  ``u_seq/u_ctrl/prep_index_q`` to ``u_regs/ecc_count_q``
``u_dma``          14,893   2,175.8      +149.6  ``u_write/u_pack/width_q`` to ``u_read/u_unpack/buffer_q``
``u_seq``          12,478   2,178.2      +111.0  ``u_ctrl/prep_index_q`` to ``u_agen/table_base_q``
``u_param_gen``     8,340   1,317.0      +209.3  lane output ``out0_q`` to ``chain_end_q``
``u_scratchpad``    8,483   7,794.2      +282.6  ``rd_slot_hot_2_q`` to ``rd_decoded_3_q``
``u_twiddle``       2,786   7,169.9      +404.1  macro read row to ``decoded_3_q``
``u_bfly_array``   10,915   1,558.3      +250.0  ``u_seq/u_pipe/pg_active_q`` to lane 0 ``mul_b_q``
``u_checker``      37,811   5,830.0       −97.6  ``u_shadow/alu_op_q`` to ``u_shadow/result_q``
whole design      106,349  29,672.9      −107.8  as ``u_host``
================  =======  ========  ==========  ==========================================================

Large build, measured by ``make synth-large``:

================  =======  ========  ==========  ==========================================================
unit              cells    area      slack (ps)  worst path
================  =======  ========  ==========  ==========================================================
``u_host``         10,676   1,641.8       −96.1  ``u_ring_mgr/pf_ring_q`` to ``u_ring_mgr/pf_addr_q``
``u_dma``          42,021   6,007.8       +84.2  ``u_store_fifo/read_ptr_q`` to ``u_pack_copy/group_poison_at_q``
``u_seq``          19,225   3,499.7      +224.9  ``u_ctrl/prep_index_q`` to ``u_agen/table_base_q``
``u_param_gen``     9,847   1,572.7       +90.8  ``segment_q`` to ``chain_end_q``
``u_scratchpad``   43,912  23,671.0      +161.2  ``rd_slot_hot_2_q`` to ``rd_decoded_3_q``
``u_twiddle``       5,587  14,312.3      +326.6  macro read data to ``decoded_3_q``
``u_bfly_array``   59,447   8,471.6       −28.2  ``u_seq/u_pipe/lane_q`` to lane 3 ``early_q[1]``
``u_checker``     121,400  19,155.6      −117.7  ``u_shadow/alu_op_q`` to ``u_shadow/result_q``
whole design      312,216  78,340.9      −117.7  as ``u_checker``
================  =======  ========  ==========  ==========================================================

Failing paths
-------------

Timing does not close in either build. These paths fail in the synthesis timing
report of the last runs above, and none is covered by a timing exception:

* Checker shadow ALU (small −97.6 ps, large −117.7 ps): ``u_shadow/alu_op_q`` to
  ``u_shadow/result_q``, every bit of the result.
* Checker combine tree (large −111.7 ps and −96.7 ps): ``u_combine/tag_line_q`` to
  ``u_combine/part_value_o`` and to ``u_combine/acc_q``.
* Checker Horner lanes (large, −84.9 ps to −8.8 ps): ``match_q`` and ``head_q`` of a
  group to a lane's ``sum_q``, and a lane's ``lane_acc_q`` or product back to its
  ``lane_acc_q`` and ``sum_o``. In the small build ``u_combine/part_id_o`` to
  ``rob_q`` fails by 37.2 ps.
* Result ECC count into the host (small −107.8 ps): ``u_seq/u_ctrl/prep_index_q`` to
  ``u_host/u_regs/ecc_count_q``. The count leaves ``u_seq`` through many levels of
  logic and is added in the same cycle.
* Descriptor address in the ring manager (large −96.1 ps): ``pf_ring_q`` to
  ``pf_addr_q``, the selected ring base plus the wrapped index in one cycle.
* Butterfly operand stage (large −28.2 ps and −18.7 ps, lane 3): the lane control
  ``u_seq/u_pipe/lane_q`` to ``early_q[1]`` and ``mul_b_q``, through the operand
  select and the pre-adder. This path passed in the two runs before the last one,
  so it sits within the run-to-run spread. A lasting fix needs the operand select
  taken out of this cycle, either with the lane control one cycle earlier from the
  sequencer so that the lanes can register decoded selects, or with the early sum
  (``early_q``) formed one cycle later.

No register of a Montgomery multiplier, in the lanes or in the checker, is among
the failing endpoints of either build.

Layout
------

The layout results below were measured on the RTL before the multiplier and adder
changes and before the change of register keeping, and have not been run again.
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
