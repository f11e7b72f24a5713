// RETRY AND RECORD PATH FAULT TESTS
localparam int unsigned SecondFlipWait = 5000;  // cycles the second flip of a case may wait for the first
localparam int unsigned QuietCycles = 2000;  // no further record may come within this wait

typedef enum int unsigned {
  RetryPasses,  // the retry ends with OK and the right result
  RetryFailsParity,  // the retry ends with FAULT by hand-over parity
  RetryEither,  // either of the two, never a wrong result
  RetryPassesOrFaults  // OK and the right result, or FAULT by any detector
} retry_outcome_e;

task read_counts(output logic [31:0] idle, output logic [31:0] faults);
  lite_read(reg_addr("OND_IDLE_FAULT_COUNT"), idle);
  lite_read(reg_addr("OND_FAULT_COUNT"), faults);
endtask

task check_halted(int unsigned ring, bit expected, string what);
  logic [31:0] value;
  lite_read(ring_reg_addr("OND_RING_STATUS", ring), value);
  ond_tb_report::check(value[0] == expected, $sformatf(
                       "%s: ring %0d HALTED %0d, expected %0d", what, ring, value[0], expected));
endtask

// Arms the second flip of a case once the first has been applied
task arm_after_first(int site, int unsigned bit_index, fault_when_e when, int unsigned count,
                     output bit armed);
  u64_t start = cycle;
  armed = 0;
  while (fault_flips == 0 && cycle - start < SecondFlipWait) wait_cycles(1);
  if (fault_flips == 0) return;
  arm_fault(site, bit_index, 0, when, count);
  armed = 1;
endtask

function ond_tb_job load_only_job(int unsigned tag, int unsigned slot);
  ond_tb_job job = new(tag);
  void'(job.load(slot, operand_addr(0)));
  return job;
endfunction

// RETRY OF ONE DESCRIPTOR
// Judges a job placed on a retrying ring whose flips are armed. The first
// record is FAULT by a detector (or OK after a discarded hand-over, which
// counts as a failed fetch), and the retry follows it with the outcome asked
// for. Then no further record comes, RING_CONS is past the descriptor and the
// ring is halted exactly when HALT_ON_ERROR is set and an error record was
// written. The counters are read before the doorbell by the caller.
task judge_retry(ond_tb_job job, ond_tb_expect expect_q, int unsigned ring, bit halt,
                 int unsigned first_detector, retry_outcome_e outcome, logic [31:0] idle_before,
                 logic [31:0] faults_before, string what);
  ond_tb_record first;
  ond_tb_record retry;
  bit hung;
  bit arrived;
  bit errored = 0;
  int unsigned failed_attempts = 0;
  int unsigned wrong;
  int unsigned written;
  logic [31:0] idle_after;
  logic [31:0] faults_after;

  take_fault_record(first, hung);
  if (hung) begin
    ond_tb_report::check(0, {what, ": no completion record (hang)"});
    recover_engine();
    return;
  end
  ond_tb_report::check(fault_cycle != 0, {what, ": flip applied"});
  ond_tb_report::check(
      first.ring == ring && first.index == expect_q.record.index && first.tag == job.tag &&
                       first.attempt == 0,
      $sformatf("%s: first record for the wrong job or attempt %s", what, first.describe()));
  $display("CASE: %s: first record %s", what, first.describe());

  if (first.error == ErrOk) begin
    // Discarded before the start and fetched again
    read_counts(idle_after, faults_after);
    ond_tb_report::check(store_mismatches(expect_q.stores[0]) == 0, {
                         what, ": success record over a wrong result"});
    ond_tb_report::check(idle_after == idle_before + 1 && faults_after == faults_before, $sformatf(
                         "%s: success record, IDLE_FAULT_COUNT %0d (was %0d), FAULT_COUNT %0d (was %0d)",
                         what,
                         idle_after,
                         idle_before,
                         faults_after,
                         faults_before
                         ));
  end else begin
    errored = 1;
    failed_attempts = 1;
    ond_tb_report::check(
        first.error == ErrFault &&
                         (first_detector == 0 ? first.detector != 0 : first.detector == first_detector),
        $sformatf(
        "%s: first record %s, expected FAULT by detector %0d",
        what,
        first.describe(),
        first_detector
        ));
    ond_tb_report::check(attempt_wrote.size() == 0 || !attempt_wrote[0], {
                         what, ": the first attempt wrote bytes"});
    take_fault_record(retry, hung);
    if (hung) begin
      ond_tb_report::check(0, {what, ": no retry record (hang or no retry)"});
      recover_engine();
      return;
    end
    $display("CASE: %s: retry record %s", what, retry.describe());
    store_bytes(expect_q.stores[0], wrong, written);
    ond_tb_report::check(
        retry.ring == ring && retry.index == expect_q.record.index && retry.tag == job.tag &&
                         retry.attempt == 1,
        $sformatf("%s: retry record for the wrong job or attempt %s", what, retry.describe()));
    ond_tb_report::check(wrong == 0, $sformatf("%s: %0d wrong bytes in memory", what, wrong));
    if (retry.error == ErrOk) begin
      ond_tb_report::check(outcome != RetryFailsParity, $sformatf(
                           "%s: retry %s, expected FAULT by parity", what, retry.describe()));
      ond_tb_report::check(store_mismatches(expect_q.stores[0]) == 0, {
                           what, ": retry stored a wrong result"});
    end else begin
      failed_attempts = 2;
      ond_tb_report::check(
          outcome != RetryPasses && retry.error == ErrFault &&
              (outcome == RetryPassesOrFaults ? retry.detector != 0 :
                                                retry.detector == DetectorParity),
          $sformatf(
          "%s: retry %s, expected %s",
          what,
          retry.describe(),
          outcome == RetryPasses ? "OK" : "FAULT by the expected detector"
          ));
      ond_tb_report::check(written == 0, $sformatf("%s: failed retry wrote %0d bytes", what, written
                           ));
      follow_record(retry);
    end
    read_counts(idle_after, faults_after);
    ond_tb_report::check(idle_after == idle_before, $sformatf(
                         "%s: IDLE_FAULT_COUNT %0d, was %0d, detections were charged to the job",
                         what,
                         idle_after,
                         idle_before
                         ));
    ond_tb_report::check(faults_after == faults_before + failed_attempts, $sformatf(
                         "%s: FAULT_COUNT %0d, was %0d, %0d attempts failed",
                         what,
                         faults_after,
                         faults_before,
                         failed_attempts
                         ));
  end

  // Ring state
  record_within(QuietCycles, arrived);
  if (arrived) begin
    take_fault_record(first, hung);
    ond_tb_report::check(0, $sformatf(
                         "%s: a further record for one descriptor %s", what, first.describe()));
  end
  check_ring_cons(ring, expect_q.record.index + 1, what);
  check_halted(ring, halt && errored, what);
endtask

