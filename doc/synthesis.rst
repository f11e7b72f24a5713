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
  ``mul_b_q`` in each butterfly lane and in the checker's shadow unit,
  ``sum_q`` and ``factor_q`` in each checker lane, ``operand_a_q`` and
  ``operand_b_q`` in the combine stage, and ``t_copy_q``, ``p_inv_neg_copy_q``,
  ``m_copy_q`` and ``p_copy_q`` inside the multiplier).
* Modulus copies. Each lane holds its own ``p_pre_q``, ``p_post_q``, ``p_mul_q``,
  ``p_inv_neg_q`` and ``p_residue_q``, each multiplier its own ``p_final_q``, and
  each checker lane its own ``add_p_q`` and ``mul_p_q``, so that no single
  register drives every adder that needs the modulus.

We checked the result in ``registers.tsv``, which gives the fate of every register
bit (kept, merged with another bit, or removed). The name patterns of the synthesis
script match a register's own name, not its hierarchical path. The checker lanes'
``sum_q`` copies were missing from the patterns at first, and half of their bits were
joined with another copy. In the last runs of both builds no bit of these registers
is merged with another. The copy bits that are removed are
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

Both comparisons were made before the timing fixes described below, and their
worst slacks lie on paths that have since been fixed.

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
* The 62-bit sum that forms T, the multiplier's low-half sum and final
  subtraction of p, and the candidates of the lane's modular adders (x + y,
  x + y − p, x − y, x − y + p) use one Kogge-Stone adder module,
  ``ond_prefix_add``, with a width parameter. The modular adders are built from
  it in ``ond_mod_add``, which forms both candidates in parallel and keeps
  x + y − p and x − y + p in carry-save form ahead of the carry network. The lane
  keeps two guard bits in these sums and the checker one, which is all that
  reduced operands need and keeps the checker's sums at five prefix levels in the
  large build.
* The residue predictor forms its quotient term (the quotient residue times the
  scale, mod 127) from rotated copies of the quotient's two carry-save words in
  one residue tree, without a residue of m and a 7 x 7 product in a row.
* The residue generator selects between the sum and the sum plus one for its
  end-around carry instead of adding the carry in a second chain.

The checker's modular adders (the Horner add, the combine accumulator, the record
part sum and the shadow unit's ADD, SUB and MAC) are the same ``ond_mod_add``.
The shadow unit also registers a one-hot decode of its operation at the start
and picks its result with it. Synthesis had shared one ripple
adder between ADD and MAC behind the operation decode, which missed the clock by
142 ps in the small build. The shadow's subtractor reads its own copies of the two
operand registers, and each Horner lane has a modulus copy for its accumulator
beside the one for the head add.

Three checker paths are cut, without added latency, by register copies and by
wider bounds:

* Each Horner lane takes its pop, last-step and last flags from its own copy of
  the group's head control and ring match (``head_copy_q``, ``match_copy_q``).
  One head register drove the operand select of all lanes and made the Horner
  sum miss the clock by up to 102 ps in ``make synth-large``. The copies alone
  were not enough (−122.8 ps in the next ``make synth-large``), so the lane now adds the head
  value and the coefficient unconditionally and the pop picks the sum or the
  head value after the adder. A chain that is not live enters the ring as
  zero, which removes the other select in front of the adder.
* The checker's idle output no longer waits on the start of a stream that the
  stream queues would read. It takes a bound instead, a tap that meets a queued
  stream while the powers of r are not ready, which comes from registers alone.
  The bound only differs when a queued stream has no command record, so idle is
  unchanged in correct operation. The old path ran from the queue head through the
  sequencer into the DMA staging pointers (+87.6 ps in ``make synth-small``).
* The Horner lane accumulator (``lane_acc_q``) holds a value below 2p. Its
  modular add had looped on the register through the three-operand wrapped sum
  and a select of all 31 bits, and missed the clock by 27.8 ps in ``make
  synth-large``. The lane now subtracts p under a registered flag that says the
  accumulator has reached p, and forms the next flag from the same sum less p in
  parallel, so the loop holds one carry-save level and one carry network and no
  select. The flag is kept in eight copies (``acc_over_copy_q``), each driving a
  quarter of one adder's bits. The finished sum is registered unreduced with its
  flag (``sum_value_q``, ``sum_over_copy_q``), and its last subtraction of p lies
  in front of the group's snapshot register, so the lane sum keeps its latency.

The new copies match the ``copy_q``, ``operand_a_q``, ``operand_b_q`` and
``add_p_q`` patterns of the synthesis script, so they are not joined back into
one register.

