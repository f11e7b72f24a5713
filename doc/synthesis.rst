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

The checker's modular adders (the Horner add and lane accumulator, the combine
accumulator, the record part sum and the shadow unit's ADD, SUB and MAC) are the
same ``ond_mod_add``. The shadow unit also registers a one-hot decode of its
operation at the start and picks its result with it. Synthesis had shared one ripple
adder between ADD and MAC behind the operation decode, which missed the clock by
142 ps in the small build. The shadow's subtractor reads its own copies of the two
operand registers, and each Horner lane has a modulus copy for its accumulator
beside the one for the head add.

Two checker paths are cut, without added latency, by register copies and by a
wider bound:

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

The new copies match the ``copy_q``, ``operand_a_q``, ``operand_b_q`` and
``add_p_q`` patterns of the synthesis script, so they are not joined back into
one register.

In the last ``make synth-small`` and ``make synth-large`` runs of this RTL the
endpoints of the butterfly, checker, scratchpad and twiddle units have at least
151 ps in the small build. The large build still has three groups below 150 ps:

* the Horner lane accumulator (``lane_acc_q`` and ``sum_o``, 71 ps), whose
  modular add loops on its own register and ends in a select that drives every
  bit,
* the lane operand stage (``early_q`` and ``mul_b_q``) from the sequencer's lane
  control register ``lane_q`` (82 ps) and from ``pg_active_q`` (101 ps), which
  reach the operand selects through the sequencer's output mux without a
  register.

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
tree and buffering. That estimate meets the clock with 50 ps to spare in the small
build and 68 ps in the large build. The report slacks move by up to about 250 ps
from one run to the next after small RTL changes, also in units whose RTL did not
change. Areas are in square micrometres and include the macros. A unit's worst path
is the worst path that ends in it, so it may start in another unit.

Small build, measured by ``make synth-small``:

================  =======  ========  ==========  ==========================================================
unit              cells    area      slack (ps)  worst path
================  =======  ========  ==========  ==========================================================
``u_host``         12,759   2,029.4      +155.6  ``u_ring_mgr/pf_ring_q`` to ``u_ring_mgr/pf_addr_q``
``u_dma``          23,976   5,300.2      +146.0  ``u_read/u_unpack/width_q`` to ``u_read/u_unpack/buffer_q``
``u_seq``          18,080   3,087.8      +142.7  ``u_ctrl/u_ranges/first_start_q`` to ``fail_index_q``
``u_param_gen``     8,291   1,310.0      +321.4  lane 0 ``out0_q`` to ``chain_end_q``
``u_scratchpad``    8,444   7,793.6      +231.6  ``rd_slot_hot_2_q`` to ``rd_decoded_3_q``
``u_twiddle``       2,807   7,173.9      +339.1  macro read row to ``decoded_3_q``
``u_bfly_array``   10,943   1,561.2      +157.8  ``u_seq/u_pipe/pg_active_q`` to lane 0 ``early_q[1]``
``u_checker``      40,693   6,113.9      +292.3  ``u_bind/queue_head_q`` to a group's ``fifo_q``
whole design      126,086  34,377.6      +142.7  as ``u_seq``
================  =======  ========  ==========  ==========================================================

Large build, measured by ``make synth-large``:

================  =======  ========  ==========  ==========================================================
unit              cells    area      slack (ps)  worst path
================  =======  ========  ==========  ==========================================================
``u_host``         12,797   2,030.7      +147.6  ``u_ring_mgr/pf_ring_q`` to ``u_ring_mgr/cpl_claim_q``
``u_dma``          53,011  10,282.3        −6.7  ``u_stage/write_data_q`` to a staging macro's ``wdata_in``
``u_seq``          24,946   4,417.5       +38.6  ``u_ctrl/u_ranges/first_end_q`` to ``fail_index_q``
``u_param_gen``     9,729   1,572.2       +30.9  ``state_q`` to ``imm_y_q``
``u_scratchpad``   43,225  23,607.8      +129.1  ``rd_slot_hot_2_q`` to ``rd_decoded_3_q``
``u_twiddle``       5,658  14,318.5      +211.2  macro read data to ``decoded_3_q``
``u_bfly_array``   59,315   8,461.2       +41.2  ``u_seq/u_pipe/pg_active_q`` to lane 0 ``early_q[1]``
``u_checker``     127,909  19,856.1       +95.5  a group's ``head_q`` to a lane's ``sum_q``
whole design      336,692  84,554.6        −6.7  as ``u_dma``
================  =======  ========  ==========  ==========================================================