// A queued job waits on a halted ring, and runs once the halt is cleared
task check_halt_holds(int unsigned ring, int unsigned tag, string what);
  ond_tb_job next_job = copy_job(tag, 0, result_addr(1));
  ond_tb_expect next_q;
  ond_tb_record record;
  bit hung;
  bit arrived;
  place_job(next_job, ring, next_q, 1);
  record_within(QuietCycles, arrived);
  ond_tb_report::check(!arrived, {what, ": a job ran while the ring was halted"});
  lite_write(reg_addr("OND_IRQ_STATUS"), 32'h7);
  lite_write(ring_reg_addr("OND_RING_STATUS", ring), 1);
  take_fault_record(record, hung);
  ond_tb_report::check(!hung, {what, ": no record after the halt was cleared"});
  if (!hung) check_clean(record, next_q, next_job.tag, {what, ": job after the halt"});
  mem.revoke(placed_owner);
endtask

// HAND-OVER FLIPS ON A RETRYING RING
// Each case flips the hand-over register of a job on ring 1, which retries.
// The retry runs from the descriptor words that the ring manager keeps, so a
// single flip in the hand-over cycle or in the kept words while the job runs
// never reaches the retry. A second hand-over flip fails the retry.
task test_fault_handover_retry();
  ond_tb_case vector = first_case(MinLogN);
  int unsigned tag = 16'hD500;
  int site;
  int counter_site;
  int unsigned descriptor_lo;
  int unsigned words;
  string names[$];
  int unsigned bits[$];
  string fields[6] = '{"ring", "index", "attempt", "slot mask", "set mask", "tag"};
  string running_fields[4] = '{"ring", "index", "tag", "attempt"};
  if (!require_injector()) return;
  dut_assertions_off = 1;  // flips break the design's own invariants on purpose
  site = site_named("hand-over job_q");
  counter_site = site_named("seq check_inv_q");
  if (site < 0 || counter_site < 0) return;
  descriptor_lo = handover_lo["descriptor"];
  words = handover_width["descriptor"] / 32;
  setup_engine(RingEnable);
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);

  // Case list: one random bit of every descriptor word and of every other field
  for (int unsigned w = 0; w < words; w++) begin
    names.push_back($sformatf("descriptor word %0d", w));
    bits.push_back(descriptor_lo + 32 * w + rng.below(32));
  end
  foreach (fields[f]) begin
    int unsigned field_bit = rng.below(handover_width[fields[f]]);
    names.push_back($sformatf("%s bit %0d", fields[f], field_bit));
    bits.push_back(handover_lo[fields[f]] + field_bit);
  end

  // ONE FLIP IN THE HAND-OVER CYCLE
  // Every fourth case also halts on error: the retry still runs, then the
  // ring holds its next job until the halt is cleared.
  foreach (names[k]) begin
    ond_tb_job job = copy_job(tag++, 0, result_addr(0));
    ond_tb_expect expect_q;
    bit halt = (k % 4) == 3;
    logic [31:0] idle_before;
    logic [31:0] faults_before;
    lite_write(ring_reg_addr("OND_RING_CTRL", 1),
               RingEnable | RingRetry | (halt ? RingHaltOnError : 0));
    read_counts(idle_before, faults_before);
    clear_fault_log();
    arm_fault(site, bits[k], 0, WhenHandover, 1);
    place_job(job, 1, expect_q, 0);
    prefill(expect_q);
    watch_store(expect_q.stores[0].addr, expect_q.stores[0].length);
    lite_write(ring_reg_addr("OND_RING_PROD", 1), ring_prod[1] & 16'hFFFF);
    judge_retry(job, expect_q, 1, halt, DetectorParity, RetryPasses, idle_before, faults_before,
                $sformatf("hand-over flip of %s%s", names[k], halt ? ", halting ring" : ""));
    mem.revoke(placed_owner);
    if (halt) check_halt_holds(1, tag++, $sformatf("hand-over flip of %s", names[k]));
  end

  // THE RETRY'S HAND-OVER FLIPPED AGAIN
  // The second flip takes another bit of the same word, so it cannot undo the first
  for (int unsigned k = 0; k < 3; k++) begin
    ond_tb_job job = copy_job(tag++, 0, result_addr(0));
    ond_tb_expect expect_q;
    int unsigned word = (k == 0) ? 0 : 4 * k;  // header, then command word 0 of the LOAD and STORE
    int unsigned first_bit = rng.below(32);
    int unsigned second_bit = (first_bit + 1 + rng.below(31)) % 32;
    logic [31:0] idle_before;
    logic [31:0] faults_before;
    bit armed;
    string what = $sformatf(
        "hand-over flips of descriptor word %0d bits %0d and %0d on both attempts",
        word,
        first_bit,
        second_bit
    );
    lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable | RingRetry);
    read_counts(idle_before, faults_before);
    clear_fault_log();
    arm_fault(site, descriptor_lo + 32 * word + first_bit, 0, WhenHandover, 1);
    place_job(job, 1, expect_q, 0);
    prefill(expect_q);
    watch_store(expect_q.stores[0].addr, expect_q.stores[0].length);
    lite_write(ring_reg_addr("OND_RING_PROD", 1), ring_prod[1] & 16'hFFFF);
    arm_after_first(site, descriptor_lo + 32 * word + second_bit, WhenHandover, 1, armed);
    judge_retry(job, expect_q, 1, 0, DetectorParity, RetryFailsParity, idle_before, faults_before,
                what);
    ond_tb_report::check(fault_flips == 2, $sformatf(
                         "%s: %0d hand-overs flipped, expected 2", what, fault_flips));
    mem.revoke(placed_owner);
  end

  // TWO WORDS IN ONE HAND-OVER CYCLE
  // Bit 31 of one word and bit 0 of the next. The retry may run from clean
  // words or fail by parity, and never runs from a flipped word.
  for (int unsigned k = 0; k < 2; k++) begin
    ond_tb_job job = copy_job(tag++, 0, result_addr(0));
    ond_tb_expect expect_q;
    int unsigned word = 4 * (k + 1);
    logic [31:0] idle_before;
    logic [31:0] faults_before;
    string what = $sformatf("hand-over flip of descriptor words %0d and %0d", word, word + 1);
    lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable | RingRetry);
    read_counts(idle_before, faults_before);
    clear_fault_log();
    arm_fault(site, descriptor_lo + 32 * word + 31, 0, WhenHandover, 1);
    fault_mask = 3;
    place_job(job, 1, expect_q, 0);
    prefill(expect_q);
    watch_store(expect_q.stores[0].addr, expect_q.stores[0].length);
    lite_write(ring_reg_addr("OND_RING_PROD", 1), ring_prod[1] & 16'hFFFF);
    judge_retry(job, expect_q, 1, 0, DetectorParity, RetryEither, idle_before, faults_before, what);
    mem.revoke(placed_owner);
  end

  // A KEPT WORD FLIPPED WHILE THE FIRST ATTEMPT RUNS
  // A counter flip then fails the first attempt, and the retry must run from
  // the repaired words.
  for (int unsigned k = 0; k < 4; k++) begin
    ond_tb_job job = transform_job(tag++, result_addr(0));
    ond_tb_expect expect_q;
    int unsigned word = (k == 0) ? 0 : 4 * k;
    logic [31:0] idle_before;
    logic [31:0] faults_before;
    bit armed;
    string what = $sformatf("descriptor word %0d flipped while the first attempt runs", word);
    lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable | RingRetry);
    read_counts(idle_before, faults_before);
    clear_fault_log();
    arm_fault(site, descriptor_lo + 32 * word + rng.below(32), RunningFlipDelay, WhenAny, 1);
    place_job(job, 1, expect_q, 0);
    prefill(expect_q);
    watch_store(expect_q.stores[0].addr, expect_q.stores[0].length);
    lite_write(ring_reg_addr("OND_RING_PROD", 1), ring_prod[1] & 16'hFFFF);
    arm_after_first(counter_site, 0, WhenCompute, 8, armed);
    fault_in_attempt = 0;
    ond_tb_report::check(armed, {what, ": first flip never applied"});
    judge_retry(job, expect_q, 1, 0, 0, RetryPasses, idle_before, faults_before, what);
    mem.revoke(placed_owner);
  end

  // RECORD FIELDS FLIPPED WHILE THE JOB RUNS
  // FAULT by parity with the record where it belongs, then a retry that passes
  foreach (running_fields[f]) begin
    ond_tb_job job = transform_job(tag++, result_addr(0));
    ond_tb_expect expect_q;
    logic [31:0] idle_before;
    logic [31:0] faults_before;
    int unsigned bit_index = handover_lo[running_fields[f]] + rng.below(
        handover_width[running_fields[f]]
    );
    lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable | RingRetry);
    read_counts(idle_before, faults_before);
    clear_fault_log();
    arm_fault(site, bit_index, RunningFlipDelay, WhenAny, 1);
    place_job(job, 1, expect_q, 0);
    prefill(expect_q);
    watch_store(expect_q.stores[0].addr, expect_q.stores[0].length);
    lite_write(ring_reg_addr("OND_RING_PROD", 1), ring_prod[1] & 16'hFFFF);
    judge_retry(job, expect_q, 1, 0, DetectorParity, RetryPasses, idle_before, faults_before,
                $sformatf(
                "flip of %s bit %0d while the job runs",
                running_fields[f],
                bit_index - handover_lo[running_fields[f]]
                ));
    mem.revoke(placed_owner);
  end
  commit_clean_job(tag, vector);
endtask

// RECORD WRITES SEEN ON THE MANAGER PORT
// AWs to one record address, and the beats with a strobe high that belong to them
int unsigned record_aws;
int unsigned record_strobed_beats;
bit record_watch_on;

task watch_record_writes(u64_t addr);
  u64_t bursts[$];
  record_aws = 0;
  record_strobed_beats = 0;
  record_watch_on = 1;
  while (record_watch_on) begin
    @(posedge vif.clk);
    if (!vif.rst_n) begin
      bursts.delete();
      continue;
    end
    if (tb_top.m_axi_awvalid && tb_top.m_axi_awready) begin
      bursts.push_back(tb_top.m_axi_awaddr);
      if (tb_top.m_axi_awaddr == addr) record_aws++;
    end
    if (tb_top.m_axi_wvalid && tb_top.m_axi_wready && bursts.size() != 0) begin
      if (bursts[0] == addr && tb_top.m_axi_wstrb != '0) record_strobed_beats++;
      if (tb_top.m_axi_wlast) void'(bursts.pop_front());
    end
  end
endtask

// RECORD PATH FAULTS WHILE THE NEXT JOB RUNS
// Job A on ring 0 only loads a slot, so its completion record is the first
// AW after the doorbell. Job B on ring 1 is queued behind it. The memory
// holds AWREADY (or WREADY) low on A's record until the engine has waited
// 200 cycles, and the flip lands while B runs. The detection is counted in
// IDLE_FAULT_COUNT and fails no job: B finishes with OK and its product.
typedef struct {
  string site;
  string second_site;  // flipped on the record's second attempt, before AWVALID
  fault_when_e when;
  channel_e stall_on;
  bit fatal;
  int unsigned low_bit;  // lowest bit flipped, so an address leaves the completion ring
} record_case_t;

task test_fault_record_aw_running();
  ond_tb_case vector = first_case(MinLogN);
  int unsigned tag = 16'hD600;
  record_case_t cases_q[$];
  if (!require_injector()) return;
  dut_assertions_off = 1;  // flips break the design's own invariants on purpose
  cases_q.push_back('{"dma aw_addr_copy_q", "", WhenAwHeld, ChannelAw, 0, 4});
  cases_q.push_back('{"dma aw_len_copy_q", "", WhenAwHeld, ChannelAw, 0, 0});
  cases_q.push_back('{"dma aw_addr_q", "", WhenAwHeld, ChannelAw, 0, 12});
  cases_q.push_back('{"dma aw_len_q", "", WhenAwHeld, ChannelAw, 0, 0});
  cases_q.push_back('{"dma aw_addr_copy_q", "dma aw_addr_q", WhenAwHeld, ChannelAw, 1, 12});
  cases_q.push_back('{"dma w_check_q", "", WhenWHeld, ChannelW, 1, 0});
  cases_q.push_back('{"dma w_data_q", "", WhenWHeld, ChannelW, 1, 0});
  setup_engine(RingEnable);
  lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable);
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);

  foreach (cases_q[k]) begin
    record_case_t spec = cases_q[k];
    ond_tb_job first = load_only_job(tag++, 1);
    ond_tb_job next_job = transform_job(tag++, result_addr(2));
    ond_tb_expect first_q;
    ond_tb_expect next_q;
    ond_tb_record record;
    ond_tb_record next_record;
    u64_t record_at = record_addr(cpl_cons);
    int site = site_named(spec.site);
    int second = (spec.second_site == "") ? -1 : site_named(spec.second_site);
    bit bus = drives_bus(site) || (second >= 0 && drives_bus(second));
    bit hung;
    bit armed = 1;
    int unsigned strays = mem.stray_writes;
    int unsigned protocol_before = ond_tb_report::protocol_failures;
    int unsigned expected_idle = (second >= 0) ? 2 : 1;
    logic [31:0] idle_before;
    logic [31:0] faults_before;
    logic [31:0] idle_after;
    logic [31:0] faults_after;
    logic [31:0] value;
    string what = $sformatf("record flip of %s while the next job runs", spec.site);
    if (site < 0 || (spec.second_site != "" && second < 0)) continue;
    if (second >= 0) what = {what, ", then of ", spec.second_site, " before the resend"};

    lite_write(reg_addr("OND_IRQ_STATUS"), 32'h7);
    read_counts(idle_before, faults_before);
    mem.fill(record_at, RecordBytes, Prefill);
    vif.dut_checks_en <= !bus;
    clear_fault_log();
    watch_store(record_at, RecordBytes);
    arm_fault(site, spec.low_bit + rng.below(site_widths[site] - spec.low_bit), 0, spec.when, 1);
    fault_in_attempt = 1;
    fork
      watch_record_writes(record_at);
    join_none
    place_job(first, 0, first_q, 0);
    place_job(next_job, 1, next_q, 0);
    prefill(next_q);
    ond_tb_knobs::stall_waiting(spec.stall_on, 0, StallCycles);
    lite_write(ring_reg_addr("OND_RING_PROD", 0), ring_prod[0] & 16'hFFFF);
    lite_write(ring_reg_addr("OND_RING_PROD", 1), ring_prod[1] & 16'hFFFF);
    if (second >= 0) begin
      arm_after_first(second, 12 + rng.below(site_widths[second] - 12), WhenAwPending, 1, armed);
      fault_in_attempt = 1;
    end

    if (!spec.fatal) begin
      take_fault_record(record, hung);
      if (!hung) take_fault_record(next_record, hung);
      what = {what, ", ", fault_text()};
      ond_tb_knobs::stall_clear();
      if (hung) begin
        record_watch_on = 0;
        vif.dut_checks_en <= 1'b1;
        ond_tb_report::check(0, {what, ": no completion record (hang)"});
        recover_engine();
        lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable);
        continue;
      end
      $display("CASE: %s: records %s and %s", what, record.describe(), next_record.describe());
      ond_tb_report::check(record.ring == 0, {what, ": the first entry holds the next job's record"
                           });
      if (record.ring != 0) begin
        ond_tb_record swap = record;
        record = next_record;
        next_record = swap;
      end
      check_clean(record, first_q, first.tag, {what, ": record of the first job"});
      ond_tb_report::check(record.attempt == 0, {what, ": first job attempt"});
      check_cpl_prod(cpl_cons, {what, ": two records written"});
    end else begin
      logic [31:0] words[4];
      ond_tb_record fatal = new();
      int unsigned untouched = 0;
      int unsigned kept_bytes = (second >= 0) ? RecordBytes : AxiBytes;
      bit reached;
      u64_t start;
      wait_bit(reg_addr("OND_STATUS"), StatusFatal, 1, 50_000, reached);
      ond_tb_knobs::stall_clear();
      what = {what, ", last flip ", fault_text()};
      ond_tb_report::check(armed, {what, ": first flip never applied"});
      ond_tb_report::check(reached, {what, ": STATUS.FATAL never set"});
      lite_read(reg_addr("OND_IRQ_STATUS"), value);
      ond_tb_report::check(value[IrqFatal] == 1'b1, $sformatf(
                           "%s: IRQ_STATUS.FATAL clear (%h)", what, value));
      for (int w = 0; w < 4; w++) lite_read(FatalRecordAddr + 12'(4 * w), words[w]);
      fatal.decode(words[0], words[1], words[2], words[3]);
      $display("CASE: %s: FATAL_RECORD %s", what, fatal.describe());
      ond_tb_report::check(
          fatal.error == ErrOk && fatal.ring == 0 && fatal.attempt == 0 &&
                           fatal.index == first_q.record.index && fatal.tag == first.tag,
          $sformatf("%s: FATAL_RECORD holds %s", what, fatal.describe()));
      for (int unsigned i = 0; i < kept_bytes; i++) begin
        if (mem.read8(record_at + u64_t'(i)) == Prefill) untouched++;
      end
      ond_tb_report::check(
          untouched == kept_bytes, $sformatf(
          "%s: %0d of the first %0d record bytes written", what, kept_bytes - untouched, kept_bytes
          ));

      // The running job's record is still written, one entry on
      start = cycle;
      do begin
        wait_cycles(32);
        lite_read(reg_addr("OND_CPL_PROD"), value);
      end while (value[15:0] != 16'(cpl_cons + 2) && cycle - start < 50_000);
      hung = value[15:0] != 16'(cpl_cons + 2);
      ond_tb_report::check(!hung, $sformatf(
                           "%s: CPL_PROD %0d, expected %0d with the next job's record",
                           what,
                           value[15:0],
                           (cpl_cons + 2) & 16'hFFFF
                           ));
      next_record = new();
      next_record.read(mem, record_addr(cpl_cons + 1));
      host_cover_init();
      host_cover.record(next_record);
      $display("CASE: %s: next job record %s", what, next_record.describe());
      check_ring_cons(0, first_q.record.index + 1, what);
      clear_fatal();
    end

    record_watch_on = 0;
    check_clean(next_record, next_q, next_job.tag, {what, ": next job"});
    ond_tb_report::check(next_record.attempt == 0 && next_record.detector == 0, $sformatf(
                         "%s: next job record %s", what, next_record.describe()));
    ond_tb_report::check(fault_cycle != 0 && job_starts.size() >= 2 && fault_cycle > job_starts[1],
                         {what, ": flip applied while the next job ran"});
    read_counts(idle_after, faults_after);
    ond_tb_report::check(idle_after == idle_before + expected_idle, $sformatf(
                         "%s: IDLE_FAULT_COUNT %0d, was %0d, expected %0d more",
                         what,
                         idle_after,
                         idle_before,
                         expected_idle
                         ));
    ond_tb_report::check(
        faults_after == faults_before, $sformatf(
        "%s: FAULT_COUNT %0d, was %0d, no job failed", what, faults_after, faults_before));
    if (!spec.fatal) begin
      lite_read(reg_addr("OND_STATUS"), value);
      ond_tb_report::check(value[StatusFatal] == 1'b0, {what, ": STATUS.FATAL set"});
      lite_read(reg_addr("OND_IRQ_STATUS"), value);
      ond_tb_report::check(value[IrqFatal] == 1'b0, {what, ": IRQ_STATUS.FATAL set"});
      // The held burst went out with every strobe low, the second one wrote the record
      ond_tb_report::check(record_strobed_beats == RecordBytes / AxiBytes, $sformatf(
                           "%s: %0d strobed beats to the record address, expected %0d",
                           what,
                           record_strobed_beats,
                           RecordBytes / AxiBytes
                           ));
    end
    check_ring_cons(0, first_q.record.index + 1, what);
    check_ring_cons(1, next_q.record.index + 1, what);
    ond_tb_report::check(mem.stray_writes == strays, {what, ": bytes written outside the buffers"});
    if (!bus) begin
      ond_tb_report::check(ond_tb_report::protocol_failures == protocol_before, $sformatf(
                           "%s: %0d manager port protocol failures",
                           what,
                           ond_tb_report::protocol_failures - protocol_before
                           ));
    end
    vif.dut_checks_en <= 1'b1;
    fault_armed = 0;
    mem.revoke_all_buffers();
  end
  commit_clean_job(tag, vector);
endtask

// SECRET OF A RETRY
// A counter flip fails the first attempt of a job on ring 1, which retries,
// and the retry's secret, or the root and its inverse taken from it, is
// flipped at a set cycle of the retry. The retry ends with OK and the right
// result or with FAULT and no byte written, and it takes an entropy word
// after the first attempt's.
task test_fault_retry_secret();
  ond_tb_case vector = first_case(MinLogN);
  int unsigned tag = 16'hD700;
  int unsigned points[6] = '{0, 1, 20, 150, 400, 800};  // cycles into the retry, 0 the hand-over
  string sites[2] = '{"checker secret_q", "checker consts_q"};
  int counter_site;
  if (!require_injector()) return;
  dut_assertions_off = 1;  // flips break the design's own invariants on purpose
  counter_site = site_named("seq check_inv_q");
  if (counter_site < 0) return;
  setup_engine(RingEnable);
  lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable | RingRetry);
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);

  foreach (sites[s])
    foreach (points[k]) begin
      ond_tb_job job = transform_job(tag++, result_addr(0));
      ond_tb_expect expect_q;
      int secret_site = site_named(sites[s]);
      int unsigned secret_bit = rng.below(site_widths[secret_site]);
      logic [31:0] idle_before;
      logic [31:0] faults_before;
      bit armed;
      string what = $sformatf(
          "%s bit %0d flipped at cycle %0d of the retry", sites[s], secret_bit, points[k]
      );
      read_counts(idle_before, faults_before);
      clear_fault_log();
      arm_fault(counter_site, 0, 0, WhenCompute, 8);
      fault_in_attempt = 0;
      place_job(job, 1, expect_q, 0);
      prefill(expect_q);
      watch_store(expect_q.stores[0].addr, expect_q.stores[0].length);
      lite_write(ring_reg_addr("OND_RING_PROD", 1), ring_prod[1] & 16'hFFFF);
      arm_after_first(secret_site, secret_bit, (points[k] == 0) ? WhenHandover : WhenAny,
                      (points[k] == 0) ? 1 : points[k], armed);
      fault_in_attempt = 1;
      ond_tb_report::check(armed, {what, ": the first attempt's counter flip never applied"});
      judge_retry(job, expect_q, 1, 0, 0, RetryPassesOrFaults, idle_before, faults_before, what);
      ond_tb_report::check(
          fault_flips == 2, $sformatf(
          "%s: %0d flips applied, the secret flip missed the retry", what, fault_flips));
      ond_tb_report::check(job_words.size() >= 2 && job_words[1] != job_words[0], {
                           what, ": the retry took no entropy word of its own"});
      mem.revoke(placed_owner);
    end
  commit_clean_job(tag, vector);
endtask

// RECORD SENT AGAIN ON A HALTING RING
// Ring 0 has HALT_ON_ERROR. A job ends with an error record whose AW address
// is flipped before AWVALID, so the record is formed again. It lands once
// at its entry, ring 0 halts, and the next descriptor of ring 0, which
// follows at once, waits until the halt is cleared while ring 1 is served.
// In the second case the error is a FAULT on a ring that also retries, and
// the retry still runs.
task test_fault_record_halting();
  ond_tb_case vector = first_case(MinLogN);
  int unsigned tag = 16'hD800;
  int record_site;
  int counter_site;
  if (!require_injector()) return;
  dut_assertions_off = 1;  // flips break the design's own invariants on purpose
  record_site = site_named("dma aw_addr_q");
  counter_site = site_named("seq check_inv_q");
  if (record_site < 0 || counter_site < 0) return;
  setup_engine(RingEnable);
  lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable);
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);

  for (int unsigned retrying = 0; retrying <= 1; retrying++) begin
    ond_tb_job failing = transform_job(tag++, result_addr(0));
    ond_tb_job next_job = copy_job(tag++, 1, result_addr(1));
    ond_tb_job other = copy_job(tag++, 2, result_addr(2));
    ond_tb_expect failing_q;
    ond_tb_expect next_q;
    ond_tb_expect other_q;
    ond_tb_record record;
    ond_tb_record retry;
    bit hung;
    bit arrived;
    bit armed = 1;
    u64_t record_at = record_addr(cpl_cons);
    int unsigned strays = mem.stray_writes;
    int unsigned protocol_before = ond_tb_report::protocol_failures;
    logic [31:0] idle_before;
    logic [31:0] faults_before;
    logic [31:0] idle_after;
    logic [31:0] faults_after;
    logic [31:0] value;
    string what = retrying ? "record of a FAULT sent again on a halting, retrying ring" :
        "record of a DESCRIPTOR error sent again on a halting ring";

    if (!retrying) failing.count = 0;
    lite_write(ring_reg_addr("OND_RING_CTRL", 0),
               RingEnable | RingHaltOnError | (retrying ? RingRetry : 0));
    lite_write(reg_addr("OND_IRQ_STATUS"), 32'h7);
    read_counts(idle_before, faults_before);
    mem.fill(record_at, RecordBytes, Prefill);
    clear_fault_log();
    watch_store(record_at, RecordBytes);
    if (retrying) begin
      arm_fault(counter_site, 0, 0, WhenCompute, 8);
      fault_in_attempt = 0;
    end else begin
      arm_fault(record_site, 4 + rng.below(site_widths[record_site] - 4), 0, WhenAwPending, 1);
    end
    place_job(failing, 0, failing_q, 0);
    prefill(failing_q);
    place_job(next_job, 0, next_q, 0);
    lite_write(ring_reg_addr("OND_RING_PROD", 0), ring_prod[0] & 16'hFFFF);
    if (retrying) begin
      arm_after_first(record_site, 4 + rng.below(site_widths[record_site] - 4), WhenAwPending, 1,
                      armed);
      fault_in_attempt = -1;
      ond_tb_report::check(armed, {what, ": the counter flip never applied"});
    end

    // The error record, and the retry on the retrying ring
    take_fault_record(record, hung);
    if (!hung && retrying) take_fault_record(retry, hung);
    if (hung) begin
      ond_tb_report::check(0, {what, ": no completion record (hang)"});
      recover_engine();
      lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable);
      continue;
    end
    what = {what, ", ", fault_text()};
    $display("CASE: %s: error record %s", what, record.describe());
    ond_tb_report::check(fault_flips == (retrying ? 2 : 1), $sformatf(
                         "%s: %0d flips applied", what, fault_flips));
    ond_tb_report::check(
        record.ring == 0 && record.index == failing_q.record.index && record.tag == failing.tag &&
                         record.attempt == 0 &&
                         record.error == (retrying ? ErrFault : ErrDescriptor),
        $sformatf("%s: error record %s", what, record.describe()));
    if (retrying) begin
      $display("CASE: %s: retry record %s", what, retry.describe());
      check_clean(retry, failing_q, failing.tag, {what, ": retry"});
      ond_tb_report::check(retry.attempt == 1, {what, ": retry attempt"});
    end else begin
      follow_record(record);
    end

    // Ring 0 halted, its next descriptor held, ring 1 served
    record_within(QuietCycles, arrived);
    ond_tb_report::check(!arrived, {what, ": a job of ring 0 ran after its error record"});
    if (arrived) begin
      take_fault_record(record, hung);
      $display("CASE: %s: record on the halted ring %s", what, record.describe());
    end
    check_halted(0, 1, what);
    lite_read(reg_addr("OND_IRQ_STATUS"), value);
    ond_tb_report::check(value[IrqHalt] == 1'b1 && value[IrqFatal] == 1'b0, $sformatf(
                         "%s: IRQ_STATUS %h, expected HALT and no FATAL", what, value));
    check_ring_cons(0, failing_q.record.index + 1, what);
    read_counts(idle_after, faults_after);
    ond_tb_report::check(idle_after == idle_before + 1, $sformatf(
                         "%s: IDLE_FAULT_COUNT %0d, was %0d", what, idle_after, idle_before));
    ond_tb_report::check(faults_after == faults_before + retrying, $sformatf(
                         "%s: FAULT_COUNT %0d, was %0d", what, faults_after, faults_before));
    place_job(other, 1, other_q, 1);
    take_fault_record(record, hung);
    ond_tb_report::check(!hung, {what, ": ring 1 not served while ring 0 was halted"});
    if (!hung) check_clean(record, other_q, other.tag, {what, ": ring 1 job"});
    if (!arrived) begin
      lite_write(reg_addr("OND_IRQ_STATUS"), 32'h7);
      lite_write(ring_reg_addr("OND_RING_STATUS", 0), 1);
      take_fault_record(record, hung);
      ond_tb_report::check(!hung, {what, ": no record after the halt was cleared"});
      if (!hung) check_clean(record, next_q, next_job.tag, {what, ": ring 0 job after the halt"});
    end
    check_ring_cons(0, next_q.record.index + 1, what);
    ond_tb_report::check(mem.stray_writes == strays, {what, ": bytes written outside the buffers"});
    ond_tb_report::check(ond_tb_report::protocol_failures == protocol_before, $sformatf(
                         "%s: %0d manager port protocol failures",
                         what,
                         ond_tb_report::protocol_failures - protocol_before
                         ));
    lite_write(ring_reg_addr("OND_RING_STATUS", 0), 1);
    fault_armed = 0;
    mem.revoke_all_buffers();
  end
  commit_clean_job(tag, vector);
endtask

// FETCH FLIP WHILE ANOTHER RING'S RECORD IS SENT AGAIN
// Ring 0's job only loads, and its record AW waits on AWREADY until the
// engine has waited 200 cycles. The AW copy is flipped while it waits, so
// the record is sent again. Ring 2 is rung at that point and its descriptor
// fetch is flipped during the stall: the descriptor is fetched again and
// runs right, and each detection costs one IDLE_FAULT_COUNT step.
task test_fault_fetch_record_retry();
  ond_tb_case vector = first_case(MinLogN);
  int unsigned tag = 16'hD900;
  int copy_site;
  int fetch_site;
  if (!require_injector()) return;
  dut_assertions_off = 1;  // flips break the design's own invariants on purpose
  copy_site = site_named("dma aw_addr_copy_q");
  fetch_site = site_named("descriptor open flag copy");
  if (copy_site < 0 || fetch_site < 0) return;
  setup_engine(RingEnable);
  lite_write(ring_reg_addr("OND_RING_CTRL", 2), RingEnable);
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);

  for (int unsigned k = 0; k < 2; k++) begin
    ond_tb_job first = load_only_job(tag++, 1);
    ond_tb_job fetched = copy_job(tag++, 2, result_addr(2));
    ond_tb_expect first_q;
    ond_tb_expect fetched_q;
    ond_tb_record record;
    ond_tb_record other;
    bit hung;
    bit arrived;
    bit armed;
    u64_t record_at = record_addr(cpl_cons);
    int unsigned strays = mem.stray_writes;
    int unsigned protocol_before = ond_tb_report::protocol_failures;
    logic [31:0] idle_before;
    logic [31:0] faults_before;
    logic [31:0] idle_after;
    logic [31:0] faults_after;
    logic [31:0] value;
    string what = $sformatf("fetch flip on ring 2 while ring 0's record waits, case %0d", k);

    read_counts(idle_before, faults_before);
    clear_fault_log();
    watch_store(record_at, RecordBytes);
    arm_fault(copy_site, rng.below(site_widths[copy_site]), 0, WhenAwHeld, 1);
    place_job(first, 0, first_q, 0);
    place_job(fetched, 2, fetched_q, 0);
    prefill(fetched_q);
    fork
      watch_record_writes(record_at);
    join_none
    ond_tb_knobs::stall_waiting(ChannelAw, 0, StallCycles);
    lite_write(ring_reg_addr("OND_RING_PROD", 0), ring_prod[0] & 16'hFFFF);
    arm_after_first(fetch_site, 0, WhenFetch, FetchFlipDelay, armed);
    prefetch_lo = descriptor_addr(2, fetched_q.record.index);
    prefetch_hi = prefetch_lo + DescriptorBytes;
    lite_write(ring_reg_addr("OND_RING_PROD", 2), ring_prod[2] & 16'hFFFF);
    ond_tb_report::check(armed, {what, ": the record flip never applied"});

    take_fault_record(record, hung);
    if (!hung) take_fault_record(other, hung);
    ond_tb_knobs::stall_clear();
    record_watch_on = 0;
    if (hung) begin
      ond_tb_report::check(0, {what, ": no completion record (hang)"});
      recover_engine();
      lite_write(ring_reg_addr("OND_RING_CTRL", 2), RingEnable);
      continue;
    end
    $display("CASE: %s: records %s and %s", what, record.describe(), other.describe());
    ond_tb_report::check(record.ring == 0, {what, ": ring 0's record is not in its entry"});
    if (record.ring != 0) begin
      ond_tb_record swap = record;
      record = other;
      other  = swap;
    end
    check_clean(record, first_q, first.tag, {what, ": ring 0 record"});
    check_clean(other, fetched_q, fetched.tag, {what, ": ring 2 job"});
    ond_tb_report::check(other.attempt == 0, {what, ": ring 2 job attempt"});
    ond_tb_report::check(fault_flips == 2, $sformatf(
                         "%s: %0d flips applied, the fetch flip did not land", what, fault_flips));
    ond_tb_report::check(record_strobed_beats == RecordBytes / AxiBytes, $sformatf(
                         "%s: %0d strobed beats to the record address, expected %0d",
                         what,
                         record_strobed_beats,
                         RecordBytes / AxiBytes
                         ));
    record_within(QuietCycles, arrived);
    if (arrived) begin
      take_fault_record(record, hung);
      ond_tb_report::check(0, $sformatf("%s: a further record %s", what, record.describe()));
    end
    read_counts(idle_after, faults_after);
    ond_tb_report::check(
        idle_after == idle_before + 2, $sformatf(
        "%s: IDLE_FAULT_COUNT %0d, was %0d, expected 2 more", what, idle_after, idle_before));
    ond_tb_report::check(faults_after == faults_before, $sformatf(
                         "%s: FAULT_COUNT %0d, was %0d", what, faults_after, faults_before));
    lite_read(reg_addr("OND_STATUS"), value);
    ond_tb_report::check(value[StatusFatal] == 1'b0, {what, ": STATUS.FATAL set"});
    check_ring_cons(0, first_q.record.index + 1, what);
    check_ring_cons(2, fetched_q.record.index + 1, what);
    ond_tb_report::check(mem.stray_writes == strays, {what, ": bytes written outside the buffers"});
    ond_tb_report::check(ond_tb_report::protocol_failures == protocol_before, $sformatf(
                         "%s: %0d manager port protocol failures",
                         what,
                         ond_tb_report::protocol_failures - protocol_before
                         ));
    fault_armed = 0;
    mem.revoke_all_buffers();
  end
  commit_clean_job(tag, vector);
endtask

// A RETRY HELD BY STOP OR FATAL
localparam int unsigned RetryHeldCycles = 500;

// The first attempt of a job on ring 1 fails by a counter flip, and its
// retry is held back, by CTRL.STOP in the first two cases and by FATAL in
// the third. A held retry is no running job, so STATUS reads IDLE (and
// STOPPED) while it waits. In the first case software takes slot 0 out of
// the ring's mask before it clears STOP: the retry runs with the masks of
// the first hand-over and passes, and the next job of the ring, which uses
// slot 0, ends with PERMISSION. In the second case a descriptor word is
// flipped while the retry waits, after the check of the kept words, so the
// retry fails by parity. In the third case the first attempt's record write
// gets SLVERR, and the retry runs once FATAL is cleared. In the fourth the
// ring is disabled while the retry waits, and the retry, as part of a job
// already started, still runs. In the fifth a reset drops the retry.
task test_fault_retry_stopped();
  ond_tb_case vector = first_case(MinLogN);
  int unsigned tag = 16'hDA00;
  string names[5] = '{
      "RING_MASK written while the retry waits under STOP",
      "descriptor word flipped while the retry waits under STOP",
      "retry held by FATAL after a failed record write",
      "ring disabled while the retry waits under STOP",
      "reset while the retry waits under STOP"
  };
  int handover_site;
  int counter_site;
  if (!require_injector()) return;
  dut_assertions_off = 1;  // flips break the design's own invariants on purpose
  handover_site = site_named("hand-over job_q");
  counter_site = site_named("seq check_inv_q");
  if (handover_site < 0 || counter_site < 0) return;
  setup_engine(RingEnable);
  lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable | RingRetry);
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);

  foreach (names[k]) begin
    ond_tb_job job = transform_job(tag++, result_addr(0));
    ond_tb_expect expect_q;
    ond_tb_record first = new();
    ond_tb_record retry;
    bit by_fatal = k == 2;
    bit flip_waiting = k == 1;
    bit hung;
    bit reached;
    u64_t start;
    logic [31:0] status;
    logic [31:0] words[4];
    int unsigned word = 4 + 4 * rng.below(2);
    int unsigned wrong;
    int unsigned written;
    logic [31:0] idle_before;
    logic [31:0] faults_before;
    logic [31:0] idle_after;
    logic [31:0] faults_after;
    string what = names[k];

    read_counts(idle_before, faults_before);
    clear_fault_log();
    arm_fault(counter_site, 0, 0, WhenCompute, 8);
    fault_in_attempt = 0;
    place_job(job, 1, expect_q, 0);
    prefill(expect_q);
    watch_store(expect_q.stores[0].addr, expect_q.stores[0].length);
    if (by_fatal) mem.add_error(record_addr(cpl_cons), RecordBytes, RespSlverr);
    lite_write(ring_reg_addr("OND_RING_PROD", 1), ring_prod[1] & 16'hFFFF);
    start = cycle;
    while (job_starts.size() == 0 && cycle - start < 5000) wait_cycles(1);
    if (!by_fatal) lite_write(reg_addr("OND_CTRL"), 32'h1);

    // The first attempt's record, written or kept in FATAL_RECORD0-3
    if (by_fatal) begin
      wait_bit(reg_addr("OND_STATUS"), StatusFatal, 1, 50_000, reached);
      hung = !reached;
      if (reached) begin
        for (int w = 0; w < 4; w++) lite_read(FatalRecordAddr + 12'(4 * w), words[w]);
        first.decode(words[0], words[1], words[2], words[3]);
      end
      mem.clear_errors();
    end else begin
      take_fault_record(first, hung);
      if (!hung) wait_bit(reg_addr("OND_STATUS"), StatusStopped, 1, 5000, reached);
    end
    if (hung) begin
      ond_tb_report::check(0, {what, ": no first record (hang)"});
      lite_write(reg_addr("OND_CTRL"), 32'h0);
      clear_fatal();
      recover_engine();
      lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable | RingRetry);
      continue;
    end
    wait_cycles(RetryHeldCycles);
    lite_read(reg_addr("OND_STATUS"), status);
    $display("CASE: %s: first record %s, STATUS %h while the retry waits", what, first.describe(),
             status);
    ond_tb_report::check(
        first.error == ErrFault && first.detector != 0 && first.attempt == 0 &&
                         first.ring == 1 && first.index == expect_q.record.index &&
                         first.tag == job.tag,
        $sformatf("%s: first record %s", what, first.describe()));
    ond_tb_report::check(job_starts.size() == 1, $sformatf(
                         "%s: the retry was not held back (%0d starts)", what, job_starts.size()));
    ond_tb_report::check(
        status == (by_fatal ? 32'h5 : 32'h3), $sformatf(
        "%s: STATUS %h while the retry waits, expected %h", what, status, by_fatal ? 32'h5 : 32'h3
        ));
    check_ring_cons(1, expect_q.record.index, {what, ": while the retry waits"});

    // A reset drops the held retry, so no record of it may come after
    if (k == 4) begin
      bit arrived;
      fault_armed = 0;
      recover_engine();
      lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable | RingRetry);
      record_within(QuietCycles, arrived);
      ond_tb_report::check(!arrived, {what, ": a record after the reset"});
      if (arrived) begin
        take_fault_record(retry, hung);
        $display("CASE: %s: record after the reset %s", what, retry.describe());
      end
      check_cpl_prod(cpl_cons, {what, ": after the reset"});
      continue;
    end

    // Change while the retry waits, then let it go
    if (k == 3) begin
      lite_write(ring_reg_addr("OND_RING_CTRL", 1), 0);
    end else if (flip_waiting) begin
      fault_in_attempt = -1;
      arm_fault(handover_site, handover_lo["descriptor"] + 32 * word + rng.below(32), 0, WhenAny,
                1);
      start = cycle;
      while (fault_flips < 2 && cycle - start < 100) wait_cycles(1);
      ond_tb_report::check(fault_flips == 2, {what, ": the waiting flip was not applied"});
    end else if (!by_fatal) begin
      set_ring_mask(1, 'h3FE);
    end
    if (by_fatal) clear_fatal();
    else lite_write(reg_addr("OND_CTRL"), 32'h0);

    take_fault_record(retry, hung);
    if (hung) begin
      ond_tb_report::check(0, {what, ": no retry record (hang)"});
      recover_engine();
      lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable | RingRetry);
      set_ring_mask(1, 'h3FF);
      continue;
    end
    $display("CASE: %s: retry record %s", what, retry.describe());
    store_bytes(expect_q.stores[0], wrong, written);
    ond_tb_report::check(
        retry.ring == 1 && retry.index == expect_q.record.index && retry.tag == job.tag &&
                         retry.attempt == 1,
        $sformatf("%s: retry record for the wrong job or attempt %s", what, retry.describe()));
    ond_tb_report::check(wrong == 0, $sformatf("%s: %0d wrong bytes in memory", what, wrong));
    if (flip_waiting) begin
      ond_tb_report::check(
          retry.error == ErrFault && retry.detector == DetectorParity && written == 0, $sformatf(
          "%s: retry %s with %0d bytes written, expected FAULT by parity and none",
          what,
          retry.describe(),
          written
          ));
      follow_record(retry);
    end else begin
      ond_tb_report::check(retry.error == ErrOk && store_mismatches(expect_q.stores[0]) == 0,
                           $sformatf("%s: retry %s", what, retry.describe()));
    end
    read_counts(idle_after, faults_after);
    ond_tb_report::check(
        idle_after == idle_before && faults_after == faults_before + 1 + flip_waiting, $sformatf(
        "%s: IDLE_FAULT_COUNT %0d (was %0d), FAULT_COUNT %0d (was %0d)",
        what,
        idle_after,
        idle_before,
        faults_after,
        faults_before
        ));
    check_ring_cons(1, expect_q.record.index + 1, what);
    mem.revoke(placed_owner);
    if (k == 3) lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable | RingRetry);

    // The new mask holds for the next job of the ring
    if (k == 0) begin
      ond_tb_job next_job = copy_job(tag++, 0, result_addr(1));
      ond_tb_expect next_q;
      ond_tb_record record;
      place_job(next_job, 1, next_q, 1);
      take_fault_record(record, hung);
      ond_tb_report::check(
          !hung && next_q.record.error == ErrPermission && record.error == ErrPermission &&
                           record.index == next_q.record.index,
          $sformatf("%s: next job record %s, expected PERMISSION", what, record.describe()));
      mem.revoke(placed_owner);
      set_ring_mask(1, 'h3FF);
    end
  end
  commit_clean_job(tag, vector);
endtask

// ONE RECORD AW FLIP IN EACH OF TWO RECORDS
// Two records in a row each have their AW address flipped once before
// AWVALID. Each is formed again and lands, and neither makes FATAL, because
// only a second failure of the same record does. Then a FETCH_SLVERR record
// is flipped once in the same way and still lands with the fetched TAG.
task test_fault_record_aw_each();
  ond_tb_case vector = first_case(MinLogN);
  int unsigned tag = 16'hDB00;
  int site;
  if (!require_injector()) return;
  dut_assertions_off = 1;  // flips break the design's own invariants on purpose
  site = site_named("dma aw_addr_q");
  if (site < 0) return;
  setup_engine(RingEnable);
  lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable);
  lite_write(ring_reg_addr("OND_RING_CTRL", 2), RingEnable);
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);

  // TWO RECORDS
  begin
    ond_tb_job first = load_only_job(tag++, 1);
    ond_tb_job second = load_only_job(tag++, 2);
    ond_tb_expect first_q;
    ond_tb_expect second_q;
    ond_tb_record records[2];
    bit hung = 0;
    bit armed;
    u64_t first_at = record_addr(cpl_cons);
    u64_t second_at = record_addr(cpl_cons + 1);
    int unsigned strays = mem.stray_writes;
    int unsigned protocol_before = ond_tb_report::protocol_failures;
    logic [31:0] idle_before;
    logic [31:0] faults_before;
    logic [31:0] idle_after;
    logic [31:0] faults_after;
    logic [31:0] value;
    string what = "one AW flip in each of two records";

    lite_write(reg_addr("OND_IRQ_STATUS"), 32'h7);
    read_counts(idle_before, faults_before);
    mem.fill(first_at, 2 * RecordBytes, Prefill);
    clear_fault_log();
    watch_store(first_at, RecordBytes);
    arm_fault(site, 4 + rng.below(site_widths[site] - 4), 0, WhenAwPending, 1);
    place_job(first, 0, first_q, 0);
    place_job(second, 1, second_q, 0);
    lite_write(ring_reg_addr("OND_RING_PROD", 0), ring_prod[0] & 16'hFFFF);
    lite_write(ring_reg_addr("OND_RING_PROD", 1), ring_prod[1] & 16'hFFFF);
    arm_after_first(site, 4 + rng.below(site_widths[site] - 4), WhenAwPending, 1, armed);
    watch_store(second_at, RecordBytes);
    foreach (records[r]) if (!hung) take_fault_record(records[r], hung);
    if (hung) begin
      ond_tb_report::check(0, {what, ": no completion record (hang)"});
      recover_engine();
      lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable);
      lite_write(ring_reg_addr("OND_RING_CTRL", 2), RingEnable);
    end else begin
      $display("CASE: %s: records %s and %s", what, records[0].describe(), records[1].describe());
      ond_tb_report::check(armed && fault_flips == 2, $sformatf(
                           "%s: %0d flips applied, expected 2", what, fault_flips));
      check_clean(records[0], first_q, first.tag, {what, ": first record"});
      check_clean(records[1], second_q, second.tag, {what, ": second record"});
      read_counts(idle_after, faults_after);
      ond_tb_report::check(idle_after == idle_before + 2 && faults_after == faults_before,
                           $sformatf(
                           "%s: IDLE_FAULT_COUNT %0d (was %0d), FAULT_COUNT %0d (was %0d)",
                           what,
                           idle_after,
                           idle_before,
                           faults_after,
                           faults_before
                           ));
      lite_read(reg_addr("OND_STATUS"), value);
      ond_tb_report::check(value[StatusFatal] == 1'b0, {what, ": STATUS.FATAL set"});
      check_cpl_prod(cpl_cons, {what, ": two records written"});
      check_ring_cons(0, first_q.record.index + 1, what);
      check_ring_cons(1, second_q.record.index + 1, what);
      ond_tb_report::check(mem.stray_writes == strays, {what, ": bytes written outside the buffers"
                           });
      ond_tb_report::check(ond_tb_report::protocol_failures == protocol_before, $sformatf(
                           "%s: %0d manager port protocol failures",
                           what,
                           ond_tb_report::protocol_failures - protocol_before
                           ));
    end
    fault_armed = 0;
    lite_read(reg_addr("OND_STATUS"), value);
    if (value[StatusFatal]) clear_fatal();
  end

  // A FETCH_SLVERR RECORD
  begin
    ond_tb_job job = load_only_job(tag++, 1);
    ond_tb_record record;
    bit hung;
    int unsigned ring = 2;
    int unsigned index = ring_prod[ring];
    u64_t record_at = record_addr(cpl_cons);
    logic [31:0] idle_before;
    logic [31:0] faults_before;
    logic [31:0] idle_after;
    logic [31:0] faults_after;
    logic [31:0] value;
    string what = "one AW flip of a FETCH_SLVERR record";

    lite_write(reg_addr("OND_IRQ_STATUS"), 32'h7);
    read_counts(idle_before, faults_before);
    mem.fill(record_at, RecordBytes, Prefill);
    clear_fault_log();
    watch_store(record_at, RecordBytes);
    arm_fault(site, 4 + rng.below(site_widths[site] - 4), 0, WhenAwPending, 1);
    fault_without_job = 1;  // a fetch error record follows no job start
    mem.add_error(descriptor_addr(ring, index), 16, RespSlverr);
    post_raw(job, ring);
    take_fault_record(record, hung);
    mem.clear_errors();
    what = {what, ", ", fault_text()};
    if (hung) begin
      ond_tb_report::check(0, {what, ": no completion record (hang)"});
      recover_engine();
    end else begin
      $display("CASE: %s: record %s", what, record.describe());
      ond_tb_report::check(fault_flips == 1, {what, ": flip applied before AWVALID"});
      ond_tb_report::check(
          record.error == ErrFetchSlverr && record.ring == ring && record.index == index, $sformatf(
          "%s: record %s", what, record.describe()));
      read_counts(idle_after, faults_after);
      ond_tb_report::check(idle_after == idle_before + 1 && faults_after == faults_before,
                           $sformatf(
                           "%s: IDLE_FAULT_COUNT %0d (was %0d), FAULT_COUNT %0d (was %0d)",
                           what,
                           idle_after,
                           idle_before,
                           faults_after,
                           faults_before
                           ));
      lite_read(reg_addr("OND_STATUS"), value);
      ond_tb_report::check(value[StatusFatal] == 1'b0, {what, ": STATUS.FATAL set"});
      check_halted(ring, 1, what);
      check_ring_cons(ring, index + 1, what);
      lite_write(ring_reg_addr("OND_RING_STATUS", ring), 1);
    end
    fault_armed = 0;
  end
  commit_clean_job(tag, vector);
endtask
