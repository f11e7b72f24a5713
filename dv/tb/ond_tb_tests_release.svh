// RELEASE FAULT TESTS
localparam int unsigned RingHaltOnError = 2;
localparam int unsigned DetectorParity = 5;
localparam int unsigned StallCycles = 200;
localparam int unsigned HeldBeforeFlip = 20;  // cycles VALID waits before the count flip
localparam int unsigned FetchFlipDelay = 3;  // cycles after the descriptor read, while beats arrive
localparam int unsigned RunningFlipDelay = 40;

function ond_tb_job copy_job(int unsigned tag, int unsigned slot, u64_t out_addr);
  ond_tb_job job = new(tag);
  void'(job.load(slot, operand_addr(0)));
  void'(job.store(slot, out_addr, 32));
  return job;
endfunction

function ond_tb_job transform_job(int unsigned tag, u64_t out_addr);
  ond_tb_job job = new(tag);
  void'(job.load(0, operand_addr(0)));
  void'(job.add(OpNtt, 2, 0));
  void'(job.add(OpIntt, 3, 2));
  void'(job.store(3, out_addr, 32));
  return job;
endfunction

// A success record of a placed job, and its bytes in memory
function void check_clean(ond_tb_record record, ond_tb_expect expect_q, int unsigned tag,
                          string what);
  ond_tb_report::check(
      record.error == ErrOk && record.ring == expect_q.record.ring &&
                       record.index == expect_q.record.index && record.tag == tag,
      $sformatf("%s: record %s", what, record.describe()));
  foreach (expect_q.stores[i]) begin
    ond_tb_report::check(
        store_mismatches(expect_q.stores[i]) == 0, $sformatf(
        "%s: %0d bytes of store %0d wrong", what, store_mismatches(expect_q.stores[i]), i));
  end
endfunction

task read_idle_faults(output logic [31:0] value);
  lite_read(reg_addr("OND_IDLE_FAULT_COUNT"), value);
endtask