Two address sums are split at their low bits. The staging range check adds the byte
count to the low address bits and picks the upper half, incremented alongside, by
their carry. The ring manager forms the completion record address from the low base
bits plus the wrapped offset, and takes the upper base bits either as they are or
from a register that holds them plus one. When the increment was formed in the
same cycle, synthesis folded it back into one carry chain. A record therefore waits one cycle after
the upper base bits change, until the register has caught up.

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
tree and buffering, which meets the clock with 72.6 ps to spare in the small build
and 34.5 ps in the large build. Synthesis gives the same result for the same
source, but the report slacks move by up to about 250 ps after small RTL
changes, also in units whose RTL did not change. Areas are in square
micrometres and include the macros. A unit's worst path is the worst path that
ends in it, so it may start in another unit. Both tables are of the final RTL,
and two runs of ``make synth`` in a row gave the same figures.

Small build, measured by ``make synth-small``:

================  =======  ========  ==========  ==========================================================
unit              cells    area      slack (ps)  worst path
================  =======  ========  ==========  ==========================================================
``u_host``         19,793   2,964.8      +264.4  ``u_ring_mgr/pf_data_q`` to ``u_ring_mgr/cpl_claim_q``
``u_dma``          27,735   5,853.1      +328.8  ``u_write/w_strb_q`` to ``u_write/w_check_q``
``u_seq``          19,137   3,229.8      +259.0  ``u_ctrl/u_ranges/first_start_q`` to ``store_below_q``
``u_param_gen``     8,822   1,403.6      +377.9  ``p_q`` to ``r2_q``
``u_scratchpad``    8,493   7,795.6      +214.9  ``rd_slot_hot_2_q`` to ``rd_decoded_3_q``
``u_twiddle``       2,806   7,174.8      +326.3  RAM wrapper ``rd_row_copy_q`` to ``decoded_3_q``
``u_bfly_array``   11,016   1,567.3      +454.6  lane 0 ``u_predict/y_q`` to ``u_predict/err_residue_q``
``u_checker``      41,098   6,177.8      +205.6  ``u_combine`` part index to ``rob_q``
whole design      139,003  36,175.2      +205.6  as ``u_checker``
================  =======  ========  ==========  ==========================================================

Large build, measured by ``make synth-large``:

================  =======  ========  ==========  ==========================================================
unit              cells    area      slack (ps)  worst path
================  =======  ========  ==========  ==========================================================
``u_host``         20,059   2,973.2      +380.2  ``u_ring_mgr/pf_ring_addr_copy_q`` to ``pf_addr_q``
``u_dma``          58,268  11,067.6      +328.3  ``u_write/w_strb_q`` to ``u_write/w_check_q``
``u_seq``          26,196   4,620.0      +287.7  ``u_ctrl/u_flow/job_state_q`` to ``u_ctrl/u_job/cmd_selected``
``u_param_gen``    10,457   1,684.3      +246.8  ``p_q`` to ``one_end_q``
``u_scratchpad``   43,682  23,658.9      +122.1  ``rd_slot_hot_2_q`` to ``rd_decoded_3_q``
``u_twiddle``       5,570  14,313.3      +211.8  macro read data to ``decoded_3_q``
``u_bfly_array``   59,994   8,540.6      +111.5  ``u_seq/u_pipe/lane_q`` to lane 1 ``early_q``
``u_checker``     131,005  20,204.4      +237.3  Horner multiplier ``mp_parts_q`` to ``mp_high_q`` (lane 3, group 1)
whole design      355,359  87,072.6      +111.5  as ``u_bfly_array``
================  =======  ========  ==========  ==========================================================

Worst paths
-----------

Neither build has a failing endpoint in the report, and no timing exception was
added. The large build had failed by 27.8 ps at the Horner lane accumulator
until the accumulator was held below 2p (see Datapath arithmetic). The checker's
worst path is now in the Horner multiplier, at +237.3 ps.

Every endpoint of the small build has 205 ps or more. In the large build two
endpoint groups lie below 150 ps:

* the butterfly lanes' operand stage ``early_q`` from the sequencer's lane
  control ``lane_q`` (+111.5 ps to +141.5 ps, lanes 1 and 2),
* the scratchpad's read decode ``rd_decoded_3_q`` from ``rd_slot_hot_2_q``
  (+122.1 ps and +136.0 ps).

In the run before the ring manager's last change, which touched neither unit,
they had +176.8 ps and +213.5 ps, an example of the movement described above.
In the layouts (below) the lane meets the clock at both corners, and the large
scratchpad misses setup at WC on paths that start at its input ports.

Layout
------

