Ondangwa-NTT verification
=========================

We verify the engine from its specification (the interface document) against a
transaction-level reference model. The tests and the model were written without
reading the RTL, and where the two disagree the specification decides. The
hardest units also have their own testbenches. Everything else is checked at
the top level through the AXI4-Lite port, the AXI4 memory and the completion
records, the way software sees the block.

Testbench
---------

The top-level testbench (``dv/tb``) is class based. One environment class
drives the control port, keeps the reference model and the scoreboard, and
holds every test as a task. A test is chosen at run time with
``+test=<name>``, and the seed with ``+seed=<n>``. The same sources build both
builds, and the file lists ``tb_small.f`` and ``tb_large.f`` select the build.

===========================  ====================================================
file                         contents
===========================  ====================================================
``tb_top.sv``                the engine, the memory and entropy models, the clock,
                             cycle counters for the targets, quiet-in-reset check
``ond_tb_env.svh``           AXI4-Lite driver, ring and completion ring handling,
                             job submission and record collection, test dispatch
``ond_tb_model.svh``         reference model, command by command on slots
``ond_tb_scoreboard.svh``    record fields against the model, stored bytes
                             against the model image, coefficients below p
``ond_tb_mem.svh``           sparse memory, allowed regions, error regions,
                             coefficient packing
``ond_tb_axi_mem.sv``        AXI4 subordinate over that memory, random stalls,
                             set read and write latencies, SLVERR and DECERR,
                             one READY held low until the engine has waited
                             a set number of cycles on it
``ond_tb_axi_checker.sv``    manager rules of the specification (ID 0,
                             INCR, burst length, 4 KB, outstanding limits)
``ond_tb_entropy.sv``        random words on the entropy port, with gaps
``ond_tb_fault_inject.sv``   single-bit flips on named sites, bound into the
                             engine by ``tb_fault_small.f`` and ``tb_fault_large.f``
``ond_tb_tests*.svh``        the tests
===========================  ====================================================

The memory model answers reads after 10 cycles and write responses after 2 by
default, which is also the setting of the target measurements. A test can
raise either latency or add random stalls on every channel. Writes by the
engine are accepted only inside regions that a job has allowed, so a byte
written anywhere else fails the test at its end.

The memory and entropy models share the engine's reset. A reset therefore
always resets the attached subordinate in the same cycle.

Reference model
---------------

The model is a SystemVerilog class that runs a descriptor command by command
on its own copy of the slots and parameter sets, in plain modular arithmetic
(no Montgomery form). It predicts the record of every job (error code, failing
command, scrubbed slots) and the bytes of every store. Its checks follow the
order of the error table in the specification, and a failed job invalidates
every destination slot the job names, as the engine must.

The model is checked on its own by ``model_selftest`` against vector files
written by ``dv/scripts/gen_vectors.py``. The script computes each product
both by galois' NTT and by a schoolbook negacyclic product in Python integers,
over primes found with galois, three per n and build (``dv/tests/cases``).
``make vectors`` regenerates them and compares.

Unit tests
----------

=================  ==========================================================
testbench          what it shows
=================  ==========================================================
bankmap            the bank map is conflict-free for every n, access group
                   and distance
scratchpad         slot banks, bit reversal, SECDED correction and detection,
                   scrubbing, RAM wrappers against their macro models
twiddle            table storage in B banks, constants, SECDED
butterfly          every lane mode and the Montgomery multiplier against
                   modular arithmetic, residue detection of injected flips
param_gen          table and constant generation and the chain-end checks
agen               the layer schedule against a slot model
dma                bursts, packing at every width, unaligned buffers, bus
                   errors and abort drain against an AXI4 memory model,
                   record AW retries alone and beside a commit
host               registers, rings, round robin, records, the idle fault
                   count, repair of the held words before a retry
checker            evaluation, shadows and compares against a polynomial
                   model
=================  ==========================================================

Top-level tests
---------------

Each test ends with ``N passed, M failed`` and exits non-zero on any failure.
Every record is checked against the model unless the test says otherwise.

==========================  ====================================================
test                        what it shows
==========================  ====================================================
model_selftest              the model matches the vector files (no engine)
param_and_multiply          every vector case multiplies right
roundtrip                   INTT(NTT(a)) = a, transforms in both orders, NTT
                            loads in both orders
target_multiply             targets 1 and 2 (multiply time), product right
target_busy                 target 2 (butterfly busy ratio), transform right
descriptor_errors           every descriptor, slot, domain, set, operand,
                            permission and parameter error, and a multiply after
widths                      every width from 12 to 32 at unaligned addresses,
                            bytes beside each buffer untouched
