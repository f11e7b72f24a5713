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
tree and buffering. That estimate meets the clock with 10 ps to spare in the small
build and 43 ps in the large build. Note that the report slacks move by up to about
100 ps from one run to the next after small RTL changes, because synthesis sizes each
path only as far as its own estimate requires. Areas are in square micrometres and
include the macros. A unit's worst path is the worst path that ends in it, so it may
start in another unit.

Small build, measured by ``make synth``:

================  ======  ========  ==========  ==========================================================
unit              cells   area      slack (ps)  worst path
================  ======  ========  ==========  ==========================================================
``u_host``        11,395   1,765.8       −35.4  ``u_seq/u_ctrl/prep_index_q`` to ``u_regs/ecc_count_q``
``u_dma``         14,059   2,082.9       +72.9  burst address increment, ``u_burst/beat_addr_q``
``u_seq``         12,784   2,290.2      +264.8  ``u_ctrl/prep_index_q`` to ``u_agen_check/mask_q``
``u_param_gen``    8,376   1,314.5        −1.3  ``p_q`` to ``imm_w_q``
``u_scratchpad``   8,628   7,798.0      +146.9  ``rd_select_2_q`` to ``rd_decoded_3_q``
``u_twiddle``      2,850   7,191.0      +475.7  macro row select to ``decoded_3_q``
``u_bfly_array``   8,019   1,186.8       −25.7  ``u_mont_mul/mp_q`` to ``u_mont_mul/u_q``
``u_checker``     30,058   4,843.8       −67.9  ``u_seq/u_ctrl/job_state_q`` to ``u_shadow/u_mul/mp_parts_q``
whole design      96,235  28,479.6       −67.9  as ``u_checker``
================  ======  ========  ==========  ==========================================================

Large build, measured by ``make synth``:

================  =======  ========  ==========  ==========================================================
unit              cells    area      slack (ps)  worst path
================  =======  ========  ==========  ==========================================================
``u_host``         11,325   1,764.1       +12.3  ``u_seq/u_ctrl/prep_index_q`` to ``u_regs/ecc_count_q``
``u_dma``          38,119   5,514.7       +90.4  burst address increment, ``u_burst/beat_addr_q``
``u_seq``          22,911   4,379.9      +128.4  ``u_ctrl/prep_index_q`` to ``u_agen/mask_q``
``u_param_gen``     9,949   1,580.1       +32.3  ``segment_q`` to ``chain_end_q``
``u_scratchpad``   44,785  23,824.8       −26.0  ``rd_select_2_q`` to ``rd_decoded_3_q``
``u_twiddle``       5,688  14,322.3      +342.6  macro read data to ``decoded_3_q``
``u_bfly_array``   41,736   6,280.7      −191.6  ``u_seq/u_pipe/lane_p_inv_neg_q`` to ``u_mont_mul/m_parts_q``
``u_checker``      96,740  15,775.0      −546.3  ``u_seq/u_ctrl/job_state_q`` to Horner ``u_mul/mp_parts_q``
whole design      271,388  73,453.3      −546.3  as ``u_checker``
================  =======  ========  ==========  ==========================================================

Failing paths
-------------

These paths fail in the synthesis timing report. Each must be fixed in the RTL, and
none is covered by a timing exception.

* Job constants into the checker (large −546.3 ps, small −67.9 ps). In the accept
  cycle ``u_seq/u_ctrl`` picks the parameter set from the incoming descriptor
  (``job_accept``, decoded from ``job_state_q``), selects p and −p\ :sup:`−1` from
  the twiddle store's constants (``chk_const``), and sends them without a register
  to the p inputs of every Montgomery multiplier of the checker (``mp_parts_q``,
  ``m_parts_q`` and ``product_q``). ``chk_const`` should be registered, in the
  sequencer or at the checker's inputs, and the checker should start its first
  product a cycle after the accept.
* Job constants into the butterfly lanes (large −191.6 ps). ``lane_p_q`` and
  ``lane_p_inv_neg_q`` in ``u_seq/u_pipe`` drive the constant inputs of every adder
  and multiplier of all four lanes across the unit boundary. Each lane should hold its
  own copy, loaded when the sequencer loads ``lane_p_q``. The latest path of the
  large build's layout estimate is of this kind (``lane_p_q`` to the lane output
  ``out0_q``).
* Montgomery multiplier stage 7 (small −25.7 ps, and the latest path of the small
  build's layout estimate). ``u_q`` takes the sum of T and M·p over the full 2W bits.
  The low W bits of T + M·p are zero by construction, so the carry into the upper
  half is (T mod R ≠ 0), and stage 7 needs only the upper W + 1 bits. The low-half
  check keeps its own register. On earlier RTL ``combine()`` in stage 6 also failed
  (−131 ps into ``mp_q``, large), because it adds three 2W-bit terms. Stage 6 can add
  the two cross products alone and leave the final sum to stage 7, whose carry in is
  then (T mod R ≠ 0) plus the carry out of the low W bits of M·p. The latency must
  stay at eight, because the read-to-commit latency (``IssueToCommit``) is already at
  its budget of 15 cycles.
* Checker operand fan-out (small): ``u_shadow/alu_op_q`` to ``shadow_q`` (−66.4 ps),
  the Horner ``sum_q`` to the first partial products of its multiplier (−59.5 ps),
  ``u_shadow/alu_a_q`` to the same (−53.1 ps), and the group FIFO ``read_ptr_q``
  through the head selection and ``add_mod`` into ``sum_q`` (−42.6 ps). Each operand
  register drives the 16 × 16 partial products and the modular adders together. The
  multipliers should get operand registers of their own, the FIFO should present
  its head from a register, and ``alu_result`` should be registered before
  ``shadow_q`` is written. A shadow operation comes once per command, so the added
  cycle costs little.
* Result ECC count into the host (small −35.4 ps). The count that ``u_seq`` sends
  with a job result (``result_ecc_i`` at ``u_host``) comes out of about twenty levels
  of logic behind ``u_ctrl/prep_index_q``, and ``u_host/u_regs`` adds it to
  ``ecc_count_q`` in the same cycle. It should leave ``u_seq`` from a register.
* Scratchpad read select (large −26.0 ps, and −113.6 ps on earlier RTL). The slot
  field of ``rd_select_2_q`` is compared against every slot number, and the result
  steers the slot multiplexer of every bank (127 loads), ahead of the SECDED decode
  and then the residue generation in the same cycle. Stage 2 should register the
  slot select as one-hot, one copy per bank. The data itself arrives from the macros
  with 279 ps or more to spare.
* Parameter generator (small −1.3 ps). ``imm_w_q`` receives p − ψ\ :sub:`last` and
  its residue, both computed in the same cycle. The difference is constant during
  generation and can be registered a cycle ahead. On earlier RTL ``product_check_q`` also
  failed (−71.6 ps, large), because it shifts p by ``step_q`` with a barrel shifter.
  A register that shifts p by one each step removes the shifter.

The ring manager's descriptor address (``pf_ring_q`` to ``pf_addr_q``, the selected
ring base plus the wrapped index in one cycle) failed by 51.7 ps in the large build
on earlier RTL and passes now by a small margin. Splitting the add over two states
of the prefetch machine would remove it from the list.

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
