Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each row below is a case they worked through
that broke the plan, the fix taken into the design, and the test or run
that covers it. A second review of the plan added the cases S1 to S6, and a review of the
staged store added S7 to S11.
Test names are top-level tests (``make test``, ``+test=NAME``) unless a unit
is named.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A job leaves an NTT result resident without a compare, and the next job
       takes the faulty value as its shadow, so a consistent but wrong product
       is released.
     - high
     - Every slot a job writes is compared before any STORE of it and before
       the job's success record.
     - fault_r1_resident
   * - R2
     - A flipped crossbar select feeds x as y. Residues stay consistent, the
       port addresses match and SECDED encodes the wrong value.
     - high
     - Both address generator copies drive every steering control to its
       point of use and are compared there.
     - fault_r2_select, fault_campaign, unit butterfly (control-copy flips)
   * - R3
     - A PARAM in a job of seven commands: r is read from a set that is being
       rewritten.
     - medium
     - A job that holds a PARAM holds nothing else; any other mix is a
       descriptor error.
     - descriptor_errors
   * - R4
     - A COEF load in bit-reversed order cannot be evaluated by the Horner
       lanes.
     - medium
     - Bit-reversed order is allowed for NTT data only.
     - descriptor_errors
   * - R5
     - W built with the lg n bit reversal of F breaks every inverse transform.
     - medium
     - W[k] = omega^(-brv'(k)) with brv' over lg n - 1 bits.
     - unit param_gen, unit agen, roundtrip
   * - R6
     - One wrong loaded twiddle word, or a wrong R^2, passes the psi^n check
       and gives wrong products with success records. A PARAM hit by SLVERR
       leaves a half-old table.
     - high
     - Tables and constants are generated on chip through a residue-checked
       lane with chain-end checks. The set is invalid from the start of PARAM
       until every check passes.
     - unit param_gen (wrong psi, wrong constant, lane flips), bus_errors
   * - R7
     - A read-address mismatch or double error during a STORE: nothing blocks
       the lanes, which drain the bad coefficient into W beats with strobes.
     - high
     - A poison bit per coefficient. The beat holding it and every later beat
       of the store go out with zero strobes, and the record says the
       destination was partly written.
     - fault_r7_store, unit dma (poison in mid-store)
   * - R8
     - A flip in y before w*y escapes the output residue check when w = 0 mod
       127, and the root check sees it with probability 2/n.
     - high
     - Every multiplier operand register is checked against its residue where
       it is consumed, and the low half of T + m*p must be zero.
     - unit butterfly (y flip with w a multiple of 127), fault_campaign
   * - R9
     - A ring halts while its next descriptor sits in prefetch. The job runs on
       a halted ring, or is lost if the consumer index moved at fetch.
     - high
     - The consumer index advances only when the job's final record is written;
       the ring is checked again when the prefetched job is due.
     - unit host, ring proof (make formal), prefetch_discard
   * - R10
     - A stored double error in a twiddle word: every job on every ring that
       uses the set aborts, retries and halts in turn.
     - medium
     - A double error in a parameter set or in a slot that is not a
       destination invalidates it, the record names it, and the job is not
       retried.
     - fault_r10_twiddle_ecc
   * - R11
     - One twiddle port gives one word a cycle; the large build's layers with
       d < B and the final pass need four.
     - critical
     - B twiddle banks, entry k in bank k mod B.
     - target_busy, target_multiply, unit twiddle
   * - R12
     - Single-copy DMA address and length registers: a flipped load address
       brings in self-consistent wrong data.
     - high
     - Address and length generation duplicated and compared at every AR and
       AW handshake.
     - unit dma (address and length copy flips)
   * - R13
     - A fault with four bursts outstanding: draining, then scrubbing, then the
       record takes over 200 cycles, and a full completion ring makes it
       unbounded.
     - high
     - Scrub in parallel with the drains, the record as soon as the write
       channel is free, completion entries reserved before a job starts.
     - recovery, cpl_ring_full
   * - R14
     - A serial combine of the Horner partial sums takes about 224 cycles.
     - medium
     - Log-depth combine with the powers of r ready before the stream ends.
     - unit checker (compare latency), target_multiply
   * - R15
     - A STORE width below the bit length of p truncates coefficients.
     - low
     - Descriptor error.
     - descriptor_errors
   * - R16
     - Target 2 read two ways, 996 or 1,021 cycles.
     - low
     - The tests enforce 996.
     - target_multiply (large)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - A fault during a STORE leaves the destination partly written, and a
       retry that loads from it computes a consistent wrong product.
     - high
     - STOREs are staged on chip and written only when the job commits, after
       every check has passed. A detection before the commit leaves memory
       untouched and the job may be retried; after the first AW of the commit
       the job is never retried.
     - store_fault_retry, fault_commit
   * - S2
     - Synthesis merges the duplicated counters and data paths, so the
       comparators fold away in silicon.
     - high
     - Check copies are held inverted in their registers, and synthesis keeps
       equal registers apart. The synthesis run reports every register's fate.
     - make synth (register report: no copy bit merged), make flips (one flip
       of each kind of check copy in each synthesized netlist is detected)
   * - S3
     - A job that fails without a detector (SLVERR in a LOAD) leaves a half
       written slot marked valid.
     - high
     - Every job that ends in an error invalidates and zeroes every destination
       slot it names.
     - load_error_slot
   * - S4
     - A prefetched descriptor runs after software disables its ring, edits the
       entry and enables the ring again.
     - high
     - Disabling or halting a ring, or writing its base or size, discards a
       fetched descriptor that has not started.
     - prefetch_discard, unit host
   * - S5
     - A reset of the engine alone leaves AXI bursts open, and later traffic is
       taken as part of them.
     - medium
     - CTRL.STOP and STATUS.STOPPED; the engine is reset alone only when
       stopped, otherwise with the attached port.
     - reset_idle, reset_busy
   * - S6
     - After a failed completion-record write the finished job runs again.
     - high
     - The consumer index advances on the record's write response whatever its
       code; the record is kept in FATAL_RECORD0-3.
     - record_write_error

Review of the staged store
--------------------------

The store staging, the commit, the progress watchdog and the charging rules
were reviewed in the same way before they were built.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S7
     - After the commit has written 9 of 16 bursts, WREADY is held low for
       5,000 cycles. A watchdog bound of 4,096 fires, recovery discards
       staging and retries, and the retry loads a half-written operand and
       reports success.
     - high
     - The watchdog pauses while a VALID waits for its READY or a response is
       owed. Once the commit has started there is no retry and no staging
       discard, and PARTIAL is set for any detection or bus error after the
       first written byte.
     - commit_wready_stall, fault_commit
   * - S8
     - A flip of the AWADDR or AWLEN register in mid-commit is seen only at the
       handshake. Finishing the burst writes 256 bytes outside the destination
       or puts W beats on the bus without an AW.
     - high
     - The AW address and length are compared in both copies on the
       registered outputs before AWVALID rises and while it is held. After a
       detection every accepted burst gets exactly AWLEN + 1 beats with zero
       strobes. A completion record whose AW fails is sent once more from a
       kept copy of its address, and only a second failure is fatal. A VALID
       raised before a bus count disagreement is held until its handshake.
     - fault_aw, unit dma (record retry and VALID held through a count
       flip)
   * - S9
     - A flip in the WDATA register while WREADY is low, or a staging double
       error, has no detector, and a wrong coefficient is written under a
       success record.
     - high
     - Each beat carries its staging check bits into the W register, which is
       checked before and while WVALID is high and drives the strobes low in
       the same cycle if it fails. The commit reads staging back before its
       first AW, and a double error is a detector.
     - fault_campaign (W register and staging read data among the sites),
       store_fault_retry, unit dma
   * - S10
     - A flip in one unpack copy while the next job's descriptor is
       prefetched is counted, but the corrupted descriptor runs and stores to
       a wrong address with a success record.
     - high
     - A detection in the fetch of a descriptor for a job that has not
       started discards it, and it is fetched again, once. A second failure
       closes the entry with a FETCH_FAULT record. The word parity of the
       fetch goes with the descriptor into the sequencer's held words, and
       the record fields are held in two checked copies.
     - fault_prefetch, unit host (test_fetch_fault, test_record_fields),
       make formal (FaultyFetchNotOffered, FetchFailsAtMostTwice,
       FetchFaultAfterTwo)
   * - S11
     - STORE s1 to T, then LOAD s2 from T in the same job. The LOAD reads
       memory from before the job, because the STORE waits for the commit, so
       the product differs from the command-by-command model under a success
       record.
     - high
     - A LOAD sees memory as it was at the job's start, and descriptor
       validation fails a job in which a LOAD's range overlaps an earlier
       STORE's range.
     - load_store_overlap (overlapping ranges fail, adjacent ranges pass)

Review of the release code
--------------------------

A code review of the engine before release found the five faults C1 to C5
below in the RTL. Each was fixed against the interface document, and each has
a directed top-level test that runs in both builds. C6 and C7 were listed as
known issues of the release, C8 was found while testing their fixes, and all
three were fixed in the same way.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - C1
     - The DMA finds its two copies of a count in disagreement while AWREADY
       or ARREADY is held low. AWVALID or ARVALID is withdrawn before the
       handshake, which breaks the AXI4 protocol and can leave the
       subordinate with half a transaction.
     - high
     - After a count disagreement the DMA issues no new AR or AW, holds every
       VALID already high with its payload until the handshake, sends
       exactly AWLEN + 1 beats with zero strobes for every accepted AW, and
       restarts its counts only after the port has been quiet for 32 cycles.
     - fault_valid_held
   * - C2
     - The protocol checker was off for the whole fault campaign and the
       fault tests, so a VALID withdrawn or a payload changed after any flip
       went unseen.
     - medium
     - The checker stays on, and is off only for a job whose flip hits a
       register that drives a manager port output directly (listed in the
       verification plan).
     - fault_campaign, fault_commit, fault_aw, fault_escape
   * - C3
     - A stuck fault on the descriptor fetch path fails every fetch of one
       descriptor. The ring manager fetches it again without end, its ring
       never moves on and software sees no record.
     - high
     - A descriptor is fetched at most twice. After the second failure the
       ring gets a FETCH_FAULT record with the index and TAG as fetched, and
       halts if HALT_ON_ERROR is set. Each failed fetch counts in
       IDLE_FAULT_COUNT.
     - fault_fetch_stuck
   * - C4
     - The ring manager's hand-over register carries no parity. A flip of a
       descriptor word, the ring, the index, the attempt or a mask in the
       hand-over cycle runs the job as flipped, and a flip of ring, index or
       TAG while the job runs sends its record to the wrong place.
     - high
     - Parity covers the job from the prefetch buffer to the register that
       the sequencer reads, in every cycle. A mismatch before the start
       counts as a failed fetch. A mismatch in the record fields while the
       job runs ends it with FAULT and detector 5, and the record keeps the
       right ring, index and TAG.
     - fault_handover
   * - C5
     - A flip of the record AW address register sends the completion record
       to a wrong address, and a single transient flip ends in FATAL.
     - high
     - A record whose AW fails its copy compare is formed again from the
       ring manager's values and sent once more, counting in
       IDLE_FAULT_COUNT. Only a second failure gives the FATAL outcome.
     - fault_record_aw
   * - C6
     - A flip of a descriptor word in the hand-over register fails the job
       with FAULT and detector 5. On a ring with RETRY the retry reads the
       same register and fails the same way, because the descriptor words
       are held once.
     - medium
     - The register keeps a column word, the XOR of the 32 words, and a
       checked copy of the masks. Before a retry is offered the ring manager
       repairs one failing word, or its parity bit, from the column word, and
       failing masks from their copy. Any other pattern hands the retry over
       with the job fault raised, so it ends with FAULT and detector 5 before
       its commit.
     - fault_handover_retry, unit host (test_retry_words)
   * - C7
     - A record AW or W register check fires while the next job runs. The
       DMA reported it on its duplicate detector, so the checker charged it
       to that job, which ended with FAULT and lost its store.
     - medium
     - Record path detections leave the DMA on their own output and count
       only in IDLE_FAULT_COUNT. The record follows its retry rule and the
       running job finishes normally.
     - fault_record_aw_running, fault_record_aw, unit dma (record retry
       beside a commit), unit host (test_idle_fault_count)
   * - C8
     - STOP is set while a retry is pending. STOP holds the retry back, but
       the ring manager still counted it as a running job, so STATUS never
       read STOPPED and software waiting for it before a reset waited for
       ever.
     - medium
     - A retry held back by STOP or FATAL is not a running job, so IDLE and
       STOPPED are set while it waits. Clearing STOP hands it over.
     - fault_retry_stopped, unit host (test_retry)

Review of the sampler plan
--------------------------

One reviewer, who had only the requirements and the sampler plan, worked cases
through the datapath, the randomness, the mode changes and the budgets. The
plan was changed for each finding. Test names here are sampler tests
(``make sampler-test``, ``+test=NAME`` of ``tb_smp``) unless a unit is named.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - M1
     - Polynomials P and P+1 run back to back. P+1's first coefficients are
       already in the pipeline when P's last beat leaves, so a block-wide
       clear after P wipes them with no error, ABORT withdraws an offered beat
       and strands P+1, and ENABLE cleared leaves P+1's first beat to be
       decoded with a later eta.
     - high
     - Every stage carries valid and a polynomial tag, and an empty stage's
       share registers load zero. ABORT ends every started polynomial with its
       own closing beat after any offered beat is taken. A packet's first beat
       is taken only while ENABLE is set.
     - back_to_back, abort_in_flight, enable_clear_in_flight, random_traffic
   * - M2
     - Four generator instances seeded with the same five words produce the
       same stream, so r_0 = r_1 and a probe on the c0 adder sees y_0 - y_1
       unmasked. The weight-2 carry gadget takes two inputs built from the
       same b bits, so seven fresh bits are one short.
     - high
     - One key for all instances, and instance i takes the IV XOR i. The next
       seed is taken during the current polynomial. Eight fresh bits a
       coefficient, with a refresh before that gadget.
     - target_s1 (S1 with the reseed in every polynomial), share_stats. Two
       instances on one IV (M36) are caught by ``make sampler-leak`` at
       q = 17. The refresh removed (M39) opens no first-order leak, so the
       leakage test misses it. The sum gadget's own fresh bit already makes
       the sharing of g independent of the other input, which ``make
       sampler-leak-exact`` confirms for every probe of the adder. The
       adder's unit bench (popcount) catches M39, because the refresh bit
       then reaches no output share. The refresh is kept as a margin.
   * - M3
     - q is changed from 17 to 3,329 between polynomials. The FIFOs still hold
       values below 17, so share 1 lies in a narrow window and share 0 tracks
       c on the output bus. A MODULUS write between packets keeps 7-bit
       candidates at q = 3,329.
     - high
     - CONFIG and MODULUS are refused while ENABLE is set. On ENABLE the FIFOs
       are flushed, k and m recomputed and the FIFOs refilled before the
       first beat.
     - modulus_change (share 1 of the first coefficients after each change),
       config_refused
   * - M4
     - A gadget with its cross-domain register removed, or z formed without
       its register, passes a zero-delay t-test on register values, because
       the next register still holds a masked value.
     - high
     - S2 adds glitch-extended probes, the registers in each register's
       combinational fan-in, tested jointly.
     - the leakage test (S2 part b) and its deliberate test bugs; no
       functional test can see it
   * - M5
     - At eta 2 the padded b bit is complemented, giving y = HW(a) + 3 - HW(b)
       while eta is subtracted, so every eta 2 coefficient is one too high.
     - high
     - The adder always takes three a and three b bits, the unused third bits
       zero at eta 2, and the converter subtracts 3 for both eta.
     - vectors (eta 2 and 3, all-zero and all-one streams), unit adder_b2a

Review of the elliptic-curve engine plan
----------------------------------------

One reviewer, who had only the requirements and the plan of the
elliptic-curve engine, worked cases through the programs, the multiplier, the
checks, the outcomes and the budgets, with small Python models of the
multiplier and the X25519 ladder. The plan was changed for each finding. Test
names here are tests of the block's testbench (``make ec-test``, ``+test=NAME``
of ``tb_ec``) unless a unit bench is named.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - F1
     - X25519 ECDH with u = 9. Bit 5 of quotient digit m_3 flips in PE 2,
       where p_2 = 0xFFFFFFFF. The error is a multiple of 2^16 - 1, so a
       residue mod 2^16 - 1 passes it, and the ladder runs coherently on a
       wrong u and releases its result as success. In a model, 74% (X25519),
       37% (P-256) and 66% (P-384) of random quotient-digit flips gave a
       wrong, unreported result.
     - critical
     - Residues mod 2^17 - 1, which does not divide 2^32 - 1, with word i
       weighted 2^(32i mod 17). The input point's conversion is converted
       back and compared.
     - unit ``tb_ec_mul`` (every bit of every quotient digit and a_i register
       and of their copies, PEs with p words 0xFFFFFFFF included, none
       missed), fault_f1_conversion, the quotient digits among the sites of
       fault_campaign
   * - F2
     - P-256 ECDH. The conversion of x out of Montgomery form passes its
       residue check, then bit 9 of the write-port data register flips ahead
       of the SECDED encoder. The row is stored with a good code over wrong
       data and released as success. A lost write strobe does the same.
     - high
     - Check bits are formed at each unit's output, ahead of the write-port
       register. Before RELEASE the result elements are read back, their
       residues compared, and each coordinate converted back into Montgomery
       form and compared with the checked value.
     - fault_f2_data (the flipped bit is corrected on the read back and the
       result is right), fault_f2_strobe (FAULT), the write path among the
       sites of fault_campaign
   * - F3
     - Four multiplier slots held for the whole 130-cycle latency give one
       product every 32.5 cycles, not 24, and P-384 then takes about 411,000
       cycles against E1's 400,000.
     - high
     - Words b_j and p_j travel with the wavefront, so a slot is free when
       its last iteration leaves PE 0. The programs were scheduled step by
       step before they were fixed.
     - target_e1 on every curve and command; unit ``tb_ec_mul`` (latency and
       issue interval at s = 8 and 12)
   * - F4
     - Left-to-right square-and-multiply over p - 2 of X25519 (253 ones) is
       506 dependent products, and X25519 then takes about 134,000 cycles
       against E1's 120,000.
     - medium
     - A fixed addition chain per curve (X25519: 254 squarings and 11
       products).
     - target_e1 (X25519); the program model of the table generator runs every
       inverse against Python integers
   * - F5
     - Entropy is held idle for 50,000 cycles during RAND. The watchdog fires
       and a fault-free engine reports FAULT, twice with retry. Exempting
       RAND instead lets one flip in the entropy unit hang the engine while
       entropy is offered.
     - medium
     - The watchdog counts only cycles in which progress is possible, and the
       entropy unit counts as waiting only while ``entropy_valid_i`` is high
       and no word is taken. The entropy unit's state is held in two compared
       copies.
     - entropy_stall (success, no fault counted), fault_f5_accept (FAULT,
       cause ENTROPY), fault_watchdog