pointwise                   ADD, SUB, PMUL, PMAC with aliased and in-place slots,
                            both parameter sets
resident_ops                commands on slots left resident by earlier jobs
bus_errors                  SLVERR and DECERR in a load, a store and a fetch
reset_traffic               reset during a job, access right after reset
rings                       four rings in round-robin order, interrupt, counts
registers                   reset values, masks, partial writes, STOP
backpressure                multiply under 50% stalls and entropy gaps
random_jobs                 random valid jobs with at most one planted error
flow_control                STOP holds jobs, two-entry completion ring
ring_errors                 halt with a prefetched descriptor, DECERR in a store
                            while another ring waits
store_fault_retry           faults during staging on a retrying ring (a flipped
                            store coefficient, a residue fault, a pack-copy
                            mismatch, a staging double error, a failed store
                            compare): memory unchanged byte for byte, then the
                            retry's success record and the right product
load_error_slot             a LOAD ended by SLVERR halfway invalidates its
                            destination, so a later NTT of it gets SLOT (ring 3)
prefetch_discard            a prefetched entry rewritten while its ring is
                            disabled: the new entry runs once, the old never
reset_idle                  STOP, STOPPED, reset, job right, accesses in the
                            first cycle after each reset
reset_busy                  resets with reads and with writes outstanding, then
                            a job right, an access right after each
record_write_error          SLVERR on a record write: FATAL, FATAL_RECORD0-3,
                            RING_CONS past the job, nothing runs until
                            CLEAR_FATAL, the job never runs again
store_error_other_ring      SLVERR halfway through a store while ring 1 waits:
                            SLVERR with PARTIAL, ring 1 product right next
two_sets                    sets of different p and n on two rings, interleaved
cpl_ring_full               a full completion ring holds the engine, each freed
                            entry lets one record through, a retrying ring
                            waits for two
fetch_error                 SLVERR on a fetch: FETCH_SLVERR, halt and HALT
                            interrupt without HALT_ON_ERROR, resumes on clear
                            (ring 2)
fault_campaign              target 3, see below
fault_recovery              target 4, detections during compute, load and store
fault_r1_resident           flip at the capture position of a resident result
fault_r2_select             flip of one lane operand select
fault_r7_store              flips on the store read path, no wrong byte stored
fault_r10_twiddle_ecc       stored double error in a twiddle word
fault_twiddle_mid_layer     the same, in the middle of a layer
staging_fill                STOREs that fill staging exactly pass, one beat more
                            is DESCRIPTOR with memory unchanged
store_then_overwrite        a STORE followed by a command that overwrites its
                            slot stores the slot as it was at the STORE
load_store_overlap          a LOAD over an earlier STORE's range (also by one
                            byte) is DESCRIPTOR, an adjacent one passes and reads
                            memory as it was before the job
commit_wready_stall         WREADY low for 10,000 cycles in mid-commit: success,
                            the watchdog does not fire
commit_slverr_other_ring    SLVERR halfway through a commit while another ring
                            waits: SLVERR, PARTIAL, COMMAND, earlier bursts
                            written, nothing after, the other job right
watchdog_register           WATCHDOG and IDLE_FAULT_COUNT reset values and access
fault_store_flag            a flip of one address generator copy's store flag is
                            detected at issue
reset_state                 after reset every slot and set is invalid
fault_commit                a flip in mid-commit: FAULT, PARTIAL, no retry
fault_aw                    flips of the AW address and length registers before
                            and while AWVALID waits: memory outside the
                            destination unchanged
fault_prefetch              a flip during a descriptor prefetch: the job runs
                            from a clean fetch with success, IDLE_FAULT_COUNT
                            counts it
fault_counters              a flip of each counter and state register on the
                            store, commit and checker paths: detected, recorded,
                            recovery within 200 cycles, next job right
fault_escape                flips of the read request fields (slot, positions
                            above log n, log n, reverse) and of the load register
                            at twelve points of a job: never a success record
                            after a detection
fault_valid_held            a DMA count or its copy flipped while AWREADY, and
                            then ARREADY, is held low until the engine has
                            waited 200 cycles: VALID and payload hold to the
                            handshake, no other AW or AR follows, the accepted
                            AW gets AWLEN + 1 beats with zero strobes, FAULT,
                            then a job right
fault_fetch_stuck           every fetch of one ring 0 descriptor flipped while
                            rings 1 and 2 carry work: two fetches, FETCH_FAULT
                            with index and TAG, IDLE_FAULT_COUNT up by two, a
                            halt with HALT_ON_ERROR and the next descriptor
                            without it, the other rings' jobs right