// Takes up the records written so far and clears FATAL, so the next case starts clean
task clear_fatal();
  logic [31:0] value;
  fault_armed = 0;
  lite_read(reg_addr("OND_CPL_PROD"), value);
  cpl_cons = value[15:0];
  lite_write(reg_addr("OND_CPL_CONS"), cpl_cons & 16'hFFFF);
  lite_write(reg_addr("OND_CTRL"), 32'h2);
  lite_write(reg_addr("OND_IRQ_STATUS"), 32'h7);
endtask

// VALID HELD AFTER A COUNT DISAGREEMENT
// The memory holds AWREADY (or ARREADY) low until the engine has waited 200
// cycles on it, and a DMA count is flipped while it waits. The protocol
// checker stays on, so a VALID withdrawn or a payload changed fails the test.
task test_fault_valid_held();
  ond_tb_case vector = first_case(MinLogN);
  int unsigned tag = 16'hD100;
  string sites[4] = '{
      "write store_bursts_q",
      "write store_bursts_copy_q",
      "read load_bursts_q",
      "read load_bursts_copy_q"
  };
  if (!require_injector()) return;
  dut_assertions_off = 1;  // flips break the design's own invariants on purpose
  setup_engine(RingEnable);
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);

  foreach (sites[k]) begin
    bit on_write = k < 2;
    channel_e channel = on_write ? ChannelAw : ChannelAr;
    ond_tb_job job = copy_job(tag++, 0, result_addr(0));
    ond_tb_expect expect_q;
    ond_tb_record record;
    bit hung;
    int unsigned wrong;
    int unsigned written;
    int unsigned strays = mem.stray_writes;
    int unsigned protocol_before = ond_tb_report::protocol_failures;
    int site = site_named(sites[k]);
    string what;
    if (site < 0) continue;

    clear_fault_log();
    arm_fault(site, rng.below(site_widths[site]), 0, on_write ? WhenAwStalled : WhenArStalled,
              HeldBeforeFlip);
    place_job(job, 0, expect_q, 0);
    prefill(expect_q);
    watch_store(expect_q.stores[0].addr, expect_q.stores[0].length);

    // The write stall takes the commit's first AW. The read stall lets the
    // descriptor fetch through and takes the first read of the LOAD.
    ond_tb_knobs::stall_waiting(channel, on_write ? 0 : 1, StallCycles);
    lite_write(ring_reg_addr("OND_RING_PROD", 0), ring_prod[0] & 16'hFFFF);
    take_fault_record(record, hung);
    what = $sformatf("count flip while %s is stalled, %s", on_write ? "AWREADY" : "ARREADY",
                     fault_text());
    if (hung) begin
      ond_tb_knobs::stall_clear();
      ond_tb_report::check(0, {what, ": no completion record (hang)"});
      recover_engine();
      continue;
    end
    ond_tb_report::check(fault_cycle != 0, {what, ": flip applied while VALID waited"});
    ond_tb_report::check(
        ond_tb_knobs::stall_done && ond_tb_knobs::stall_waiting_cycles == StallCycles, $sformatf(
        "%s: VALID waited %0d of %0d stalled cycles",
        what,
        ond_tb_knobs::stall_waiting_cycles,
        StallCycles
        ));
    ond_tb_knobs::stall_clear();
    ond_tb_report::check(ond_tb_report::protocol_failures == protocol_before, $sformatf(
                         "%s: %0d manager port protocol failures",
                         what,
                         ond_tb_report::protocol_failures - protocol_before
                         ));
    ond_tb_report::check(
        record.error == ErrFault && record.detector != 0 && record.ring == 0 &&
                         record.index == expect_q.record.index && record.tag == job.tag,
        $sformatf("%s: record %s", what, record.describe()));
    // Only a W beat already valid at the flip may carry strobes
    store_bytes(expect_q.stores[0], wrong, written);
    ond_tb_report::check(
        late_strobes == 0 && wrong == 0, $sformatf(
        "%s: %0d strobed beats after the flip, %0d wrong bytes", what, late_strobes, wrong));
    ond_tb_report::check(held_beat_strobed || written == 0, $sformatf(
                         "%s: %0d bytes written", what, written));
    ond_tb_report::check(record.partial == held_beat_strobed, $sformatf(
                         "%s: PARTIAL %0d, a strobed beat %s sent",
                         what,
                         record.partial,
                         held_beat_strobed ? "was" : "was not"
                         ));
    ond_tb_report::check(open_w_bursts == 0, $sformatf(
                         "%s: %0d accepted AWs still owed W beats", what, open_w_bursts));
    ond_tb_report::check(mem.stray_writes == strays, {what, ": bytes written outside the buffer"});

    // The held transaction is the last one issued until the record
    if (on_write) begin
      ond_tb_report::check(
          aws_after_flip == 1, $sformatf(
          "%s: %0d AWs to the store after the flip, only the held one allowed", what, aws_after_flip
          ));
    end else begin
      ond_tb_report::check(
          ars_after_flip == 1, $sformatf(
          "%s: %0d ARs after the flip, only the held one allowed", what, ars_after_flip));
    end
    follow_record(record);
    mem.revoke(placed_owner);
    commit_clean_job(tag++, vector);
  end
endtask

// STUCK FAULT ON THE DESCRIPTOR FETCH
// Every fetch of one descriptor on ring 0 is flipped while rings 1 and 2
// carry work. The second failed fetch ends the descriptor with FETCH_FAULT.
task test_fault_fetch_stuck();
  ond_tb_case vector = first_case(MinLogN);
  int unsigned tag = 16'hD200;
  int site;
  if (!require_injector()) return;
  dut_assertions_off = 1;  // flips break the design's own invariants on purpose
  site = site_named("descriptor open flag copy");
  if (site < 0) return;
  setup_engine(RingEnable);
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);
  lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable);
  lite_write(ring_reg_addr("OND_RING_CTRL", 2), RingEnable);

  for (int halt = 1; halt >= 0; halt--) begin
    ond_tb_job bad = copy_job(tag++, 0, result_addr(0));
    ond_tb_job next_job = copy_job(tag++, 0, result_addr(1));
    ond_tb_expect next_q;
    ond_tb_expect others[$];
    int unsigned other_tags[$];
    int unsigned bad_index = ring_prod[0];
    int unsigned other_first[3];
    int unsigned expected = halt ? 5 : 6;
    int unsigned fetch_records = 0;
    logic [31:0] idle_before;
    logic [31:0] idle_after;
    logic [31:0] value;
    string what = halt ? "stuck fetch flip, HALT_ON_ERROR set" :
        "stuck fetch flip, HALT_ON_ERROR clear";

    lite_write(ring_reg_addr("OND_RING_CTRL", 0), RingEnable | (halt ? RingHaltOnError : 0));
    read_idle_faults(idle_before);
    clear_fault_log();
    prefetch_lo = descriptor_addr(0, bad_index);
    prefetch_hi = prefetch_lo + DescriptorBytes;
    arm_fault(site, 0, 0, WhenFetch, FetchFlipDelay);
    fault_flip_limit = 8;  // a third fetch would be flipped and counted too

    post_raw(bad, 0, 0);
    place_job(next_job, 0, next_q, 0);
    for (int ring = 1; ring <= 2; ring++) begin
      other_first[ring] = ring_prod[ring];
      for (int j = 0; j < 2; j++) begin
        ond_tb_expect expect_q;
        ond_tb_job job = copy_job(tag, 1 + j, result_addr(2 + 2 * (ring - 1) + j));
        other_tags.push_back(tag++);
        place_job(job, ring, expect_q, 0);
        others.push_back(expect_q);
      end
    end
    for (int ring = 0; ring <= 2; ring++) begin
      lite_write(ring_reg_addr("OND_RING_PROD", ring), ring_prod[ring] & 16'hFFFF);
    end

    for (int unsigned k = 0; k < expected; k++) begin
      ond_tb_record record;
      bit hung;
      bit matched = 0;
      take_fault_record(record, hung, 50_000);
      if (hung) begin
        ond_tb_report::check(0, $sformatf(
                             "%s: %0d of %0d records, then none (hang)", what, k, expected));
        break;
      end
      if (record.ring == 0 && record.index == bad_index) begin
        fetch_records++;
        matched = 1;
        ond_tb_report::check(
            record.error == ErrFetchFault && record.detector != 0 && record.tag == bad.tag,
            $sformatf("%s: record of the failing descriptor %s", what, record.describe()));
      end else if (record.ring == 0 && record.index == next_q.record.index) begin
        matched = 1;
        check_clean(record, next_q, next_job.tag, {what, ": ring 0 next job"});
      end
      foreach (others[i]) begin
        if (!matched && record.ring == others[i].record.ring &&
            record.index == others[i].record.index) begin
          matched = 1;
          check_clean(record, others[i], other_tags[i], $sformatf(
                      "%s: ring %0d job %0d", what, record.ring, record.index));
        end
      end
      ond_tb_report::check(matched, $sformatf("%s: unexpected record %s", what, record.describe()));
    end

    ond_tb_report::check(fetch_records == 1, $sformatf(
                         "%s: %0d FETCH_FAULT records for the descriptor", what, fetch_records));
    ond_tb_report::check(
        fault_flips == 2, $sformatf(
        "%s: the descriptor was fetched %0d times, at most twice", what, fault_flips));
    read_idle_faults(idle_after);
    ond_tb_report::check(
        idle_after == idle_before + 2, $sformatf(
        "%s: IDLE_FAULT_COUNT %0d, was %0d, two failed fetches", what, idle_after, idle_before));
    for (int ring = 1; ring <= 2; ring++) begin
      check_ring_cons(ring, other_first[ring] + 2, {what, ": other ring"});
    end
    fault_armed = 0;

    if (halt) begin
      bit arrived;
      lite_read(ring_reg_addr("OND_RING_STATUS", 0), value);
      ond_tb_report::check(value[0] == 1'b1, {what, ": ring 0 halted"});
      record_within(3000, arrived);
      ond_tb_report::check(!arrived, {what, ": a record came while ring 0 was halted"});
      check_ring_cons(0, bad_index + 1, {what, ": failing descriptor consumed, next one waits"});
      lite_write(reg_addr("OND_IRQ_STATUS"), 32'h7);
      lite_write(ring_reg_addr("OND_RING_STATUS", 0), 1);
      if (!arrived) begin
        ond_tb_record record;
        bit hung;
        take_fault_record(record, hung, 50_000);
        ond_tb_report::check(!hung, {what, ": no record after the halt cleared"});
        if (!hung) check_clean(record, next_q, next_job.tag, {what, ": ring 0 after the halt"});
      end
    end
    check_ring_cons(0, bad_index + 2, {what, ": ring 0"});
    mem.revoke_all_buffers();
  end
endtask

// JOB HAND-OVER FLIPS
// Each field of the hand-over register is flipped in the cycle in which the
// sequencer takes the job; the job fails or is fetched again and is never
// run as flipped. Ring, index, TAG and attempt are then flipped while the
// job runs, which ends it with FAULT and leaves its record where it belongs.
task test_fault_handover();
  ond_tb_case vector = first_case(MinLogN);
  int unsigned tag = 16'hD300;
  int site;
  string names[$];
  int unsigned bits[$];
  string running_fields[4] = '{"ring", "index", "tag", "attempt"};
  string fields[5] = '{"ring", "index", "attempt", "slot mask", "set mask"};
  if (!require_injector()) return;
  dut_assertions_off = 1;  // flips break the design's own invariants on purpose
  site = site_named("hand-over job_q");
  if (site < 0) return;
  setup_engine(RingEnable);
  lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable);
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);

  // Case list
  for (int unsigned w = 0; w < handover_width["descriptor"] / 32; w++) begin
    names.push_back($sformatf("descriptor word %0d", w));
    bits.push_back(handover_lo["descriptor"] + 32 * w + rng.below(32));
  end
  // Both ring bits, and one random bit of every other field
  foreach (fields[f]) begin
    int unsigned picks = (fields[f] == "ring") ? handover_width["ring"] : 1;
    for (int unsigned b = 0; b < picks; b++) begin
      int unsigned field_bit = (fields[f] == "ring") ? b : rng.below(handover_width[fields[f]]);
      names.push_back($sformatf("%s bit %0d", fields[f], field_bit));
      bits.push_back(handover_lo[fields[f]] + field_bit);
    end
  end
  begin
    int unsigned field_bit = rng.below(handover_width["tag"]);
    names.push_back($sformatf("tag bit %0d", field_bit));
    bits.push_back(handover_lo["tag"] + field_bit);
  end

  // IN THE HAND-OVER CYCLE
  foreach (names[k]) begin
    ond_tb_job job = copy_job(tag++, 0, result_addr(0));
    ond_tb_expect expect_q;
    ond_tb_record record;
    bit hung;
    bit arrived;
    int unsigned wrong;
    int unsigned written;
    int unsigned strays = mem.stray_writes;
    logic [31:0] idle_before;
    logic [31:0] idle_after;
    string what;

    read_idle_faults(idle_before);
    clear_fault_log();
    arm_fault(site, bits[k], 0, WhenHandover, 1);
    place_job(job, 1, expect_q, 0);
    prefill(expect_q);
    watch_store(expect_q.stores[0].addr, expect_q.stores[0].length);
    lite_write(ring_reg_addr("OND_RING_PROD", 1), ring_prod[1] & 16'hFFFF);
    take_fault_record(record, hung);
    what = $sformatf("hand-over flip of %s, %s", names[k], fault_text());
    if (hung) begin
      ond_tb_report::check(0, {what, ": no completion record (hang)"});
      recover_engine();
      lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable);
      continue;
    end
    read_idle_faults(idle_after);
    store_bytes(expect_q.stores[0], wrong, written);
    ond_tb_report::check(fault_cycle != 0, {what, ": flip applied"});
    ond_tb_report::check(
        record.ring == 1 && record.index == expect_q.record.index && record.tag == job.tag,
        $sformatf("%s: record for the wrong job %s", what, record.describe()));
    ond_tb_report::check(mem.stray_writes == strays, {what, ": bytes written outside the buffer"});
    if (record.error == ErrOk) begin
      $display("CASE: %s: success record %s", what, record.describe());
      ond_tb_report::check(record.attempt == 0 && store_mismatches(expect_q.stores[0]) == 0,
                           $sformatf("%s: run as flipped, record %s", what, record.describe()));
      ond_tb_report::check(idle_after == idle_before + 1, $sformatf(
                           "%s: success record, IDLE_FAULT_COUNT %0d, was %0d (flip not detected)",
                           what,
                           idle_after,
                           idle_before
                           ));
    end else begin
      $display("CASE: %s: error record %s", what, record.describe());
      ond_tb_report::check(
          record.error == ErrFault && record.detector == DetectorParity, $sformatf(
          "%s: record %s, expected FAULT by parity or a refetch", what, record.describe()));
      ond_tb_report::check(written == 0 && wrong == 0, $sformatf(
                           "%s: %0d bytes written, %0d wrong", what, written, wrong));
      follow_record(record);
    end
    record_within(2000, arrived);
    ond_tb_report::check(!arrived, {what, ": a second record for one descriptor"});
    if (arrived) take_fault_record(record, hung);
    check_ring_cons(1, expect_q.record.index + 1, what);
    mem.revoke(placed_owner);
  end

  // WHILE THE JOB RUNS
  foreach (running_fields[f]) begin
    ond_tb_job job = transform_job(tag++, result_addr(0));
    ond_tb_expect expect_q;
    ond_tb_record record;
    bit hung;
    bit arrived;
    int unsigned wrong;
    int unsigned written;
    int unsigned bit_index = handover_lo[running_fields[f]] + rng.below(
        handover_width[running_fields[f]]
    );
    string what;

    clear_fault_log();
    arm_fault(site, bit_index, RunningFlipDelay, WhenAny, 1);
    place_job(job, 1, expect_q, 0);
    prefill(expect_q);
    watch_store(expect_q.stores[0].addr, expect_q.stores[0].length);
    lite_write(ring_reg_addr("OND_RING_PROD", 1), ring_prod[1] & 16'hFFFF);
    take_fault_record(record, hung);
    what = $sformatf("flip of %s while the job runs, %s", running_fields[f], fault_text());
    if (hung) begin
      ond_tb_report::check(0, {what, ": no completion record (hang)"});
      recover_engine();
      lite_write(ring_reg_addr("OND_RING_CTRL", 1), RingEnable);
      continue;
    end
    $display("CASE: %s: record %s", what, record.describe());
    store_bytes(expect_q.stores[0], wrong, written);
    ond_tb_report::check(fault_cycle != 0, {what, ": flip applied"});
    ond_tb_report::check(
        record.error == ErrFault && record.detector == DetectorParity &&
                         record.ring == 1 && record.index == expect_q.record.index &&
                         record.tag == job.tag,
        $sformatf("%s: record %s", what, record.describe()));
    ond_tb_report::check(written == 0 && wrong == 0, $sformatf(
                         "%s: %0d bytes written, %0d wrong", what, written, wrong));
    record_within(2000, arrived);
    ond_tb_report::check(!arrived, {what, ": a second record for one descriptor"});
    if (arrived) take_fault_record(record, hung);
    check_ring_cons(1, expect_q.record.index + 1, what);
    follow_record(record);
    mem.revoke(placed_owner);
  end
  commit_clean_job(tag, vector);
endtask

// RECORD AW ADDRESS RETRY
// The record's AW address is flipped once before AWVALID rises, then again
// on the retry. One flip costs an IDLE_FAULT_COUNT step, two give FATAL.
task test_fault_record_aw();
  ond_tb_case vector = first_case(MinLogN);
  int unsigned tag = 16'hD400;
  int site;
  if (!require_injector()) return;
  dut_assertions_off = 1;  // flips break the design's own invariants on purpose
  site = site_named("dma aw_addr_q");
  if (site < 0) return;
  setup_engine(RingEnable);
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);

  for (int unsigned flips = 1; flips <= 2; flips++) begin
    ond_tb_job job = copy_job(tag++, 0, result_addr(0));
    ond_tb_expect expect_q;
    u64_t record_at = record_addr(cpl_cons);
    int unsigned strays = mem.stray_writes;
    int unsigned protocol_before = ond_tb_report::protocol_failures;
    logic [31:0] idle_before;
    logic [31:0] idle_after;
    logic [31:0] value;
    string what;

    lite_write(reg_addr("OND_IRQ_STATUS"), 32'h7);
    read_idle_faults(idle_before);
    mem.fill(record_at, RecordBytes, Prefill);
    clear_fault_log();
    watch_store(record_at, RecordBytes);
    arm_fault(site, 4 + rng.below(site_widths[site] - 4), 0, WhenAwPending, 1);
    fault_flip_limit = flips;
    place_job(job, 0, expect_q, 0);
    prefill(expect_q);
    lite_write(ring_reg_addr("OND_RING_PROD", 0), ring_prod[0] & 16'hFFFF);

    if (flips == 1) begin
      ond_tb_record record;
      bit hung;
      take_fault_record(record, hung);
      what = $sformatf("one record AW flip, %s", fault_text());
      if (hung) begin
        ond_tb_report::check(0, {what, ": no completion record (hang)"});
        recover_engine();
        continue;
      end
      ond_tb_report::check(fault_flips == 1, {what, ": flip applied before AWVALID"});
      check_clean(record, expect_q, job.tag, what);
      lite_read(reg_addr("OND_STATUS"), value);
      ond_tb_report::check(value[StatusFatal] == 1'b0, {what, ": STATUS.FATAL set"});
      lite_read(reg_addr("OND_IRQ_STATUS"), value);
      ond_tb_report::check(value[IrqFatal] == 1'b0, {what, ": IRQ_STATUS.FATAL set"});
      read_idle_faults(idle_after);
      ond_tb_report::check(idle_after == idle_before + 1, $sformatf(
                           "%s: IDLE_FAULT_COUNT %0d, was %0d", what, idle_after, idle_before));
      check_cpl_prod(cpl_cons, {what, ": one record written"});
      lite_read(reg_addr("OND_STATUS"), value);
      if (value[StatusFatal]) clear_fatal();
    end else begin
      logic [31:0] words[4];
      ond_tb_record fatal = new();
      int unsigned untouched = 0;
      bit reached;
      wait_bit(reg_addr("OND_STATUS"), StatusFatal, 1, 50_000, reached);
      what = $sformatf("record AW flip and again on the retry, %s", fault_text());
      ond_tb_report::check(reached, {what, ": STATUS.FATAL never set"});
      ond_tb_report::check(fault_flips == 2, $sformatf(
                           "%s: %0d flips applied before AWVALID, expected 2", what, fault_flips));
      lite_read(reg_addr("OND_IRQ_STATUS"), value);
      ond_tb_report::check(value[IrqFatal] == 1'b1, $sformatf(
                           "%s: IRQ_STATUS.FATAL clear (%h)", what, value));
      for (int w = 0; w < 4; w++) lite_read(FatalRecordAddr + 12'(4 * w), words[w]);
      fatal.decode(words[0], words[1], words[2], words[3]);
      ond_tb_report::check(
          fatal.error == ErrOk && fatal.ring == 0 &&
                           fatal.index == expect_q.record.index && fatal.tag == job.tag,
          $sformatf("%s: FATAL_RECORD holds %s", what, fatal.describe()));
      for (int unsigned i = 0; i < RecordBytes; i++) begin
        if (mem.read8(record_at + u64_t'(i)) == Prefill) untouched++;
      end
      ond_tb_report::check(
          untouched == RecordBytes, $sformatf(
          "%s: %0d record bytes changed at the record address", what, RecordBytes - untouched));
      ond_tb_report::check(store_mismatches(expect_q.stores[0]) == 0, {what, ": store of the job"});
      read_idle_faults(idle_after);
      ond_tb_report::check(idle_after == idle_before + 2, $sformatf(
                           "%s: IDLE_FAULT_COUNT %0d, was %0d", what, idle_after, idle_before));
      check_ring_cons(0, expect_q.record.index + 1, what);

      clear_fatal();
    end
    ond_tb_report::check(mem.stray_writes == strays, {what, ": bytes written outside the buffers"});
    ond_tb_report::check(ond_tb_report::protocol_failures == protocol_before, $sformatf(
                         "%s: %0d manager port protocol failures",
                         what,
                         ond_tb_report::protocol_failures - protocol_before
                         ));
    mem.revoke(placed_owner);
  end
  commit_clean_job(tag, vector);
endtask