The timing fixes cost little area. Synthesized with the same settings before them,
the merged RTL took 34,136.7 µm² (small) and 83,992.2 µm² (large), with worst
slacks of −142.2 ps and −77.1 ps, so the fixes add 0.7% in both builds. The areas
of the earlier rounds (29,672.9 and 78,340.9 µm²) predate the staged stores and the
commit.

Failing paths
-------------

The tables above are from the second timing round. After it, the DMA gained a
read-back of staging, a register in front of the staging macros and a voted W
beat count, the sequencer a registered load residue, and the residue predictor
now takes the multiplier quotient a cycle early. Two runs of ``make synth`` on
that RTL (the second differs from the first only by the predictor change)
gave:

=====  ===========  ==================================================================  =================
build  worst slack  failing endpoints                                                   layout estimate
=====  ===========  ==================================================================  =================
small  +31.3 ps     none                                                                met, 10 ps spare
large  −24.0 ps     residue predictor ``final_q`` from the quotient ``m_q`` (5)         met, 81 ps spare
small  −69.5 ps     ring manager ``cpl_claim_q`` from ``pf_ring_q`` (2)                 met, 2 ps spare
large  −102.4 ps    checker Horner ``sum_q`` of lane 3 from a group's ``head_q``        met, 46 ps spare
=====  ===========  ==================================================================  =================

The second run's failures are in units whose RTL did not change between the
two runs, which shows the spread of the report from one run to the next (up to
about 250 ps). The best figures of this work are +142.7 ps (small) and −6.7 ps
(large), from the second timing round. So the synthesis timing report of the
final RTL does not meet 400 MHz in either build, and no timing exception was
added. The layout of every unit meets 400 MHz at both corners with margin
(below), and synthesis's own layout estimate meets it in every run.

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
was 16 to 21 ps. A unit alone sees the port delays of the top at its own ports,
which is pessimistic for setup and optimistic for hold at the unit borders.

The register-file macro leaves a 0.1 µm strip of M4 open beside its pins, under its
own supply straps, and the router used it and failed with about 2,700 violations in
the scratchpad. The layout build therefore gives the router a copy of the macro's
outline with M4 blocked over the whole macro, as the platform's other macro has it,
with the same pins and size, and a 10 µm halo. The copy is made in the build folder.

The large build's butterfly array and checker are laid out at reduced size: one
lane (``ond_bfly_lane``) and one lane group of two (``ond_chk_group``). The checker's
setup, binding, combine and shadow parts are therefore laid out in the small build
only. The large DMA (53,766 cells after synthesis) and the large scratchpad (47,547)
are over 40,000 cells and have no lane or group parameter, so they were laid out
whole.

Measured by ``make pnr PNR_BUILD=<build> PNR_UNIT=<module>`` and, for equivalence,
``make equiv-unit`` with the same settings. Every row has every net routed and no
router DRC violation. Slacks are in ps (WC the slow corner, BC the fast one); area
includes the macros. The RTL is that of the staged stores with the multiplier and
adder changes of the first timing round, before the checker and ring manager timing
changes described above.

