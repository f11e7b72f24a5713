// Unit test of the sampler's registers and configuration check
module tb_regs;
  import ond_smp_pkg::*;
  import ond_smp_unit_pkg::*;

  localparam int unsigned TimeoutCycles = 200000;
  localparam int unsigned RandomModuli = 300;

  // BENCH
  ond_smp_unit_if #(.TimeoutCycles(TimeoutCycles)) bench ();

  logic clk;
  assign clk = bench.clk;

  ond_smp_lite_if lite (.clk(clk));

  // DEVICE UNDER TEST
  smp_cfg_t   cfg;
  logic       enable;
  logic       start;
  logic       abort;
  logic       busy;
  logic       ready;
  smp_event_t event_in;
  logic       irq;

  ond_smp_regs dut (
      .clk_i           (clk),
      .rst_ni          (bench.rst_n),
      .s_axil_awaddr_i (lite.awaddr),
      .s_axil_awvalid_i(lite.awvalid),
      .s_axil_awready_o(lite.awready),
      .s_axil_wdata_i  (lite.wdata),
      .s_axil_wstrb_i  (lite.wstrb),
      .s_axil_wvalid_i (lite.wvalid),
      .s_axil_wready_o (lite.wready),
      .s_axil_bresp_o  (lite.bresp),
      .s_axil_bvalid_o (lite.bvalid),
      .s_axil_bready_i (lite.bready),
      .s_axil_araddr_i (lite.araddr),
      .s_axil_arvalid_i(lite.arvalid),
      .s_axil_arready_o(lite.arready),
      .s_axil_rdata_o  (lite.rdata),
      .s_axil_rresp_o  (lite.rresp),
      .s_axil_rvalid_o (lite.rvalid),
      .s_axil_rready_i (lite.rready),
      .cfg_o           (cfg),
      .enable_o        (enable),
      .start_o         (start),
      .abort_o         (abort),
      .busy_i          (busy),
      .ready_i         (ready),
      .event_i         (event_in),
      .irq_o           (irq)
  );

  // PULSE MONITOR
  int       starts;
  int       aborts;
  smp_cfg_t start_cfg;

  always @(posedge clk) begin
    if (start) begin
      starts++;
      start_cfg = cfg;
    end
    if (abort) begin
      aborts++;
    end
  end

  // STIMULUS
  task automatic send_event(bit done, smp_error_e kind);
    @(negedge clk);
    event_in.poly_done = done;
    event_in.error = kind;
    @(negedge clk);
    event_in = '0;
  endtask

  task automatic enable_with(logic [31:0] q, logic [1:0] eta, logic [3:0] log2n, bit valid);
    int starts_before;
    logic [31:0] count_before;
    logic [31:0] count_after;
    lite.read(RegErrorCount, count_before);
    lite.expect_write(RegConfig, {20'd0, log2n, 6'd0, eta}, 2'b00, "CONFIG while idle");
    lite.expect_write(RegModulus, q, 2'b00, "MODULUS while idle");
    starts_before = starts;
    lite.expect_write(RegCtrl, 32'h1, 2'b00, $sformatf("ENABLE with q %0d", q));
    lite.read(RegErrorCount, count_after);
    if (valid) begin
      int unsigned k;
      k = bit_length(q);
      check(starts == starts_before + 1, $sformatf("q %0d gives one start", q));
      check(enable, "ENABLE set");
      check(
          start_cfg.q == q[30:0] && start_cfg.eta3 == (eta == 3) &&
            start_cfg.log_n == 2'(log2n - 8),
          "configuration at start");
      check(start_cfg.k == 5'(k), $sformatf("q %0d: k %0d expected %0d", q, start_cfg.k, k));
      check(start_cfg.m == 3'((u64_t'(1) << (k + 2)) / u64_t'(q)), $sformatf(
            "q %0d: m %0d expected %0d", q, start_cfg.m, (u64_t'(1) << (k + 2)) / u64_t'(q)));
      check(count_after == count_before, "no error counted");
      lite.expect_write(RegCtrl, 32'h0, 2'b00, "ENABLE cleared");
      check(!enable, "ENABLE clear");
    end else begin
      check(starts == starts_before, $sformatf("q %0d eta %0d log2n %0d refused", q, eta, log2n));
      check(!enable, "ENABLE stays clear");
      check(count_after == count_before + 1, "refusal counted");
      lite.expect_read(RegStatus, {25'd0, 3'(SmpErrConfig), 4'd0}, "LAST_ERROR CONFIG");
    end
  endtask

  // TESTS
  logic [ 1:0] response;
  logic [31:0] data;

  initial begin
    busy = 1'b0;
    ready = 1'b0;
    event_in = '0;
    repeat (3) @(posedge clk);
    check(!lite.awready && !lite.wready && !lite.arready && !lite.bvalid && !lite.rvalid && !irq,
          "no ready in reset");
    check(!enable && !start && !abort, "control low in reset");

    // an access in the first cycle after reset
    bench.release_reset();
    lite.araddr  = RegId;
    lite.arvalid = 1'b1;
    lite.rready  = 1'b1;
    @(posedge clk);
    while (!lite.arready) begin
      @(posedge clk);
    end
    #1;
    lite.arvalid = 1'b0;
    while (!lite.rvalid) begin
      @(posedge clk);
      #1;
    end
    check(lite.rdata == SamplerId, "ID in a read offered in the first cycle after reset");
    @(posedge clk);
    #1;
    lite.rready = 1'b0;

    // reset values
    lite.expect_read(RegCtrl, 32'h0, "CTRL reset");
    lite.expect_read(RegConfig, 32'h802, "CONFIG reset");
    lite.expect_read(RegModulus, 32'hD01, "MODULUS reset");
    lite.expect_read(RegStatus, 32'h0, "STATUS reset");
    lite.expect_read(RegPolyCount, 32'h0, "POLY_COUNT reset");
    lite.expect_read(RegErrorCount, 32'h0, "ERROR_COUNT reset");
    lite.expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS reset");
    lite.expect_read(RegIrqEnable, 32'h0, "IRQ_ENABLE reset");
    lite.expect_read(8'h24, 32'h0, "unmapped offset");
    lite.expect_write(8'h40, 32'hFFFF_FFFF, 2'b00, "unmapped write");
    lite.expect_write(RegId, 32'h0, 2'b00, "ID write ignored");
    lite.expect_read(RegId, SamplerId, "ID kept");
    lite.expect_read(8'h0E, 32'hD01, "address bits 1:0 ignored");

    // k and m for edge and random moduli
    enable_with(17, 2, 8, 1);
    enable_with(19, 3, 9, 1);
    enable_with(31, 2, 10, 1);
    enable_with(33, 2, 8, 1);
    enable_with(3329, 2, 8, 1);
    enable_with(8380417, 3, 8, 1);
    enable_with(32'h4000_0001, 2, 8, 1);
    enable_with(32'h6666_6667, 2, 8, 1);
    enable_with(32'h6666_6665, 2, 8, 1);
    enable_with(32'h7FFF_FFFF, 3, 10, 1);
    for (int index = 0; index < RandomModuli; index++) begin
      logic [31:0] q;
      q = ($urandom() >> ($urandom_range(26) + 1)) | 32'h1;
      if (q >= 17) begin
        enable_with(q, 2'($urandom_range(1) + 2), 4'($urandom_range(2) + 8), 1);
      end
    end

    // configurations out of range
    enable_with(3329, 1, 8, 0);
    enable_with(3329, 0, 8, 0);
    enable_with(3329, 2, 7, 0);
    enable_with(3329, 2, 11, 0);
    enable_with(3328, 2, 8, 0);
    enable_with(15, 2, 8, 0);
    enable_with(32'h8000_0001, 2, 8, 0);
    lite.expect_read(RegIrqStatus, 32'h2, "ERROR interrupt pending");
    check(!irq, "interrupt masked");
    lite.expect_write(RegIrqEnable, 32'h3, 2'b00, "IRQ_ENABLE");
    check(irq, "interrupt raised when enabled");
    lite.expect_write(RegIrqStatus, 32'h2, 2'b00, "W1C ERROR");
    check(!irq, "interrupt cleared");

    // locked configuration
    enable_with(3329, 3, 9, 1);
    lite.expect_write(RegCtrl, 32'h1, 2'b00, "ENABLE again");
    check(enable, "still enabled");
    lite.read(RegStatus, data);
    check(data[6:4] == 3'(SmpErrNone), "accepted ENABLE clears LAST_ERROR");
    lite.expect_write(RegModulus, 32'd97, 2'b10, "MODULUS while enabled");
    lite.expect_write(RegConfig, 32'h902, 2'b10, "CONFIG while enabled");
    lite.expect_read(RegModulus, 32'd3329, "MODULUS kept");
    lite.expect_read(RegConfig, 32'h903, "CONFIG kept");
    ready = 1'b1;
    busy  = 1'b1;
    lite.expect_read(RegStatus, 32'h3, "BUSY and READY");
    lite.expect_write(RegCtrl, 32'h0, 2'b00, "ENABLE cleared while busy");
    lite.expect_read(RegStatus, 32'h1, "READY needs ENABLE");
    lite.expect_write(RegModulus, 32'd97, 2'b10, "MODULUS while busy");
    lite.expect_write(RegCtrl, 32'h1, 2'b10, "ENABLE while busy");
    check(!enable, "ENABLE refused while busy");
    busy = 1'b0;
    lite.write(RegModulus, 32'hFFFF_FF61, 4'h1, response);
    check(response == 2'b00, "partial MODULUS write");
    lite.expect_read(RegModulus, 32'h0000_0D61, "only the enabled byte");
    lite.write(RegConfig, 32'hFFFF_FFFF, 4'h2, response);
    lite.expect_read(RegConfig, 32'hF03, "only the enabled byte of CONFIG");
    lite.write(RegCtrl, 32'h1, 4'h2, response);
    check(!enable && response == 2'b00, "CTRL byte 0 not enabled");
    lite.expect_write(RegConfig, 32'h802, 2'b00, "CONFIG back");

    // ABORT
    enable_with(3329, 2, 8, 1);
    lite.expect_write(RegCtrl, 32'h1, 2'b00, "enable for abort");
    check(enable, "enabled before abort");
    lite.expect_write(RegCtrl, 32'h3, 2'b00, "ABORT with ENABLE");
    check(!enable && aborts == 1, "ABORT clears ENABLE and pulses");
    lite.expect_read(RegCtrl, 32'h0, "ABORT reads 0");
    lite.expect_write(RegCtrl, 32'h2, 2'b00, "ABORT while idle");
    check(aborts == 2, "second ABORT pulse");

    // events, counters and interrupts
    lite.expect_write(RegIrqStatus, 32'h3, 2'b00, "clear interrupts");
    send_event(1'b1, SmpErrNone);
    send_event(1'b1, SmpErrNone);
    send_event(1'b1, SmpErrShort);
    send_event(1'b1, SmpErrAbort);
    send_event(1'b0, SmpErrLong);
    lite.expect_read(RegPolyCount, 32'd4, "POLY_COUNT");
    lite.read(RegErrorCount, data);
    // seven refused configurations and two polynomials that ended in error
    check(data == 32'd9, $sformatf("ERROR_COUNT %0d", data));
    lite.expect_read(RegStatus, {25'd0, 3'(SmpErrAbort), 4'd0}, "LAST_ERROR ABORT");
    lite.expect_read(RegIrqStatus, 32'h3, "DONE and ERROR");
    lite.expect_write(RegIrqEnable, 32'h1, 2'b00, "DONE only");
    check(irq, "DONE interrupt");
    lite.expect_write(RegIrqStatus, 32'h1, 2'b00, "W1C DONE");
    check(!irq, "DONE cleared");
    lite.expect_read(RegIrqStatus, 32'h2, "ERROR kept");

    // an event in the cycle of a W1C write wins over the clear
    lite.expect_write(RegIrqStatus, 32'h3, 2'b00, "clear before the race");
    lite.read(RegPolyCount, data);
    fork
      begin
        @(negedge clk);
        while (!(dut.write_go && dut.aw_addr_q == RegIrqStatus)) begin
          @(negedge clk);
        end
        event_in.poly_done = 1'b1;
        event_in.error = SmpErrLong;
        @(negedge clk);
        event_in = '0;
      end
      lite.write(RegIrqStatus, 32'h3, 4'hF, response);
    join
    lite.expect_read(RegIrqStatus, 32'h3, "event beside W1C kept");
    lite.expect_read(RegPolyCount, data + 1, "event beside W1C counted");
    lite.expect_read(RegStatus, {25'd0, 3'(SmpErrLong), 4'd0}, "LAST_ERROR LONG");

    // reset in mid-transfer
    @(negedge clk);
    lite.awaddr  = RegModulus;
    lite.awvalid = 1'b1;
    bench.assert_reset();
    lite.awvalid = 1'b0;
    @(posedge clk);
    #1;
    check(!lite.awready && !lite.wready && !lite.arready && !lite.bvalid && !lite.rvalid,
          "mid-transfer reset");
    bench.release_reset();
    lite.expect_read(RegModulus, 32'hD01, "MODULUS reset again");
    lite.expect_read(RegPolyCount, 32'h0, "counter reset");

    finish("regs unit test");
  end

endmodule
