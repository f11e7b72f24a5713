// TEST ENVIRONMENT
// Drives the stream source, the output sink and the register port, keeps the
// model and scoreboard, and runs the tests, which are methods of this class.
class smp_env;
  localparam int unsigned LiteTimeout = 2000;
  localparam u64_t IdleTimeout = 200_000;
  localparam int unsigned SeedWaitCycles = 200;  // watched after ENABLE with no entropy given

  virtual ond_smp_tb_if vif;
  smp_regs_model regs;
  smp_scoreboard scoreboard;
  ond_tb_rng rng;
  ond_tb_rng mask_rng;
  ond_tb_rng timing_rng;
  string test_name;
  u64_t seed;
  string cases_dir;
  u64_t cycle;
  bit verbose;

  // STREAM SOURCE AND SINK
  smp_packet source_queue[$];
  smp_packet sent_packets[$];  // packets whose first beat is offered, in order
  bit source_active;
  int unsigned input_gap_percent;
  int unsigned output_stall_percent;
  bit hold_output;
  int unsigned release_beats;  // beats let through while the output is held
  bit in_reset;
  int unsigned output_stall_cycles;
  int unsigned entropy_words;

  function new(virtual ond_smp_tb_if vif, string test_name, u64_t seed, string cases_dir);
    this.vif = vif;
    this.test_name = test_name;
    this.seed = seed;
    this.cases_dir = cases_dir;
    regs = new();
    scoreboard = new(regs);
    rng = new(seed_of({"test-", test_name}, seed));
    mask_rng = new(seed_of("masks", seed));
    timing_rng = new(seed_of("timing", seed));
    verbose = $test$plusargs("verbose");
    scoreboard.verbose = verbose;
  endfunction

  // CYCLES
  task wait_cycles(int unsigned count);
    repeat (count) @(posedge vif.clk);
  endtask

  task finish_test();
    scoreboard.final_checks();
    $display("INFO: %0d polynomials, %0d output beats checked, %0d vector coefficients",
             scoreboard.polys_done, scoreboard.beats_checked, scoreboard.vector_coefficients);
    ond_tb_report::summary();
    if (ond_tb_report::failed != 0) $fatal(1, "test %s failed", test_name);
    $finish;
  endtask

  task give_up(string why);
    ond_tb_report::check(0, why);
    finish_test();
  endtask

  // Reset of the block; the testbench's view of it starts again
  task apply_reset(int unsigned length = 10);
    in_reset = 1;
    vif.rst_n <= 1'b0;
    vif.s_axil_awvalid <= 1'b0;
    vif.s_axil_wvalid <= 1'b0;
    vif.s_axil_bready <= 1'b0;
    vif.s_axil_arvalid <= 1'b0;
    vif.s_axil_rready <= 1'b0;
    wait_cycles(length);
    source_queue.delete();
    sent_packets.delete();
    scoreboard.reset();
    regs.reset();
    in_reset = 0;
    vif.rst_n <= 1'b1;
  endtask

  // MONITOR
  // Every handshake of the stream ports, in cycle order
  task monitor();
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (vif.rst_n !== 1'b1 || in_reset) continue;
      if (vif.in_valid && vif.in_ready) begin
        smp_packet packet = null;
        if (scoreboard.input_state == InputIdle) begin
          if (sent_packets.size() != 0) packet = sent_packets.pop_front();
        end
        scoreboard.input_beat(vif.in_share0, vif.in_share1, vif.in_last, packet, cycle);
      end
      if (vif.out_valid && vif.out_ready) begin
        scoreboard.output_beat(u64_t'(vif.out_share0), u64_t'(vif.out_share1), vif.out_last,
                               vif.out_error, cycle);
      end
      if (vif.out_valid && !vif.out_ready) output_stall_cycles++;
      if (vif.entropy_valid && vif.entropy_ready) entropy_words++;
      scoreboard.stalls(source_active && !vif.in_valid, vif.out_valid && !vif.out_ready,
                        vif.entropy_ready && !vif.entropy_valid);
    end
  endtask

  // SOURCE
  // Splits every beat into two shares with a fresh mask
  task source();
    forever begin
      if (source_queue.size() == 0 || in_reset) begin
        vif.in_valid <= 1'b0;
        source_active = 0;
        @(posedge vif.clk);
        continue;
      end
      begin
        smp_packet packet = source_queue.pop_front();
        bit first = 1;
        source_active = 1;
        foreach (packet.beats[i]) begin
          u64_t mask = mask_rng.next();
          while (timing_rng.chance(
              input_gap_percent
          )) begin
            vif.in_valid <= 1'b0;
            @(posedge vif.clk);
            if (in_reset) break;
          end
          if (in_reset) break;
          if (first) sent_packets.push_back(packet);
          first = 0;
          vif.in_valid  <= 1'b1;
          vif.in_share0 <= mask;
          vif.in_share1 <= mask ^ packet.beats[i];
          vif.in_last   <= i == packet.beats.size() - 1;
          do @(posedge vif.clk); while (!(vif.in_valid && vif.in_ready) && !in_reset);
          if (in_reset) break;
        end
        vif.in_valid <= 1'b0;
        vif.in_last  <= 1'b0;
      end
    end
  endtask

  function void send(smp_packet packet);
    source_queue.push_back(packet);
  endfunction

  function bit source_idle();
    return source_queue.size() == 0 && !source_active;
  endfunction

  // SINK
  task sink();
    forever begin
      if (hold_output && release_beats != 0 && vif.out_valid && vif.out_ready) release_beats--;
      vif.out_ready <= !in_reset && (!hold_output || release_beats != 0) && !timing_rng.chance(
          output_stall_percent
      );
      @(posedge vif.clk);
    end
  endtask

  // Gaps on the input, stalls on the output and gaps on the entropy port
  function void set_traffic(int unsigned input_gap, int unsigned output_stall,
                            int unsigned entropy_gap);
    input_gap_percent = input_gap;
    output_stall_percent = output_stall;
    ond_tb_knobs::entropy_gap_percent = entropy_gap;
  endfunction

  // AXI4-LITE DRIVER
  // Address and data go out in a random order, as the port allows
  task lite_write_raw(logic [7:0] addr, logic [31:0] data, logic [3:0] strobe,
                      output logic [1:0] resp);
    bit address_done = 0;
    bit data_done = 0;
    int unsigned waited = 0;
    int unsigned order = int'(timing_rng.below(3));
    vif.s_axil_awaddr <= addr;
    vif.s_axil_wdata  <= data;
    vif.s_axil_wstrb  <= strobe;
    vif.s_axil_bready <= 1'b1;
    if (order != 2) vif.s_axil_awvalid <= 1'b1;
    if (order != 1) vif.s_axil_wvalid <= 1'b1;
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
      if (order == 1 && address_done && !data_done) vif.s_axil_wvalid <= 1'b1;
      if (order == 2 && data_done && !address_done) vif.s_axil_awvalid <= 1'b1;
      if (++waited > LiteTimeout) give_up($sformatf("AXI4-Lite write to %02h not accepted", addr));
    end
    while (!(vif.s_axil_bvalid && vif.s_axil_bready)) begin
      @(posedge vif.clk);
      if (++waited > LiteTimeout)
        give_up($sformatf("AXI4-Lite write to %02h got no response", addr));
    end
    resp = vif.s_axil_bresp;
    vif.s_axil_bready <= 1'b0;
  endtask

  task lite_read_raw(logic [7:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int unsigned waited = 0;
    vif.s_axil_araddr  <= addr;
    vif.s_axil_arvalid <= 1'b1;
    vif.s_axil_rready  <= 1'b1;
    do begin
      @(posedge vif.clk);
      if (++waited > LiteTimeout) give_up($sformatf("AXI4-Lite read of %02h not accepted", addr));
    end while (!(vif.s_axil_arvalid && vif.s_axil_arready));
    vif.s_axil_arvalid <= 1'b0;
    while (!(vif.s_axil_rvalid && vif.s_axil_rready)) begin
      @(posedge vif.clk);
      if (++waited > LiteTimeout) give_up($sformatf("AXI4-Lite read of %02h got no data", addr));
    end
    data = vif.s_axil_rdata;
    resp = vif.s_axil_rresp;
    vif.s_axil_rready <= 1'b0;
  endtask

  // A write checked against the model, which then takes its effects
  task reg_write(logic [7:0] addr, logic [31:0] data, logic [3:0] strobe = 4'hF);
    logic [1:0] resp;
    logic [1:0] expected;
    bit abort;
    bit enabled;
    bit disabled;
    bit offered;
    lite_write_raw(addr, data, strobe, resp);
    offered  = vif.out_valid && !vif.out_ready;
    expected = regs.write(addr, data, strobe, scoreboard.busy(), abort, enabled, disabled);
    ond_tb_report::check(
        resp == expected, $sformatf(
        "write of %08h to %02h answered %0d, expected %0d", data, addr, resp, expected));
    if (abort) void'(scoreboard.abort(offered));
    if (enabled) scoreboard.counting_after_abort = 0;
    if (addr == RegCtrl && data[0] && !data[1] && expected == RespOkay && !enabled
        && !regs.enable) begin
      smp_params refused = new(regs.config_reg[11:8], regs.config_reg[1:0], u64_t'(regs.modulus));
      scoreboard.coverage.config_refused(refused);
    end
  endtask

  task reg_read(logic [7:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    lite_read_raw(addr, data, resp);
    ond_tb_report::check(resp == RespOkay, $sformatf("read of %02h answered %0d", addr, resp));
  endtask

  task reg_check(logic [7:0] addr, string what = "");
    logic [31:0] data;
    logic [31:0] expected;
    logic [31:0] mask;
    reg_read(addr, data);
    regs.read(addr, expected, mask);
    ond_tb_report::check((data & mask) === (expected & mask), $sformatf(
                         "%sregister %02h reads %08h, expected %08h under mask %08h",
                         what,
                         addr,
                         data,
                         expected,
                         mask
                         ));
  endtask

  // Every register and the interrupt line, with the block quiet
  task check_registers(string what = "");
    logic [31:0] status;
    reg_check(RegId, what);
    reg_check(RegCtrl, what);
    reg_check(RegConfig, what);
    reg_check(RegModulus, what);
    reg_check(RegStatus, what);
    reg_check(RegPolyCount, what);
    reg_check(RegErrorCount, what);
    reg_check(RegIrqStatus, what);
    reg_check(RegIrqEnable, what);
    reg_read(RegStatus, status);
    ond_tb_report::check(!status[0], $sformatf("%sSTATUS.BUSY set with the block quiet", what));
    if (!regs.enable) begin
      ond_tb_report::check(!status[1], $sformatf("%sSTATUS.READY set with ENABLE clear", what));
    end
    wait_cycles(2);
    ond_tb_report::check(vif.irq === regs.irq(), $sformatf(
                         "%sirq_o is %0b, expected %0b", what, vif.irq, regs.irq()));
  endtask

  // OPERATION
  task enable(smp_params params);
    request_enable(params);
    wait_ready();
  endtask

  task request_enable(smp_params params);
    reg_write(RegConfig, {20'b0, 4'(params.log_n), 6'b0, 2'(params.eta)});
    reg_write(RegModulus, 32'(params.q));
    reg_write(RegCtrl, CtrlEnable);
    ond_tb_report::check(regs.enable, $sformatf("ENABLE refused for %s", params.describe()));
  endtask

  task wait_ready();
    logic [31:0] status;
    int unsigned polls = 0;
    do begin
      reg_read(RegStatus, status);
      if (++polls > 2000) give_up("STATUS.READY never rose after ENABLE");
    end while (!status[1]);
  endtask

  task disable_block();
    reg_write(RegCtrl, 32'h0);
  endtask

  // Waits until every packet is in, every polynomial is out and BUSY is clear
  task wait_idle(string what = "");
    logic [31:0] status;
    u64_t start = cycle;
    while (!source_idle() || scoreboard.polys.size() != 0) begin
      @(posedge vif.clk);
      if (cycle - start > IdleTimeout) begin
        give_up($sformatf(
                "%s: not idle after %0d cycles, %0d polynomials open, source %s",
                what,
                IdleTimeout,
                scoreboard.polys.size(),
                source_idle() ? "idle" : "busy"
                ));
      end
    end
    do begin
      reg_read(RegStatus, status);
      if (cycle - start > IdleTimeout) give_up($sformatf("%s: STATUS.BUSY stays set", what));
    end while (status[0]);
  endtask

  function u64_t random_odd_modulus(u64_t low, u64_t high);
    return (low + rng.below(high - low)) | 1;
  endfunction

  function smp_params random_params();
    smp_params params;
    u64_t q;
    case (rng.below(
        4
    ))
      0: q = 17;
      1: q = 3329;
      2: q = random_odd_modulus(17, 1 << 16);
      default: q = random_odd_modulus(1 << 16, ModulusLimit - 1);
    endcase
    params = new(8 + int'(rng.below(3)), 2 + int'(rng.below(2)), q);
    return params;
  endfunction

  `include "ond_smp_tb_tests.svh"

  // TEST SELECTION
  task run();
    $display("INFO: sampler test %s, seed %0d", test_name, seed);
    fork
      monitor();
      source();
      sink();
    join_none
    apply_reset();
    case (test_name)
      "model_selftest": test_model_selftest();
      "registers": test_registers();
      "vectors": test_vectors();
      "back_to_back": test_back_to_back();
      "target_s1": test_target_s1();
      "reduced_n": test_reduced_n();
      "short_packet": test_short_packet();
      "long_packet": test_long_packet();
      "abort_in_flight": test_abort_in_flight();
      "abort_edges": test_abort_edges();
      "enable_clear_in_flight": test_enable_clear_in_flight();
      "config_errors": test_config_errors();
      "config_refused": test_config_refused();
      "modulus_change": test_modulus_change();
      "eta_change": test_eta_change();
      "entropy_stall": test_entropy_stall();
      "reset_traffic": test_reset_traffic();
      "share_stats": test_share_stats();
      "random_traffic": test_random_traffic();
      default: give_up($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  endtask
endclass
