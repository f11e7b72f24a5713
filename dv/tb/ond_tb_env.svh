// TEST ENVIRONMENT
// Drives the DUT's control port, keeps the model and scoreboard, and runs the
// tests, which are methods of this class.
class ond_tb_env;
  // MEMORY MAP
  localparam u64_t RingBase = 64'h0000_0001_1000_0000;
  localparam u64_t RingStride = 64'h0000_0000_0010_0000;
  localparam u64_t CplBase = 64'h0000_0001_2000_0000;
  localparam u64_t ParamBase = 64'h0000_0001_3000_0000;
  localparam u64_t OperandBase = 64'h0000_0001_4000_0000;
  localparam u64_t ResultBase = 64'h0000_0001_5000_0000;
  localparam u64_t BufferStride = 64'h0000_0000_0000_2000;
  localparam int unsigned RingSizeLog2 = 4;
  localparam int unsigned CplSizeLog2 = 5;
  localparam int unsigned LiteTimeout = 2000;

  virtual ond_tb_if vif;
  ond_tb_mem mem;
  ond_tb_model model;
  ond_tb_scoreboard scoreboard;
  ond_tb_rng rng;
  ond_tb_case cases[$];
  string test_name;
  u64_t seed;
  int unsigned backpressure;
  bit use_irq;  // wait for the interrupt instead of the record write
  bit verbose;

  // RING STATE
  int unsigned ring_prod[NumRings];
  int unsigned ring_mask[NumRings];
  int unsigned cpl_cons;
  int unsigned cpl_size_log2 = CplSizeLog2;
  int unsigned engine_ring_ctrl = 1;
  ond_tb_expect pending[$];
  ond_tb_record last_record;
  int unsigned record_rings[$];
  string current_job = "";
  bit collect_timed_out;
  ond_tb_case loaded_sets[NumSets];
  ond_tb_job setup_jobs[$];

  // Written by the monitor in the testbench top every cycle
  u64_t cycle;
  logic [11:0] lite_write_addr;
  u64_t doorbell_cycle;
  u64_t record_cycles[$];  // last W beat of every completion record write
  bit lane_count_en;
  u64_t first_lane_cycle;
  u64_t lane_cycles;

  function new(virtual ond_tb_if vif, string test_name, u64_t seed, string cases_dir);
    this.vif = vif;
    this.test_name = test_name;
    this.seed = seed;
    mem = ond_tb_mem::get();
    model = new(mem);
    scoreboard = new(mem);
    rng = new(seed_of(test_name, seed));
    read_case_list(cases_dir, cases);
  endfunction

  // Random stalls on every channel of the memory and gaps on the entropy port
  function void set_backpressure(int unsigned percent);
    backpressure = percent;
    ond_tb_knobs::ready_percent = 100 - percent;
    ond_tb_knobs::valid_percent = 100 - percent;
    ond_tb_knobs::entropy_gap_percent = percent;
  endfunction

  // CYCLES
  task wait_cycles(int unsigned count);
    repeat (count) @(posedge vif.clk);
  endtask

  task finish_test();
    if (scoreboard != null) scoreboard.final_checks();
    ond_tb_report::summary();
    if (ond_tb_report::failed != 0) $fatal(1, "test %s failed", test_name);
    $finish;
  endtask

  task give_up(string why);
    ond_tb_report::check(0, why);
    finish_test();
  endtask

  task apply_reset(int unsigned length = 10);
    vif.rst_n <= 1'b0;
    vif.s_axil_awvalid <= 1'b0;
    vif.s_axil_wvalid <= 1'b0;
    vif.s_axil_bready <= 1'b0;
    vif.s_axil_arvalid <= 1'b0;
    vif.s_axil_rready <= 1'b0;
    wait_cycles(length);
    vif.rst_n <= 1'b1;
  endtask

  // AXI4-LITE DRIVER
  task lite_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe = 4'hF);
    bit address_done = 0;
    bit data_done = 0;
    int unsigned waited = 0;
    lite_write_addr = addr;
    vif.s_axil_awaddr  <= addr;
    vif.s_axil_awvalid <= 1'b1;
    vif.s_axil_wdata   <= data;
    vif.s_axil_wstrb   <= strobe;
    vif.s_axil_wvalid  <= 1'b1;
    vif.s_axil_bready  <= 1'b1;
    while (!(address_done && data_done)) begin
      @(posedge vif.clk);
      if (vif.s_axil_awvalid && vif.s_axil_awready) begin
        address_done = 1;
        vif.s_axil_awvalid <= 1'b0;
      end
      if (vif.s_axil_wvalid && vif.s_axil_wready) begin
        data_done = 1;
        vif.s_axil_wvalid <= 1'b0;
      end
      if (++waited > LiteTimeout) give_up($sformatf("AXI4-Lite write to %03h not accepted", addr));
    end
    do begin
      @(posedge vif.clk);
      if (++waited > LiteTimeout)
        give_up($sformatf("AXI4-Lite write to %03h got no response", addr));
    end while (!(vif.s_axil_bvalid && vif.s_axil_bready));
    ond_tb_report::check(vif.s_axil_bresp == 2'b00, $sformatf(
                         "write to %03h answered %0d", addr, vif.s_axil_bresp));
    vif.s_axil_bready <= 1'b0;
  endtask

  task lite_read(logic [11:0] addr, output logic [31:0] data);
    int unsigned waited = 0;
    vif.s_axil_araddr  <= addr;
    vif.s_axil_arvalid <= 1'b1;
    vif.s_axil_rready  <= 1'b1;
    do begin
      @(posedge vif.clk);
      if (++waited > LiteTimeout) give_up($sformatf("AXI4-Lite read of %03h not accepted", addr));
    end while (!(vif.s_axil_arvalid && vif.s_axil_arready));
    vif.s_axil_arvalid <= 1'b0;
    do begin
      @(posedge vif.clk);
      if (++waited > LiteTimeout) give_up($sformatf("AXI4-Lite read of %03h got no data", addr));
    end while (!(vif.s_axil_rvalid && vif.s_axil_rready));
    data = vif.s_axil_rdata;
    ond_tb_report::check(vif.s_axil_rresp == 2'b00, $sformatf(
                         "read of %03h answered %0d", addr, vif.s_axil_rresp));
    vif.s_axil_rready <= 1'b0;
  endtask

  // RINGS
  function u64_t ring_base(int unsigned ring);
    return RingBase + RingStride * ring;
  endfunction

  function u64_t record_addr(int unsigned index);
    return CplBase + RecordBytes * (index % (1 << cpl_size_log2));
  endfunction

  task setup_engine(int unsigned ring_ctrl = 1);
    engine_ring_ctrl = ring_ctrl;
    lite_write(reg_addr("OND_CPL_BASE_LO"), CplBase[31:0]);
    lite_write(reg_addr("OND_CPL_BASE_HI"), CplBase[63:32]);
    cpl_size_log2 = CplSizeLog2;
    lite_write(reg_addr("OND_CPL_SIZE"), CplSizeLog2);
    lite_write(reg_addr("OND_IRQ_ENABLE"), 32'h7);
    mem.allow(CplBase, RecordBytes << CplSizeLog2);
    cpl_cons = 0;
    record_cycles.delete();
    for (int r = 0; r < NumRings; r++) begin
      ring_prod[r] = 0;
      ring_mask[r] = 'h3FF;
      lite_write(ring_reg_addr("OND_RING_BASE_LO", r), ring_base(r) & 32'hFFFF_FF80);
      lite_write(ring_reg_addr("OND_RING_BASE_HI", r), ring_base(r) >> 32);
      lite_write(ring_reg_addr("OND_RING_SIZE", r), RingSizeLog2);
      lite_write(ring_reg_addr("OND_RING_CTRL", r), (r == 0) ? ring_ctrl : 0);
    end
  endtask

  // Places a job on a ring, predicts it and rings the doorbell
  task submit(ond_tb_job job, int unsigned ring = 0, bit doorbell = 1);
    int unsigned index = ring_prod[ring];
    int unsigned owner = (ring << 16) | (index & 16'hFFFF);
    u64_t addr = ring_base(ring) + DescriptorBytes * (index % (1 << RingSizeLog2));
    ond_tb_expect expect_q;
    job.write(mem, addr);
    foreach (job.commands[c]) begin
      ond_tb_command cmd = job.commands[c];
      if (cmd.opcode == OpStore && model.sets[job.set].valid) begin
        mem.allow(cmd.addr, (u64_t'(1) << model.sets[job.set].log_n) * cmd.width / 8, owner + 1);
      end
    end
    expect_q = model.execute(job, ring, index, ring_mask[ring]);
    pending.push_back(expect_q);
    ring_prod[ring] = index + 1;
    if (doorbell) lite_write(ring_reg_addr("OND_RING_PROD", ring), ring_prod[ring] & 16'hFFFF);
  endtask

  // Waits for count records, checks each against its expectation
  task collect(int unsigned count = 1, u64_t timeout = 200_000, bit tolerate_hang = 0);
    u64_t start = cycle;
    logic [31:0] produced;
    for (int unsigned k = 0; k < count; k++) begin
      ond_tb_record record = new();
      int found = -1;

      // Let the record write land before polling, so polling never overlaps a measurement
      if (use_irq) begin
        while (!vif.irq && cycle - start < timeout / 2) wait_cycles(1);
        lite_write(reg_addr("OND_IRQ_STATUS"), 32'h1);
      end else begin
        while (record_cycles.size() <= cpl_cons && cycle - start < timeout / 2) wait_cycles(1);
      end
      do begin
        lite_read(reg_addr("OND_CPL_PROD"), produced);
        if (produced[15:0] == cpl_cons[15:0]) wait_cycles(32);
        if (cycle - start > timeout) begin
          if (!tolerate_hang)
            give_up($sformatf("no completion record after %0d cycles (%s)", timeout, current_job));
          collect_timed_out = 1;
          return;
        end
      end while (produced[15:0] == cpl_cons[15:0]);
      record.read(mem, record_addr(cpl_cons));
      foreach (pending[i]) begin
        if (found < 0 && pending[i].record.ring == record.ring &&
            pending[i].record.index == record.index) begin
          found = i;
        end
      end
      if (found < 0) begin
        ond_tb_report::check(0, $sformatf("record for no pending job: %s", record.describe()));
      end else begin
        int unsigned owner = (record.ring << 16) | record.index;
        scoreboard.check_record(pending[found], record, $sformatf(
                                "ring %0d job %0d", record.ring, record.index));
        foreach (pending[found].stores[i]) begin
          model.forget(pending[found].stores[i].addr, pending[found].stores[i].length);
        end
        pending.delete(found);
        mem.revoke(owner + 1);
      end
      last_record = record;
      if (verbose) $display("INFO: cycle %0d record %s", cycle, record.describe());
      record_rings.push_back(record.ring);
      cpl_cons++;
      lite_write(reg_addr("OND_CPL_CONS"), cpl_cons & 16'hFFFF);
    end
  endtask

  // BUFFERS
  function u64_t operand_addr(int unsigned index);
    return OperandBase + BufferStride * index;
  endfunction

  function u64_t result_addr(int unsigned index);
    return ResultBase + BufferStride * index;
  endfunction

  function u64_t param_addr(int unsigned set);
    return ParamBase + 64'h100 * set;
  endfunction

  function void write_param_block(int unsigned set, u64_t p, u64_t psi, int unsigned log_n,
                                  u64_t p_inv_neg);
    mem.write32(param_addr(set), p[31:0]);
    mem.write32(param_addr(set) + 4, psi[31:0]);
    mem.write32(param_addr(set) + 8, log_n);
    mem.write32(param_addr(set) + 12, p_inv_neg[31:0]);
  endfunction

  // Compares a buffer in memory with expected values, independently of the model
  function void compare_buffer(u64_t addr, int unsigned width, coef_array_t expected, string what);
    u64_t seen[];
    int unsigned wrong = 0;
    int first = -1;
    mem.unpack(addr, width, expected.size(), seen);
    foreach (expected[i]) begin
      if (seen[i] != expected[i]) begin
        if (first < 0) first = i;
        wrong++;
      end
    end
    if (wrong == 0) begin
      ond_tb_report::check(1, what);
    end else begin
      ond_tb_report::check(0, $sformatf(
                           "%s: %0d of %0d coefficients wrong, first at %0d (%h, expected %h)",
                           what,
                           wrong,
                           expected.size(),
                           first,
                           seen[first],
                           expected[first]
                           ));
    end
  endfunction

  // Runs a PARAM job for one vector case and checks its record
  task load_params(ond_tb_case vector, int unsigned set = 0, int unsigned tag = 16'h0A00);
    ond_tb_job job = new(tag, set);
    write_param_block(set, vector.p, vector.psi, vector.log_n, vector.p_inv_neg);
    void'(job.param(set, param_addr(set)));
    loaded_sets[set] = vector;
    submit(job);
    collect();
  endtask

  // After a hang: reset, then rebuild the parameter sets and resident slots
  task recover_engine();
    ond_tb_case sets_to_load[NumSets] = loaded_sets;
    ond_tb_report::note("resetting the engine after a hang");
    apply_reset();
    pending.delete();
    scoreboard.detector_events = 0;
    mem.revoke_all_buffers();
    model.reset();
    setup_engine(engine_ring_ctrl);
    foreach (sets_to_load[set]) begin
      if (sets_to_load[set] != null) load_params(sets_to_load[set], set);
    end
    foreach (setup_jobs[i]) begin
      submit(setup_jobs[i]);
      collect();
    end
  endtask

  `include "ond_tb_tests.svh"
  `include "ond_tb_tests_directed.svh"
  `include "ond_tb_tests_random.svh"
  `include "ond_tb_tests_host.svh"
  `include "ond_tb_tests_fault.svh"
  `include "ond_tb_tests_store.svh"
  `include "ond_tb_tests_escape.svh"
  `include "ond_tb_tests_release.svh"
  `include "ond_tb_tests_retry.svh"

  // TEST SELECTION
  task run();
    $display("INFO: test %s, seed %0d, %0d lanes, backpressure %0d%%, %s", test_name, seed,
             NumLanes, backpressure, use_irq ? "interrupt" : "polling");
    if (test_name != "model_selftest") apply_reset();
    case (test_name)
      "model_selftest": test_model_selftest();
      "param_and_multiply": test_param_and_multiply();
      "roundtrip": test_roundtrip();
      "target_multiply": test_target_multiply();
      "target_busy": test_target_busy();
      "descriptor_errors": test_descriptor_errors();
      "widths": test_widths();
      "pointwise": test_pointwise();
      "bus_errors": test_bus_errors();
      "reset_traffic": test_reset_traffic();
      "rings": test_rings();
      "registers": test_registers();
      "backpressure": test_backpressure();
      "random_jobs": test_random_jobs();
      "resident_ops": test_resident_ops();
      "flow_control": test_flow_control();
      "ring_errors": test_ring_errors();
      "store_fault_retry": test_store_fault_retry_staged();
      "load_error_slot": test_load_error_slot();
      "prefetch_discard": test_prefetch_discard();
      "reset_idle": test_reset_idle();
      "reset_busy": test_reset_busy();
      "record_write_error": test_record_write_error();
      "store_error_other_ring": test_store_error_other_ring();
      "two_sets": test_two_sets();
      "cpl_ring_full": test_cpl_ring_full();
      "fetch_error": test_fetch_error();
      "fault_campaign": test_fault_campaign();
      "fault_recovery": test_fault_recovery();
      "fault_r1_resident": test_fault_r1_resident();
      "fault_r2_select": test_fault_r2_select();
      "fault_r7_store": test_fault_r7_store();
      "fault_r10_twiddle_ecc": test_fault_r10_twiddle_ecc();
      "fault_twiddle_mid_layer": test_fault_twiddle_mid_layer();
      "staging_fill": test_staging_fill();
      "store_then_overwrite": test_store_then_overwrite();
      "load_store_overlap": test_load_store_overlap();
      "commit_wready_stall": test_commit_wready_stall();
      "commit_slverr_other_ring": test_commit_slverr_other_ring();
      "watchdog_register": test_watchdog_register();
      "fault_store_flag": test_fault_store_flag();
      "reset_state": test_reset_state();
      "fault_commit": test_fault_commit();
      "fault_aw": test_fault_aw();
      "fault_prefetch": test_fault_prefetch();
      "fault_counters": test_fault_counters();
      "fault_escape": test_fault_escape();
      "fault_valid_held": test_fault_valid_held();
      "fault_fetch_stuck": test_fault_fetch_stuck();
      "fault_handover": test_fault_handover();
      "fault_record_aw": test_fault_record_aw();
      "fault_handover_retry": test_fault_handover_retry();
      "fault_record_aw_running": test_fault_record_aw_running();
      "fault_retry_secret": test_fault_retry_secret();
      "fault_record_halting": test_fault_record_halting();
      "fault_fetch_record_retry": test_fault_fetch_record_retry();
      "fault_retry_stopped": test_fault_retry_stopped();
      "fault_record_aw_each": test_fault_record_aw_each();
      default: give_up($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  endtask
endclass