fault_handover              a flip of every descriptor word and of ring,
                            index, attempt, slot and set masks and TAG in the
                            hand-over cycle: a refetch or FAULT, never a job
                            run as flipped; ring, index, TAG and attempt
                            flipped while the job runs: FAULT, detector 5,
                            record to the right ring, index and TAG
fault_record_aw             the record's AW address flipped before AWVALID:
                            the record at its address, IDLE_FAULT_COUNT up by
                            one, no FATAL; flipped again on the retry: FATAL,
                            FATAL_RECORD0-3, the record address untouched
fault_handover_retry        on a ring with RETRY, a flip of every descriptor
                            word and of every other hand-over field in the
                            hand-over cycle, of a kept word while the first
                            attempt runs, and of two words at once: the retry
                            runs from good words and passes; a second flip in
                            the retry's hand-over fails it by parity; the
                            counters, RING_CONS and the halt are checked
fault_record_aw_running     the record's AW address or length, or its copy,
                            flipped while the record waits on AWREADY and the
                            next job runs, and the record's W register while
                            it waits on WREADY: IDLE_FAULT_COUNT counts it,
                            the next job passes with its product, FATAL only
                            after the second AW failure or a W failure
fault_retry_secret          the retry's secret, or the root and its inverse,
                            flipped from the hand-over to late in the retry:
                            OK with the right product or FAULT, nothing
                            written, a new entropy word for the retry
fault_record_halting        an error record sent again on a ring with
                            HALT_ON_ERROR (and RETRY): the record once at its
                            entry, the retry still runs, the ring halts, its
                            next descriptor waits, another ring is served
fault_fetch_record_retry    a descriptor fetch of ring 2 flipped while ring 0's
                            record is sent again: both jobs right,
                            IDLE_FAULT_COUNT up by two, no FATAL
fault_retry_stopped         a retry held by CTRL.STOP, with STATUS IDLE and
                            STOPPED: a RING_MASK write while it waits does not
                            reach it and holds for the next job; a descriptor
                            word flipped while it waits fails it by parity; it
                            still runs when its ring is disabled meanwhile; a
                            reset drops it; a retry held by FATAL runs after
                            CLEAR_FATAL
fault_record_aw_each        one AW flip in each of two records in a row, and
                            in a FETCH_SLVERR record: each lands once,
                            IDLE_FAULT_COUNT counts each, no FATAL
==========================  ====================================================

The fault tests need the injection module and run from ``tb_fault_<build>.f``.
The rest run from ``tb_<build>.f``.

The flip in store_fault_retry is forced on ``u_bfly_array.out0_o`` for one
cycle. The test counts cycles with ``u_seq.st_valid_o`` high from the start of
the job, and flips lane ``128 mod B`` in store beat ``128 / B``.

In reset_busy the memory latency is raised (reads 80 cycles, write responses
400) so that transactions are outstanding at the reset, and a monitor of the
manager port confirms it before the reset is applied.

Random start
------------

``make test`` runs every top-level test of each build a second time from a
random register state and random RAM contents before reset, and so do the
unit tests of the DMA, the checker and the address generator. Each build has
one fixed start seed with a readable name (``ember`` for the small build,
``quartz`` for the large one, in the Makefile), and the runs log as
``<test>.<name>.log``. The engine must leave reset with every slot and set
invalid and then pass the test. In these runs the fault campaign takes 250
jobs instead of 2,000.

Targets
-------

=====================================  ==========================================  ================
target                                 measurement                                 test
=====================================  ==========================================  ================
1: small multiply, operands resident   doorbell to last record beat, at most       target_multiply
                                       2n + 1.5 n lg n + 100 cycles, n 256, 512
2: large busy ratio                    lane-cycles over 4 x cycles from the        target_busy
                                       doorbell to the record, NTT at n 1024,
                                       at least 95%
2: large multiply                      doorbell to record, n 256, at most 996      target_multiply
3: fault campaign                      at least 99% of result-changing flips       fault_campaign
                                       reported, 2,000 jobs a build
4: recovery                            next job start at most 200 cycles after     fault_recovery
                                       the detection
=====================================  ==========================================  ================

Fault campaign
--------------

fault_campaign runs 2,000 jobs a build. Each job gets one single-bit flip on a
random site, bit and cycle: lane pipeline registers and multiplier operand
copies, sequencer pipeline registers, credit copies and the watchdog,
checker registers, scratchpad and twiddle read data and steering nets, and
the DMA's staging read data, packed beat, W and AW registers and duplicated
counts. Ring 0 runs without retry and ring 1 with it. Every job ends in one of
four classes:

* detected: a detector fired and the job's record says FAULT (or the retry
  then succeeded with the right result);
* missed: a success record with a result that differs from the model;
* no effect: a success record with the right result;
* hang: no record within the job's cycle bound.