``make pnr`` lays out one unit at a time with the stock OpenROAD flow, synthesized
alone with the same libraries, from one config (``syn/pnr/config.mk``) and one
constraint file (``syn/pnr/constraint.sdc``). ``make pnr-all`` runs every unit of
both builds, and ``syn/pnr/check_unit.py`` reads each unit's reports and fails on a
missing report section, an unparsed line, an unrouted net, a router DRC violation
or negative setup or hold slack at either corner. The constraints give separate
minimum and maximum delays on every port. Setup keeps the 50 ps clock uncertainty,
and hold takes 25 ps, because the clock tree's measured register-to-register skew
was 16 to 21 ps.

Port budgets
~~~~~~~~~~~~

A path from one unit to another is split between the two layouts at a handover
time h after the clock edge. The driving unit must have the signal at its port by h
(output delay 2,450 − h ps), and the receiving unit takes it from h + 50 ps (input
delay), so the two delays of a crossing add up to the period. Each layout also
subtracts the 50 ps setup uncertainty, which leaves 50 ps for the gates and wires
of the top between the units. The unit layouts together therefore bound every path
between units, provided that the top delivers the clock edge to the clock pins of
all units at the same time.

* Most crossings hand over at 1,200 ps, which gives each side 1,250 ps.
* The constraint file lists the others, at 450 to 1,950 ps. They were set from the
  arrival at the driving port and the latest arrival that the receiving unit could
  take, as a first layout of every unit measured them.
* A unit that passes a signal through logic from one crossing to the next gets the
  time between the two handovers. The longest such chain runs from the scratchpad's
  ``scrub_busy_o`` (575 ps) through the sequencer to the checker's ``log_n_i``
  (1,275 ps), and through the checker to the twiddle store's check read (1,950 ps).
* The ports of the engine itself (AXI4-Lite, AXI4 manager, entropy and interrupt)
  keep the top's 500 ps, and so does every port of the sampler.

Each unit's own synthesis for layout reads the same constraint file. The whole-design
constraints give the top's 500 ps at the unit ports too, which would leave the
port paths built for a budget that the layout does not check.

Minimum delays give no hold credit. Inputs may change at the clock edge (0 ps),
and outputs must hold 25 ps past it (−25 ps), which with the 25 ps hold uncertainty
allows 50 ps of skew between the clock pins of two units. An input that feeds a
register directly therefore needs as much delay at the fast corner as the unit's
own clock tree, and the hold buffers that provide it cost setup time on the port
paths of the units with the deepest trees.

In the large build the lane and the lane group stand in for the butterfly array and
the checker. The crossings into the array are checked at the lane's ports, and those
into the checker only in the small build, where it is laid out whole. The checker's
own logic around its groups (whose ``in_first_i`` and ``in_log_groups_i`` hand over
at 450 ps) is likewise laid out in the small build only. The top's own register
(``lane_poison_q``) and the gates that join unit outputs are in no unit layout.

Units
~~~~~

The register-file macro leaves a 0.1 µm strip of M4 open beside its pins, under its
own supply straps, and the router used it and failed with about 2,700 violations in
the scratchpad. The layout build therefore gives the router a copy of the macro's
outline with M4 blocked over the whole macro, as the platform's other macro has it,
with the same pins and size, and a 10 µm halo. The copy is made in the build folder.

The large build's butterfly array and checker are laid out at reduced size: one
lane (``ond_bfly_lane``) and one lane group of two (``ond_chk_group``). The checker's
setup, binding, combine and shadow parts are therefore laid out in the small build
only. The large DMA (59,008 cells after its synthesis for layout) and the large
scratchpad (45,598) are over 40,000 cells and have no lane or group parameter, so
they are laid out whole.

Measured by the unit targets of ``make pnr-all`` (one unit: ``make pnr
PNR_BUILD=<build> PNR_UNIT=<module>``) and, for equivalence, ``make equiv-pnr``
(one unit: ``make equiv-unit`` with the same settings). Every row has every net
routed and no router DRC violation. Slacks are in ps (WC the slow corner, BC the
fast one), and area includes the macros.

