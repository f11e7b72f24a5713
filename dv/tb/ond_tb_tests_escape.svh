// READ REQUEST ESCAPES
// Bit of a read request that holds a field, found from a probe word
function automatic int unsigned request_bit(string field, int unsigned lane, int unsigned index);
  ond_pkg::sp_req_t probe = '0;
  case (field)
    "slot": probe.slot[index] = 1'b1;
    "log_n": probe.log_n[index] = 1'b1;
    "reverse": probe.reverse = 1'b1;
    default: probe.pos[lane][index] = 1'b1;
  endcase
  for (int unsigned i = 0; i < $bits(probe); i++) if (probe[i]) return i;
  return 0;
endfunction

// Bit of the Y request inside a sequencer issue word
function automatic int unsigned issue_y_bit(string field, int unsigned lane, int unsigned index);
  ond_seq_pkg::issue_t probe = '0;
  if (field == "slot") probe.rd_y.slot[index] = 1'b1;
  else probe.rd_y.pos[lane][index] = 1'b1;
  for (int unsigned i = 0; i < $bits(probe); i++) if (probe[i]) return i;
  return 0;
endfunction

// Bit of a twiddle request that holds a table index bit or the set
function automatic int unsigned twiddle_bit(string field, int unsigned lane, int unsigned index);
  ond_pkg::tw_req_t probe = '0;
  if (field == "set") probe.set = 1'b1;
  else probe.index[lane][index] = 1'b1;
  for (int unsigned i = 0; i < $bits(probe); i++) if (probe[i]) return i;
  return 0;
endfunction

// Flips of the read requests and the load value register, each in a
// campaign job at cycles spread over the job. A flip may change nothing,
// but a success record must never follow a detection and must never come
// with a wrong product.
task test_fault_escape();
  ond_tb_case vector = first_case(MinLogN);
  localparam u64_t HangCycles = 20_000;
  localparam int unsigned Delays = 12;
  int unsigned tag = 16'hE500;
  u64_t job_length;
  string sites[$];
  int unsigned bits[$];
  int unsigned detected = 0;
  int unsigned no_effect = 0;
  int unsigned missed = 0;
  ond_tb_job job;
  ond_tb_expect expect_q;
  ond_tb_record record;
  bit hung;

  if (!require_injector()) return;
  dut_assertions_off = 1;
  setup_engine(32'h1);
  load_params(vector);
  mem.pack(operand_addr(0), 32, vector.a);
  mem.pack(operand_addr(1), 32, vector.b);

  // Case list
  for (int unsigned k = 0; k < ond_pkg::SlotIdWidth; k++) begin
    sites.push_back("port sp_rd_y");
    bits.push_back(request_bit("slot", 0, k));
  end
  for (int unsigned k = vector.log_n; k < ond_pkg::PosWidth; k++) begin
    sites.push_back("port sp_rd_y");
    bits.push_back(request_bit("pos", NumLanes - 1, k));
    sites.push_back("port sp_rd_x");
    bits.push_back(request_bit("pos", 0, k));
    sites.push_back("port sp_rd_w");
    bits.push_back(request_bit("pos", 0, k));
  end
  sites.push_back("port sp_rd_x");
  bits.push_back(request_bit("slot", 0, 1));
  sites.push_back("port sp_rd_w");
  bits.push_back(request_bit("slot", 0, 0));
  sites.push_back("port sp_rd_y");
  bits.push_back(request_bit("log_n", 0, 0));
  sites.push_back("port sp_rd_y");
  bits.push_back(request_bit("reverse", 0, 0));
  for (int unsigned k = vector.log_n; k < ond_pkg::PosWidth; k++) begin
    sites.push_back("seq issue_q");
    bits.push_back(issue_y_bit("pos", NumLanes / 2, k));
  end
  sites.push_back("seq issue_q");
  bits.push_back(issue_y_bit("slot", 0, 1));
  for (int unsigned k = ond_pkg::TableIndexWidth - 2; k < ond_pkg::TableIndexWidth; k++) begin
    sites.push_back("port tw_rd");
    bits.push_back(twiddle_bit("index", 0, k));
  end
  sites.push_back("port tw_rd");
  bits.push_back(twiddle_bit("set", 0, 0));
  for (int unsigned k = 0; k < ond_pkg::CoefWidth; k += 5) begin
    sites.push_back("seq load_value_q");
    bits.push_back(k);
  end

  // Resident b and the fault-free length
  job = new(tag++);
  void'(job.load(1, operand_addr(1)));
  void'(job.add(OpNtt, 1, 1));
  run_job(job, ErrOk, "resident b");
  clear_fault_log();
  place_job(campaign_job(tag++, operand_addr(0), result_addr(0)), 0, expect_q);
  take_fault_record(record, hung);
  mem.revoke(placed_owner);
  if (hung || record.error != ErrOk || job_ends.size() == 0) give_up("fault-free job did not complete");
  job_length = job_ends[0] - job_starts[0];

  // One flip a job
  foreach (sites[c]) begin
    for (int unsigned d = 0; d < Delays; d++) begin
      int site = site_named(sites[c]);
      u64_t delay = (job_length * d) / Delays + rng.below(job_length / Delays);
      int unsigned wrong;
      int unsigned written;
      bit fired;
      string what;
      if (site < 0) break;
      if (!model.sets[0].valid || !model.slots[1].valid) restore_campaign();
      job = campaign_job(tag++, operand_addr(0), result_addr(1 + d % 4));
      clear_fault_log();
      arm_fault(site, bits[c], delay);
      place_job(job, 0, expect_q, 0);
      prefill(expect_q);
      watch_store(expect_q.stores[0].addr, expect_q.stores[0].length);
      lite_write(ring_reg_addr("OND_RING_PROD", 0), ring_prod[0] & 16'hFFFF);
      take_fault_record(record, hung, HangCycles);
      what = $sformatf("escape case, %s", fault_text());
      fault_armed = 0;
      mem.revoke(placed_owner);
      if (hung) begin
        ond_tb_report::check(0, {what, ": no completion record (hang)"});
        restore_campaign();
        continue;
      end
      fired = attempt_fired.size() != 0 && attempt_fired[0];
      store_bytes(expect_q.stores[0], wrong, written);
      ond_tb_report::check(!(record.error == ErrOk && fired), {what, ": success record after a detection"});
      if (record.error == ErrOk) begin
        if (store_mismatches(expect_q.stores[0]) != 0) begin
          missed++;
          ond_tb_report::check(0, $sformatf("%s: success record with %0d bytes of the product wrong",
                                            what, store_mismatches(expect_q.stores[0])));
        end else begin
          no_effect++;
        end
      end else begin
        ond_tb_report::check(record.error == ErrFault && record.detector != 0, {
                             what, ": FAULT record with a detector, seen ", record.describe()});
        ond_tb_report::check(wrong == 0, $sformatf("%s: %0d wrong bytes in memory", what, wrong));
        detected++;
      end
      follow_record(record);
      if (record.error == ErrOk && store_mismatches(expect_q.stores[0]) != 0) restore_campaign();
    end
  end
  $display("RESULT: fault_escape %0d detected, %0d missed, %0d no effect", detected, missed, no_effect);
  ond_tb_report::check(detected != 0, "fault_escape detected no flip");
endtask