The figure is detected / (detected + missed + hangs). A detected flip counts
whether or not it would have changed the result, because the engine stops the
job before that can be known, so the figure is an upper bound on the share of
result-changing flips that are reported. The test fails if the figure is below
99%, on any hang, on a success record for a job in which a detector fired,
and on a detection charged to another job, and it prints every missed and
hung flip with its site, bit and cycle.

Protocol checker during flips
-----------------------------

The manager port protocol checker stays on in the fault campaign and in every
fault test. A flipped register may not withdraw a VALID or change a payload
under VALID, because the engine must hold both until the handshake whatever
it detects. The checker is turned off only for a job whose flip hits one of
the registers below. Each of them drives a port with no logic in between, so
the flip itself moves the port under VALID, and the test then judges the job
by its record and by memory alone.

=========================  ===============================  ====================================
site                       register                         port moved by the flip
=========================  ===============================  ====================================
``dma aw_addr_q``          ``u_dma.u_write.aw_addr_q``      ``m_axi_awaddr``
``dma aw_len_q``           ``u_dma.u_write.aw_len_q``       ``m_axi_awlen``
``dma w_data_q``           ``u_dma.u_write.w_data_q``       ``m_axi_wdata``, and ``m_axi_wstrb``
                                                            low as its check fails
``dma w_strb_q``           ``u_dma.u_write.w_strb_q``       ``m_axi_wstrb``
``dma w_check_q``          ``u_dma.u_write.w_check_q``      ``m_axi_wstrb`` low as the check
                                                            of the W register fails
=========================  ===============================  ====================================

The copies of these registers drive no port, so a flip of a copy runs with
the checker on. In fault_aw the checker is off only while AWVALID waits, and
fault_record_aw keeps it on because its flips land before AWVALID rises. The
campaign prints how many jobs ran with the checker off and lists every job
whose flip broke the protocol, and any such job fails the run.

With the checker on, the campaign of 2,000 jobs ran 53 jobs with it off in
each build, found no protocol failure in the other 1,947, and its figure
stayed at 100% in both builds, before and after the release fixes were merged
(``make build/test/small/top_fault_campaign.log`` and the same for large).
fault_commit, fault_aw, fault_escape, fault_prefetch, fault_counters and the
other fault tests pass with it on.

Ring proof
----------

The ring manager has a bounded proof (``make formal``, ``formal/ring``). It
runs the unit alone with two rings, 3-bit indices, rings and a completion
ring of up to four entries, a record buffer of two and 512-bit beats, so a
descriptor is two beats. Software, the DMA and the sequencer are free inputs
under the assumptions of the interface document. The DMA may report a
detection in any fetch, on its request or up to its last beat.

The properties live in one module, ``ond_host_props``, which is bound into
the ring manager. The same binding is part of the host unit test and of every
top-level test, so each simulation checks them as concurrent assertions.

========================  ==============================================================
property                  meaning
========================  ==============================================================
EntryInOrder              a first attempt takes the next entry of its ring, so no entry
                          is skipped or run twice
FetchErrorInOrder         a fetch error record closes the next entry of its ring
EntryBelowProducer        a taken entry lies between the consumer and producer index
RetryOfSameEntry          attempt 1 repeats the entry just run, after a retryable fault
RetryGoesFirst            a pending retry is handed over before any new entry
OfferAllowed              no job while STOP or FATAL, and no new entry of a closed ring
FinalRecordInOrder        the consumer index passes entries in order, by final records
FinalRecordOfTakenEntry   a final record belongs to an entry that was taken
OfferedFromEntry          the offered descriptor was fetched from its entry's address
                          under the current base and size
FaultyFetchNotOffered     a fetch with a DMA detection is never handed over
========================  ==============================================================

The proof adds one check of its own. The environment gives every descriptor
a tag equal to its address, and the tag of an offered descriptor must match
its entry, which shows the data (not only the request) came from the right
place.

Results, measured by ``make formal``:

- bounded model check to depth 24 (``abc bmc3``): pass, in about 70 s
- cover to depth 40: all 8 cover points reached, among them a descriptor
  dropped for a DMA detection and then run from a clean fetch (step 15), in
  50 to 80 s

The proof is bounded. An unbounded run did not finish. A flip of the held
descriptor or its parity is not in the proof, because it needs a forced
value, and is tested in the host unit test instead.

Coverage
--------

``make coverage`` builds the top-level testbench of both builds under
Verilator with line, branch and user coverage and runs the tests of
``COVERAGE_TESTS`` on ``SEED``. It also builds and runs the scratchpad,
twiddle and DMA unit testbenches (``COVERAGE_UNITS``), because only they put
single-bit errors into the SECDED decoders and flips into the DMA's commit.
The runs are merged, and the report gives the line and branch figures of
every RTL unit (the folders of ``rtl/``) and in total, and the bins of the
test plan's cover points. A failing test still counts, because its coverage
is written at the end of the run.