=====  ==================  =======  ======  =========  ========  ========  =======  =======  =============
build  unit                cells    macros  area µm²   setup WC  setup BC  hold WC  hold BC  equivalence
=====  ==================  =======  ======  =========  ========  ========  =======  =======  =============
small  ``ond_host``         25,186       0    3,457.5     +22.4    +247.1    +54.8    +10.7  proved   9 s
small  ``ond_dma``          43,451       6    7,285.3     +10.0    +220.0    +41.9     +5.3  proved  16 s
small  ``ond_seq``          32,534       0    4,456.6     +30.8    +180.2    +35.5     +2.7  proved  11 s
small  ``ond_param_gen``    11,195       0    1,600.6    +153.4    +313.7    +44.2     +7.0  proved   4 s
small  ``ond_scratchpad``   15,190      24    8,446.3     +43.0    +207.5    +41.9     +5.9  proved   4 s
small  ``ond_twiddle``       6,127       2    7,558.7     +93.9    +256.2    +32.6     +4.3  proved   2 s
small  ``ond_bfly_array``   13,576       0    1,774.4     +28.5    +667.2    +41.5     +5.0  proved   8 s
small  ``ond_checker``      49,516       0    6,898.7     +84.5    +215.5    +36.4     +4.7  proved  33 s
large  ``ond_host``         25,362       0    3,467.0     +68.7    +250.1    +55.8    +10.9  proved   7 s
large  ``ond_dma``          90,706       9   14,006.3     −34.1    +230.9    +68.7     +7.2  proved  32 s
large  ``ond_seq``          45,013       0    6,259.3     +67.9    +183.1    +33.6     +2.5  proved  13 s
large  ``ond_param_gen``    12,909       0    1,924.1    +158.1    +312.1    +41.0     +6.8  proved   6 s
large  ``ond_scratchpad``   76,804      64   26,776.5     −93.8    +249.0    +40.0     +5.6  proved  21 s
large  ``ond_twiddle``      11,909       4   15,046.1     +74.1    +245.7    +73.4     +8.6  proved   3 s
large  ``ond_bfly_lane``    18,299       0    2,416.2    +146.2    +839.0    +35.7     +4.2  proved  14 s
large  ``ond_chk_group``    60,964       0    8,589.3     +44.1    +395.9    +35.3     +3.9  proved  26 s
=====  ==================  =======  ======  =========  ========  ========  =======  =======  =============

Every unit of both builds was laid out again for the port budgets above, with
``make -k -j2 NUM_CORES=3`` and the sixteen unit targets of ``pnr-all``, and each
routed unit was then proved equal to its RTL by one ``make -k -j2 equiv-pnr``. The
times in the last column are of that run, on a shared machine. Each proof runs with
``rst_ni`` low in the first cycle, and every unknown of the reference is matched,
none taken as don't care. The references of the ring manager, sequencer,
parameter generator, checker and DMA hold unknowns (the unreachable default of a
select), and their netlists agree whatever value those take.

Fourteen units pass. The large DMA and the large scratchpad miss setup at WC by
34.1 ps and 93.8 ps, every failing endpoint behind an input port:

* DMA: the store data and residue from the lanes (``st_data_i``, ``st_residue_i``,
  handover 1,500 ps) into the store queue's head register, and ``ld_ready_i``.
* Scratchpad: ``scrub_valid_i``, ``rd_y_check_i`` (handover 1,200 ps) and the lane
  write data ``wr0_data_i`` and ``wr1_data_i`` (1,500 ps).

Most of the delay on these paths is hold buffers (28 of the 39 cells on the worst
DMA path). The two units have the deepest clock trees (up to 270 ps and 365 ps of
insertion at WC), and an input that may change at the clock edge needs about as
much delay at BC before its register. Both misses are known issues.

The large twiddle store is repaired to the wider hold margin of the DMA, because
its write path into a macro missed hold at BC by 4.0 ps at the default margin.

Each proof takes the inner stages of the unit's own synthesis run, the one
that produced the layout's netlist, as hints. The checker reads these stages
with its libraries alone, so the macros must be among them. They are given to
the reference and to the check as Liberty views, which have no function, and
are compared at their pins as in the proof of a whole build. When the macros
were given as black boxes instead, the checker dropped every stage because it
found the macro defined nowhere, and the units with macros ran without hints.
The two DMA proofs were then still searching after 32 minutes of a 90-minute
budget, and a run that took the reference's unknowns as don't care was
stopped unfinished after 45 minutes.

The ring manager's check and repair of the held descriptor before a retry adds
about 4,700 cells and 640 µm² to the host unit, most of it the XOR trees over the
1,024 held bits and the write-back into the hand-over register.

The large DMA's settings in ``syn/pnr/config.mk`` (20% utilization, 0.45
placement density, hold repaired to a 20 ps margin) took three attempts when
they were set. At 25% and 0.50 it missed hold at BC by 2.8 ps, and at 20% and
0.45 without the margin by 1.3 ps. With them it meets hold at both corners.

Each synthesized build is proved equal to its RTL by ``make equiv`` with every
unknown of the reference matched (small 340 s, large 1,777 s on a shared
machine), and ``make gls flips`` runs ``param_and_multiply`` on each
synthesized netlist from unknown values, with every control output known at
the reset release (226 and 328 checks passed), and detects one flip of each
kind of check copy (address generator, sequencer pipeline, DMA burst and pack)
in each netlist. Both were run on the final RTL, after the two runs of ``make
synth`` above.

Not done: layout of the whole engine at full size, and timing simulation with
extracted delays.