=====  ==================  =======  ======  =========  ========  ========  =======  =======  =============
build  unit                cells    macros  area µm²   setup WC  setup BC  hold WC  hold BC  equivalence
=====  ==================  =======  ======  =========  ========  ========  =======  =======  =============
small  ``ond_host``         18,197       0    2,551.8    +272.6   +1242.4    +61.9    +14.2  proved
small  ``ond_dma``          35,887       6    6,348.1    +570.4   +1072.6    +49.1     +7.0  proved
small  ``ond_seq``          28,628       0    4,008.8    +345.1    +941.0    +36.2     +3.3  proved, x free
small  ``ond_param_gen``    10,218       0    1,487.5    +556.0   +1283.1    +47.3     +8.3  proved
small  ``ond_scratchpad``   14,703      24    8,398.1    +548.0   +1417.3    +42.7     +6.5  proved
small  ``ond_twiddle``       5,591       2    7,492.1    +745.3   +1409.3    +42.0     +5.8  proved
small  ``ond_bfly_array``   10,476       0    1,444.2    +332.5   +1164.2    +37.3     +4.2  proved
small  ``ond_checker``      38,876       0    5,649.9    +407.8    +962.0    +36.2     +4.6  proved
large  ``ond_host``         18,430       0    2,575.5    +175.6   +1241.6    +56.5    +14.3  proved
large  ``ond_dma``          77,384       9   12,563.9    +403.4    +997.0    +49.0     +8.3  proved, x free
large  ``ond_seq``          44,335       0    6,644.0    +227.8    +906.9    +31.5     +2.8  proved, x free
large  ``ond_param_gen``    12,161       0    1,787.0    +272.4   +1147.2    +45.7     +8.6  proved
large  ``ond_scratchpad``   78,337      64   26,757.9    +381.7   +1249.7    +42.0     +6.1  proved
large  ``ond_twiddle``      11,853       4   15,039.3    +577.0   +1375.5    +41.5     +5.9  proved
large  ``ond_bfly_lane``    13,954       0    1,929.1    +172.5   +1088.2    +35.8     +4.5  proved
large  ``ond_chk_group``    47,911       0    6,929.9    +232.6   +1134.0    +36.1     +4.2  proved, x free
=====  ==================  =======  ======  =========  ========  ========  =======  =======  =============

The large DMA needed a second attempt. At the first try's utilization (30%) it
failed hold at BC by 2.9 ps, because hold repair reached its buffer limit in full
rows. It passes at 25% utilization and 0.50 placement density.

"x free" means that the reference holds unknown values (the sequencer reads
``cmd_q`` and ``chk_list_q`` past their ends) and the check took them as don't care,
which is a weaker claim than a proof with every unknown matched. Every proof ran
with ``rst_ni`` low for the first cycle.

Seven units were laid out again after the checker and ring manager timing round
and the DMA and sequencer fixes found by the fault tests, but before the registered
staging write, the residue predictor's early quotient and the second split of the
sequencer control, with the same make target. All pass, with every net routed and
no router DRC violation. Their routed netlists were not checked for equivalence.

=====  ==================  =======  ======  =========  ========  ========  =======  =======
build  unit                cells    macros  area µm²   setup WC  setup BC  hold WC  hold BC
=====  ==================  =======  ======  =========  ========  ========  =======  =======
small  ``ond_host``         18,157       0    2,544.3    +438.4   +1243.2    +55.9    +12.4
small  ``ond_dma``          35,407       6    6,277.2    +354.1    +980.5    +54.3    +11.1
small  ``ond_seq``          27,606       0    3,829.1    +290.8    +991.1    +31.6     +3.2
large  ``ond_host``         18,468       0    2,574.0    +404.0   +1207.7    +57.2    +13.0
large  ``ond_dma``          76,605       9   12,444.9    +351.4    +969.4    +54.6     +5.2
large  ``ond_seq``          39,392       0    5,635.6    +258.6   +1044.8    +33.1     +2.5
large  ``ond_chk_group``    58,425       0    8,197.2    +622.2   +1094.1    +35.7     +3.7
=====  ==================  =======  ======  =========  ========  ========  =======  =======

Not done: layout and equivalence of the final RTL; layout of the whole design;
timing simulation with extracted delays.