fault_campaign runs its first 200 jobs here (``COVERAGE_ARGS_fault_campaign``),
which flip every kind of site and retry on ring 1. fault_r1_resident and
fault_r2_select are left out. Their flips are on nets, which Verilator drives
again at once, so the flips never take effect there and the tests fail. Both
pass in the simulator.

The target fails when:

* a model does not build, or a run writes no coverage
* the total of lines or of branches is below ``COVERAGE_MIN`` (90%)
* a covergroup of the test plan is missing, or any of its bins is not hit
* an exclusion is not found in its file, or an excluded line or branch is hit

A line counts as hit when any instance of its module hits it. Branches are the
tool's branch points (both arms of every ``if`` and of every conditional
operator), merged in the same way over the parameter variants of a module. We
do not take branches from the tool's lcov file, because it lists every line
point of a module with several parameter variants as one more branch.

The cover points are two covergroups of the testbench:

* the record, sampled on every record that the host tests and the fault tests
  read (error code OK, SLOT, SLVERR, FAULT or FETCH_SLVERR, ring, attempt and
  PARTIAL)
* one bin for each host event a test reached: prefetch discarded, completion
  ring full, retrying ring waiting for two entries, fatal record, fetch halt,
  reset when stopped, reset with reads and with writes outstanding, store
  error while a ring waits, two sets interleaved, failed load scrubbed, store
  flip applied.

Exclusions
~~~~~~~~~~

Every exclusion is listed in ``dv/scripts/coverage_report.py`` with its reason
and is found by its source text, not by a line number.

====================  ========================================  ============================================
excluded              where                                     reason
====================  ========================================  ============================================
``rtl/macros``        the whole folder, left out of the         simulation models of the platform's SRAM
                      totals and printed                        macros, which the macros replace in layout
constant functions    ``check_masks`` of ``ond_secded_enc``,    called only from localparam initializers
                      ``check_masks`` and ``positions`` of      and generate conditions, so they run at
                      ``ond_secded_dec``, ``terms_at`` of       elaboration and never in simulation
                      ``ond_residue``
X guards              ``if (!$isunknown(...))`` around the      the else path needs an unknown input,
                      immediate assertions of                   which the two-state simulator never has.
                      ``ond_secded_dec`` and ``ond_residue``    The code is compiled out for synthesis.
====================  ========================================  ============================================

These are 28 lines and 2 branches, all in ``rtl/common``.

Figures of rtl/common
~~~~~~~~~~~~~~~~~~~~~~

``rtl/common`` used to measure 79.1% of lines and 61.0% of branches. Line by
line, the misses were:

* The four constant functions above were 26 of the 28 missed lines.
  Verilator puts line points into a function body even when the function only
  runs at elaboration.
* The two X guards were the other two.
* The same function lines were counted once more among the branches, two to
  four times each, because the lcov file lists the line points of every
  parameter variant as branches.
* One real branch was missed. It is the correction path of the SECDED
  decoder (odd parity with the syndrome inside the code), which no top-level
  test reaches. The unit testbenches now cover it.

The RAM wrappers were fully covered. A generate branch that a build does not
elaborate (macro or flop array) has no points, so it is not counted as missed.

Measured coverage
-----------------

Measured by ``make coverage`` with seed 1, both builds merged, in the
``.ci/run`` of the final RTL (the runs are separate make targets, so they run
side by side):

===========  ==================  ==================
unit         lines               branches
===========  ==================  ==================
butterfly    196/200 98.0%       31/32 96.9%
checker      741/750 98.8%       186/190 97.9%
common       208/208 100%        42/42 100%
dma          864/869 99.4%       442/448 98.7%
regs         510/523 97.5%       130/134 97.0%
scratchpad   224/230 97.4%       51/54 94.4%
sequencer    1743/1768 98.6%     475/480 99.0%
top          16/16 100%          4/4 100%
twiddle      176/180 97.8%       35/38 92.1%
total        4678/4744 98.6%     1396/1422 98.2%
===========  ==================  ==================

``rtl/macros`` measures 12/12 lines and 8/8 branches. All 25 cover-point bins
are hit, among them attempt 1 from the retries of the campaign on ring 1.
Every coverage run passed.

What is left is reachable and stays in the figures:

* detector paths that the coverage tests do not reach, such as a poisoned
  word at checker setup, a store compare mismatch in the sequencer, a bad beat
  of a record write, and a fault in a prefetched descriptor
