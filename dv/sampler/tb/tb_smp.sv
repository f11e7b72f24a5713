// Top-level testbench of the masked sampler
module tb_smp #(
    // below 8 only for the reduced_n test
    parameter int unsigned MinLogDim = ond_smp_pkg::MinLogN
);
  import ond_tb_pkg::*;
  import ond_smp_tb_pkg::*;

  localparam int unsigned HalfPeriod = 5;

  logic        clk;
  logic        entropy_valid;
  logic        entropy_ready;
  logic [31:0] entropy_data;

  ond_smp_tb_if tb_if (.clk(clk));

  // DUT
  // A netlist is synthesized with the default minimum n and has no parameters
`ifdef OND_NETLIST
  ond_smp_top dut (
`else
  ond_smp_top #(
      .MinLogDim(MinLogDim)
  ) dut (
`endif
      .clk_i           (clk),
      .rst_ni          (tb_if.rst_n),
      .s_axil_awaddr_i (tb_if.s_axil_awaddr),
      .s_axil_awvalid_i(tb_if.s_axil_awvalid),
      .s_axil_awready_o(tb_if.s_axil_awready),
      .s_axil_wdata_i  (tb_if.s_axil_wdata),
      .s_axil_wstrb_i  (tb_if.s_axil_wstrb),
      .s_axil_wvalid_i (tb_if.s_axil_wvalid),
      .s_axil_wready_o (tb_if.s_axil_wready),
      .s_axil_bresp_o  (tb_if.s_axil_bresp),
      .s_axil_bvalid_o (tb_if.s_axil_bvalid),
      .s_axil_bready_i (tb_if.s_axil_bready),
      .s_axil_araddr_i (tb_if.s_axil_araddr),
      .s_axil_arvalid_i(tb_if.s_axil_arvalid),
      .s_axil_arready_o(tb_if.s_axil_arready),
      .s_axil_rdata_o  (tb_if.s_axil_rdata),
      .s_axil_rresp_o  (tb_if.s_axil_rresp),
      .s_axil_rvalid_o (tb_if.s_axil_rvalid),
      .s_axil_rready_i (tb_if.s_axil_rready),
      .in_valid_i      (tb_if.in_valid),
      .in_ready_o      (tb_if.in_ready),
      .in_share0_i     (tb_if.in_share0),
      .in_share1_i     (tb_if.in_share1),
      .in_last_i       (tb_if.in_last),
      .out_valid_o     (tb_if.out_valid),
      .out_ready_i     (tb_if.out_ready),
      .out_share0_o    (tb_if.out_share0),
      .out_share1_o    (tb_if.out_share1),
      .out_last_o      (tb_if.out_last),
      .out_error_o     (tb_if.out_error),
      .entropy_valid_i (entropy_valid),
      .entropy_ready_o (entropy_ready),
      .entropy_data_i  (entropy_data),
      .irq_o           (tb_if.irq)
  );

  ond_tb_entropy u_entropy (
      .clk_i  (clk),
      .rst_ni (tb_if.rst_n),
      .valid_o(entropy_valid),
      .ready_i(entropy_ready),
      .data_o (entropy_data)
  );

  assign tb_if.entropy_valid = entropy_valid;
  assign tb_if.entropy_ready = entropy_ready;

  // CLOCK
  initial clk = 1'b0;
  always #HalfPeriod clk = ~clk;

  // STREAM PROTOCOL
  // The output beat must hold until taken, and the input side sees the same
  // rule from the source, so a broken source is not blamed on the DUT.
  output_held :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    tb_if.out_valid && !tb_if.out_ready |=> tb_if.out_valid
      && $stable(
      {tb_if.out_share0, tb_if.out_share1, tb_if.out_last, tb_if.out_error}
  ))
  else ond_tb_report::check(0, "output beat withdrawn or changed while not taken");

  input_held :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    tb_if.in_valid && !tb_if.in_ready |=> tb_if.in_valid
      && $stable(
      {tb_if.in_share0, tb_if.in_share1, tb_if.in_last}
  ))
  else ond_tb_report::check(0, "source withdrew or changed a beat");

  output_known :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n) !$isunknown(
      {tb_if.out_valid, tb_if.in_ready, entropy_ready, tb_if.irq}
  ) && (!tb_if.out_valid || !$isunknown(
      {tb_if.out_share0, tb_if.out_share1, tb_if.out_last, tb_if.out_error}
  )))
  else ond_tb_report::check(0, "control output or offered beat unknown");

  // An output register that holds no beat must hold zero shares
  output_zero :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    !tb_if.out_valid |-> tb_if.out_share0 == '0 && tb_if.out_share1 == '0)
  else ond_tb_report::check(0, "share left on the output with no beat offered");

  // QUIET IN RESET
  always @(posedge clk) begin
    if (!tb_if.rst_n && tb_if.checks_en) begin
      if ({tb_if.s_axil_awready, tb_if.s_axil_wready, tb_if.s_axil_bvalid, tb_if.s_axil_arready,
           tb_if.s_axil_rvalid, tb_if.in_ready, tb_if.out_valid, entropy_ready, tb_if.irq} !== '0)
      begin
        ond_tb_report::check(0, "valid, ready or interrupt output high or unknown in reset");
      end
    end
  end

  // POWER-ON RESET
  // Reset falls after time 0, so that a random start state is cleared by an edge.
  initial #1 tb_if.rst_n = 1'b0;

  // TEST
  smp_env env;
  u64_t   max_cycles;
  u64_t   cycle;

  always @(posedge clk) cycle++;

  initial begin
    string test_name;
    string cases_dir;
    u64_t  seed;
    tb_if.rst_n = 1'b1;
    tb_if.checks_en = 1'b1;
    tb_if.s_axil_awaddr = '0;
    tb_if.s_axil_awvalid = 1'b0;
    tb_if.s_axil_wdata = '0;
    tb_if.s_axil_wstrb = '0;
    tb_if.s_axil_wvalid = 1'b0;
    tb_if.s_axil_bready = 1'b0;
    tb_if.s_axil_araddr = '0;
    tb_if.s_axil_arvalid = 1'b0;
    tb_if.s_axil_rready = 1'b0;
    tb_if.in_valid = 1'b0;
    tb_if.in_share0 = '0;
    tb_if.in_share1 = '0;
    tb_if.in_last = 1'b0;
    tb_if.out_ready = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "model_selftest";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases/sampler";
    ond_tb_knobs::seed = seed;
    smp_params::min_log_dim = MinLogDim;
    env = new(tb_if, test_name, seed, cases_dir);
    env.run();
  end

  // WATCHDOG
  initial begin
    wait (cycle != 0);
    while (cycle < max_cycles) @(posedge clk);
    ond_tb_report::check(0, $sformatf("watchdog: %0d cycles", max_cycles));
    ond_tb_report::summary();
    $fatal(1, "test timed out after %0d cycles", max_cycles);
  end

endmodule