* DECERR on a descriptor fetch, where the tests use SLVERR
* saturation of the corrected-error counters
* conditions computed only for assertions in the scratchpad and the twiddle
  store, which are true only when an assertion fails. They are not excluded,
  because a fault test with the assertions turned off can make them true.

Fault campaign results
----------------------

Measured by ``make test`` (fault_campaign), seed 1:

=====  ========  ======  =========  =====  ======
build  detected  missed  no effect  hangs  figure
=====  ========  ======  =========  =====  ======
small  1,024     0       976        0      100%
large  896       0       1,104      0      100%
=====  ========  ======  =========  =====  ======

Recovery (fault_recovery and fault_counters) takes at most 131 cycles from
the detection to the next job's start in both builds.

Planted faults
--------------

A planted fault changes one line of the RTL, or a few lines for some masking
bugs of the sampler, and is kept as a row of ``dv/mutants/table.tsv`` with its
unit, file, line, kind, old text, new text and the test that must fail on it.
``make mutants`` applies each row to a copy of the tree, never to the product,
and runs the row's test (the engine's rows in the large build). A row may name
further tests, which run in order while the row survives. The runner prints a
verdict for every row and the counts of each block. A row is killed when its
test fails at run time, by a failed check, a failed assertion or the
testbench's cycle watchdog. A build error or a wall-clock time-out fails the
run and is not a kill. A unit's rows join continuous integration in the
landing where its own tests first pass (``dv/mutants/enabled.txt``), and every
unit is listed now.

We keep the table by these rules:

* ``draw.py`` draws lines with shuf from each unit's sources, half of them in
  control logic, and takes each line's fault from a fixed list of operators,
  tried in an order shuffled for each line. Lines inside assertion and cover
  macros are not drawn.
* The table was committed before any run. A row leaves it only if it no
  longer builds or its line is gone, and later draws only add rows, numbered
  after the highest one.
* A row whose line moves keeps its fault and follows its text. The runner
  finds the text within 40 lines of the row's line number.
* A survivor gets a new test, or a proof by the equivalence checker, run
  inside ``make mutants``, that the mutated copy equals the RTL. An undecided
  proof is a failure.

=================  ==========  ========================================  =====================================
block              rows        origin                                    tests
=================  ==========  ========================================  =====================================
engine             M01 to M34  30 lines drawn first and 4 later, 15 of   unit testbenches, top-level tests
                               the rows in control logic
sampler            M35 to M40  masking bugs written by hand              ``make sampler-leak``
sampler            M41 to M50  one draw of 10 lines                      top-level tests, uniform source bench
elliptic curve     M51 to M60  one draw of 10 lines, one from each unit  top-level tests, multiplier bench
                               first
elliptic curve     M61 to M66  written by hand, each defeating one       fault tests
                               check (M62 and M66 in the program table)
=================  ==========  ========================================  =====================================

Running ``draw.py`` with its default seed name (``first-draw``) on the RTL of
the first draw gives the same 30 rows again. The seed names of the later
draws were not recorded.

Results
~~~~~~~

==============  ====  ==================================================  ==================  ======
block           rows  killed by a test                                    proved equivalent   waived
==============  ====  ==================================================  ==================  ======
engine          30    28                                                  M13, M18            none
sampler         16    15 (M39 by the masked adder bench)                  M48                 none
elliptic curve  16    15 (M55 by result_words, M57 by fault_watchdog)     M56                 none
==============  ====  ==================================================  ==================  ======

``make mutants`` runs the whole table and prints these counts, and no row is
listed as a known survivor. The figures are from the ``.ci/run`` of commit
a832e6c.

A row that survives all its tests and is listed in ``dv/mutants/proved.txt``
is proved in its copy by ``make mutant-proof``. Each top named for the row is
synthesized from the copy and proved equal, from one reset cycle on and with
every unknown matched, to the RTL of the tree. Synthesis leaves assertions
out, so the proof is of the hardware, and the named tops must hold every
instance of the changed module. An undecided proof or one over its budget
(600 s a top) fails the row.

======  =====================================================  ============================  ========
row     fault                                                  tops proved                   time in CI
======  =====================================================  ============================  ========
M13     the part-select of ``valid_q`` in the Montgomery       large ``ond_bfly_array`` and  367 s
        multiplier widened past its top, which the             ``ond_checker``, which hold
        assignment cuts back to the same bits                  every instance
M18     ``rd_conflict`` never set in the scratchpad, which     large ``ond_scratchpad``      112 s
        only the ``ReadBankConflict`` assertion reads
M48     two more entries of the sampler's ``out_s1_q``,        ``ond_smp_top``               29 s
        written only with zero and never read
M56     the part-select of ``candidate_q`` in the entropy      ``ond_ec_rng``                4 s
        unit widened, cut back to one row on assignment
======  =====================================================  ============================  ========

The same step reports a difference where there is one. On M34 (scratchpad)
and M31 (butterfly) it gives not equivalent, on M49 (sampler top) it reaches
its budget undecided, and on M56's line shifted down by one word it gives not
equivalent in 10 s. M13, M18 and M48 were waived on these arguments alone
before, and M56 was counted as killed, which it never was.

The runner had taken the word watchdog anywhere in a test's log as a kill.
Every elliptic-curve log prints the cover bin ``CauseWatchdog``, so M55, M56
and M57 passed their tests and were counted as killed, and the elliptic-curve
figure of 16 of 16 caught was wrong. A kill now needs a failed check, a
failed assertion or the testbench's cycle watchdog, each of which prints its
message and the time of the failure. Every engine and sampler row that was
counted as killed before is killed again under this rule. M55 (the register
file's high-residue write taken for the other modes) now also runs
result_words, and M57 (progress only when an issue and a write-back meet)
also runs fault_watchdog, both of which fail on it.

M39 removes the refresh before the sampler adder's weight-2 carry gadget. It
opens no first-order leak, so the leakage test cannot catch it, as the notes
on the masked sampler's leakage show. Its row now runs the adder's unit bench
(``sampler_unit_popcount``) after the leakage test. The bench runs two copies
of the adder and converter on the same inputs, flips one fresh bit or mask in
one copy, and checks that the value never changes and that every fresh bit and
mask changes the output sharing in some trial. With M39 the refresh bit
reaches neither share (0 of 740 trials), and the bench fails. Applied by hand
in a copy, M35 fails it as well, on its unused bit and on the reused one,
whose two effects cancel.

Changes to the table
~~~~~~~~~~~~~~~~~~~~

* M08, M10, M25 and M28 left the table when their lines were gone. Each was
  killed until then, so no survivor was dropped and no row had to come back.
  The second draw then added M31 to M34.
* M38's old and new text were rewritten twice to follow the converter's
  lines, once for its modulus copies and once for its shared adders. Its
  fault, z used before its register, did not change. No other row's text
  changed, and moved rows changed only their line number.
* Retargeted rows keep their fault and name another test. M16 runs
  fault_store_flag, a new test that flips one address generator's store
  flag. M33 runs resident_ops, with a new assertion that a verify pass writes
  nothing. M41 to M43 and M45 to M50 moved from the sampler's smoke test or
  its register bench to its top-level tests.
* Rows with a second test keep their first one: M39 adds
  ``sampler_unit_popcount`` after the leakage test, M55 adds result_words and
  M57 adds fault_watchdog after ops_x25519_ecdh.
* Survivors killed later: M16 and M33 as above, M26 by the sequencer's
  assertion that a verify pass is only marked inside a job, M36 by the short
  leakage run's q = 17 configuration, M43 by the check in reset_traffic that
  no first beat is taken before the FIFOs fill, and M47 by the adder's
  assertions that an empty stage holds zero shares.

Netlist checks
--------------

We check the synthesized netlist of each build, and the routed netlist of each
unit that layout produces. These are release checks, run by hand and kept out
of continuous integration. ``tools/README.rst`` names the tool behind each
step.

=====================  ========================================================
target                 check
=====================  ========================================================
``make equiv``         each build's netlist equal to its RTL, whole
``make equiv-pnr``     each routed unit equal to the RTL it was built from
``make gls``           one top-level test on each netlist, from unknown values
``make flips``         one flip of each kind of check copy in each netlist
=====================  ========================================================

Equivalence
~~~~~~~~~~~

The netlist is the one of ``make synth``. The synthesis run behind these checks
also writes its inner stages, which the check takes as hints only, so they can
slow a proof but cannot make a wrong one pass. Registers are matched freely,
not one to one, and the netlist may power up in any state that the RTL can
also be in. The macros are compared at their pins. Only a proof counts as a
pass. A difference, a refused input or an undecided run within the time
budget (5,400 s by default) fails.

The RTL of both builds reads past the end of two arrays: ``cmd_q`` of the job
decoder (seven entries) and ``chk_list_q`` of the controller (five entries).
The reference holds an unknown value there, and synthesis may pick any value.
Where the reference has such a read, its unknowns are taken as don't care.
Elsewhere the netlist must agree with the RTL whatever an unknown holds.

Routed units are checked one at a time against a reference of the same unit
by ``make equiv-pnr`` (every unit) or ``make equiv-unit`` (one unit), with the
stages of the unit's own layout synthesis as hints. Their results are in the
layout table of the synthesis notes.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

The top-level testbench runs on the netlist with the ASAP7 RVT cell models,
timing paths and checks off, and the simulation models of the macros. Every
register and memory starts unknown. The file lists in ``dv/netlist`` replace
the RTL with the netlist and leave out the fault injector and the ring
properties, which name RTL hierarchy. The define ``OND_NETLIST`` leaves out
the lane-count monitor of ``tb_top.sv``, because the lane control port has no
field names in a netlist, so ``target_busy`` cannot run on a netlist.

Synthesis writes the ports of the kept units bit by bit. ``bus_view.py`` writes
a copy of the netlist in which each such port also has a bus of its old name,
driven from the bits, so that testbench paths such as ``u_bfly_array.out0_o``
still resolve. No cell or connection changes. A force on such a bus reaches
only the bus, so the host test that flips a lane output by force
(``flip_store_coefficient``) must not be run on a netlist.

``ond_nl_controls.sv`` is bound into the testbench of every netlist run. It
requires twelve control outputs to be known from the second clock edge in
reset onward: the AXI4-Lite ready and valid outputs, ``irq_o``,
``entropy_ready_o`` and the AXI4 ``awvalid``, ``wvalid``, ``bready``,
``arvalid`` and ``rready``.

Flips in the netlist
~~~~~~~~~~~~~~~~~~~~

Each flip test runs a multiply once without a flip, which must complete with
OK and the right product, and then once with one flip. The flip forces the
flip-flop's output to its complement from one falling clock edge to the next,
so the rising edge between them loads the flipped value wherever the register
holds itself. ``flip_sites.py`` finds the flip-flop through the register
record of the synthesis run and fails if the bit is not kept as a flip-flop of
its own. The test passes when the record is FAULT with the expected detector
and no wrong byte reached memory.

=====  ==========================================  ===========================  ========
kind   register bit                                flipped after                detector
=====  ==========================================  ===========================  ========
agen   ``u_seq/u_agen_check/count_q[0]``           40 cycles with lane 0 valid  COUNTER
pipe   ``u_seq/u_pipe/check_inv_q[0]``             40 cycles with lane 0 valid  COUNTER
burst  ``u_dma/u_burst_copy/total_q[0]``           the first operand read       DMA
                                                   address
pack   ``u_dma/u_stage/u_pack_copy/total_q[0]``    the fourth store beat from   DMA
                                                   the sequencer
=====  ==========================================  ===========================  ========

Results
~~~~~~~

The synthesized netlists are of the RTL with the staged stores and the
datapath timing changes. Times are wall clock on a shared machine, one thread
each.

=====================================  ======================  ======================
check                                  small                   large
=====================================  ======================  ======================
cells in the netlist                   123,906                 332,651
``make equiv``                         equal, 432 s            equal, 1,042 s
param_and_multiply                     226 passed, 24 s        328 passed, 68 s
control outputs at the reset release   all 0                   all 0
flip agen                              COUNTER, 9 s            COUNTER, 26 s
flip pipe                              COUNTER, 7 s            COUNTER, 18 s
flip burst                             DMA, 7 s                DMA, 18 s
flip pack                              DMA, 9 s                DMA, 25 s
=====================================  ======================  ======================

target_multiply also passes on both netlists, and its cycle counts (3,678 and
8,030 in the small build, 984 in the large one) equal those of the RTL.

Before the layout flow had its own check, four routed units of earlier RTL
were checked against the RTL they were laid out from, each with the stages of
a synthesis of that RTL as hints.

=====  =================  ==================================  ==============  ======
build  unit               RTL of the layout                   unknowns        time
=====  =================  ==================================  ==============  ======
small  ``ond_seq``        before the staged stores            don't care      52 s
small  ``ond_twiddle``    before the staged stores            matched         11 s
large  ``ond_chk_group``  before the staged stores            matched         79 s
large  ``ond_seq``        staged stores, old datapath         don't care      56 s
=====  =================  ==================================  ==============  ======

Two faults planted in copies of the small netlist were caught. With the DMA
duplicate detector tied low, the burst flip test failed (record OK, no
detector), and with ``m_axi_arvalid_o`` left undriven, the control output check
failed from the second edge in reset.

Not run on the netlists:

* timing simulation with back-annotated delays,
* simulation of the routed netlists, and flips in them,
* the other top-level tests and the fault campaign,

Not covered yet
---------------

* Only the first 200 jobs of the fault campaign are in the coverage run, and
  under Verilator the campaign's flips on nets take no effect.
* The cover points are sampled by the host and fault tests. The records of the
  other tests are checked but not sampled.
* The engine's reset is never applied without the memory model's. The idle
  reset relies on STATUS.STOPPED, so no transaction is outstanding when both
  go down.
