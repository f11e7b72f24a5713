// Unit test of the sampler's registers and configuration check
module tb_regs;
  import ond_smp_pkg::*;

  localparam int unsigned TimeoutCycles = 200000;
  localparam int unsigned RandomModuli = 300;

  typedef longint unsigned u64_t;

  // CLOCK, RESET AND COUNTERS
  logic clk;
  logic rst_n;
  int   passed;
  int   failed;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "timeout after %0d cycles", TimeoutCycles);
  end

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) begin
        $display("FAIL %s (cycle %0d)", what, cycle);
      end
    end
  endfunction

  // DEVICE UNDER TEST
  logic       [LiteAddrWidth-1:0] awaddr;
  logic                           awvalid;
  logic                           awready;
  logic       [LiteDataWidth-1:0] wdata;
  logic       [              3:0] wstrb;
  logic                           wvalid;
  logic                           wready;
  logic       [              1:0] bresp;
  logic                           bvalid;
  logic                           bready;
  logic       [LiteAddrWidth-1:0] araddr;
  logic                           arvalid;
  logic                           arready;
  logic       [LiteDataWidth-1:0] rdata;
  logic       [              1:0] rresp;
  logic                           rvalid;
  logic                           rready;
  smp_cfg_t                       cfg;
  logic                           enable;
  logic                           start;
  logic                           abort;
  logic                           busy;
  logic                           ready;
  smp_event_t                     event_in;
  logic                           irq;

  ond_smp_regs dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i (awaddr),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (wdata),
      .s_axil_wstrb_i  (wstrb),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready),
      .s_axil_araddr_i (araddr),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready),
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

  // BUS TASKS
  // The order of the address and data channels is drawn per write.
  task automatic write(logic [7:0] address, logic [31:0] data, logic [3:0] strobes,
                       output logic [1:0] response);
    int unsigned order;
    bit aw_done;
    bit w_done;
    bit aw_fire;
    bit w_fire;
    order = $urandom_range(2);
    @(negedge clk);
    awaddr  = address;
    wdata   = data;
    wstrb   = strobes;
    awvalid = (order != 2);
    wvalid  = (order != 1);
    bready  = 1'b0;
    aw_done = 1'b0;
    w_done  = 1'b0;
    while (!aw_done || !w_done) begin
      aw_fire = awvalid && awready;
      w_fire  = wvalid && wready;
      @(posedge clk);
      #1;
      if (aw_fire) begin
        awvalid = 1'b0;
        aw_done = 1'b1;
      end
      if (w_fire) begin
        wvalid = 1'b0;
        w_done = 1'b1;
      end
      wvalid  = wvalid || (aw_done && !w_done);
      awvalid = awvalid || (w_done && !aw_done);
    end
    repeat ($urandom_range(2)) @(posedge clk);
    #1;
    bready = 1'b1;
    while (!bvalid) begin
      @(posedge clk);
      #1;
    end
    response = bresp;
    @(posedge clk);
    #1;
    bready = 1'b0;
  endtask

  task automatic read(logic [7:0] address, output logic [31:0] data);
    @(negedge clk);
    araddr  = address;
    arvalid = 1'b1;
    rready  = 1'b0;
    @(posedge clk);
    while (!arready) begin
      @(posedge clk);
    end
    #1;
    arvalid = 1'b0;
    repeat ($urandom_range(2)) @(posedge clk);
    #1;
    rready = 1'b1;
    while (!rvalid) begin
      @(posedge clk);
      #1;
    end
    data = rdata;
    check(rresp == 2'b00, "read OKAY");
    @(posedge clk);
    #1;
    rready = 1'b0;
  endtask

  task automatic expect_read(logic [7:0] address, logic [31:0] expected, string what);
    logic [31:0] data;
    read(address, data);
    check(data === expected, $sformatf("%s: read %h expected %h", what, data, expected));
  endtask

  task automatic expect_write(logic [7:0] address, logic [31:0] data, logic [1:0] expected,
                              string what);
    logic [1:0] response;
    write(address, data, 4'hF, response);
    check(response === expected, $sformatf("%s: response %0d expected %0d", what, response, expected
          ));
  endtask

  task automatic send_event(bit done, smp_error_e kind);
    @(negedge clk);
    event_in.poly_done = done;
    event_in.error = kind;
    @(negedge clk);
    event_in = '0;
  endtask

  // REFERENCE
  function automatic int unsigned bit_length(u64_t value);
    int unsigned length;
    length = 0;
    while ((u64_t'(1) << length) <= value) begin
      length++;
    end
    return length;
  endfunction

  task automatic enable_with(logic [31:0] q, logic [1:0] eta, logic [3:0] log2n, bit valid);
    int starts_before;
    logic [31:0] count_before;
    logic [31:0] count_after;
    read(RegErrorCount, count_before);
    expect_write(RegConfig, {20'd0, log2n, 6'd0, eta}, 2'b00, "CONFIG while idle");
    expect_write(RegModulus, q, 2'b00, "MODULUS while idle");
    starts_before = starts;
    expect_write(RegCtrl, 32'h1, 2'b00, $sformatf("ENABLE with q %0d", q));
    read(RegErrorCount, count_after);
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
      expect_write(RegCtrl, 32'h0, 2'b00, "ENABLE cleared");
      check(!enable, "ENABLE clear");
    end else begin
      check(starts == starts_before, $sformatf("q %0d eta %0d log2n %0d refused", q, eta, log2n));
      check(!enable, "ENABLE stays clear");
      check(count_after == count_before + 1, "refusal counted");
      expect_read(RegStatus, {25'd0, 3'(SmpErrConfig), 4'd0}, "LAST_ERROR CONFIG");
    end
  endtask

  // TESTS
  logic [ 1:0] response;
  logic [31:0] data;

  initial begin
    rst_n = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
    busy = 1'b0;
    ready = 1'b0;
    event_in = '0;
    repeat (3) @(posedge clk);
    check(!awready && !wready && !arready && !bvalid && !rvalid && !irq, "no ready in reset");
    check(!enable && !start && !abort, "control low in reset");

    // an access in the first cycle after reset
    @(negedge clk);
    rst_n   = 1'b1;
    araddr  = RegId;
    arvalid = 1'b1;
    rready  = 1'b1;
    @(posedge clk);
    while (!arready) begin
      @(posedge clk);
    end
    #1;
    arvalid = 1'b0;
    while (!rvalid) begin
      @(posedge clk);
      #1;
    end
    check(rdata == SamplerId, "ID in a read offered in the first cycle after reset");
    @(posedge clk);
    #1;
    rready = 1'b0;

    // reset values
    expect_read(RegCtrl, 32'h0, "CTRL reset");
    expect_read(RegConfig, 32'h802, "CONFIG reset");
    expect_read(RegModulus, 32'hD01, "MODULUS reset");
    expect_read(RegStatus, 32'h0, "STATUS reset");
    expect_read(RegPolyCount, 32'h0, "POLY_COUNT reset");
    expect_read(RegErrorCount, 32'h0, "ERROR_COUNT reset");
    expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS reset");
    expect_read(RegIrqEnable, 32'h0, "IRQ_ENABLE reset");
    expect_read(8'h24, 32'h0, "unmapped offset");
    expect_write(8'h40, 32'hFFFF_FFFF, 2'b00, "unmapped write");
    expect_write(RegId, 32'h0, 2'b00, "ID write ignored");
    expect_read(RegId, SamplerId, "ID kept");
    expect_read(8'h0E, 32'hD01, "address bits 1:0 ignored");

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
    expect_read(RegIrqStatus, 32'h2, "ERROR interrupt pending");
    check(!irq, "interrupt masked");
    expect_write(RegIrqEnable, 32'h3, 2'b00, "IRQ_ENABLE");
    check(irq, "interrupt raised when enabled");
    expect_write(RegIrqStatus, 32'h2, 2'b00, "W1C ERROR");
    check(!irq, "interrupt cleared");

    // locked configuration
    enable_with(3329, 3, 9, 1);
    expect_write(RegCtrl, 32'h1, 2'b00, "ENABLE again");
    check(enable, "still enabled");
    read(RegStatus, data);
    check(data[6:4] == 3'(SmpErrNone), "accepted ENABLE clears LAST_ERROR");
    expect_write(RegModulus, 32'd97, 2'b10, "MODULUS while enabled");
    expect_write(RegConfig, 32'h902, 2'b10, "CONFIG while enabled");
    expect_read(RegModulus, 32'd3329, "MODULUS kept");
    expect_read(RegConfig, 32'h903, "CONFIG kept");
    ready = 1'b1;
    busy  = 1'b1;
    expect_read(RegStatus, 32'h3, "BUSY and READY");
    expect_write(RegCtrl, 32'h0, 2'b00, "ENABLE cleared while busy");
    expect_read(RegStatus, 32'h1, "READY needs ENABLE");
    expect_write(RegModulus, 32'd97, 2'b10, "MODULUS while busy");
    expect_write(RegCtrl, 32'h1, 2'b10, "ENABLE while busy");
    check(!enable, "ENABLE refused while busy");
    busy = 1'b0;
    write(RegModulus, 32'hFFFF_FF61, 4'h1, response);
    check(response == 2'b00, "partial MODULUS write");
    expect_read(RegModulus, 32'h0000_0D61, "only the enabled byte");
    write(RegConfig, 32'hFFFF_FFFF, 4'h2, response);
    expect_read(RegConfig, 32'hF03, "only the enabled byte of CONFIG");
    write(RegCtrl, 32'h1, 4'h2, response);
    check(!enable && response == 2'b00, "CTRL byte 0 not enabled");
    expect_write(RegConfig, 32'h802, 2'b00, "CONFIG back");

    // ABORT
    enable_with(3329, 2, 8, 1);
    expect_write(RegCtrl, 32'h1, 2'b00, "enable for abort");
    check(enable, "enabled before abort");
    expect_write(RegCtrl, 32'h3, 2'b00, "ABORT with ENABLE");
    check(!enable && aborts == 1, "ABORT clears ENABLE and pulses");
    expect_read(RegCtrl, 32'h0, "ABORT reads 0");
    expect_write(RegCtrl, 32'h2, 2'b00, "ABORT while idle");
    check(aborts == 2, "second ABORT pulse");

    // events, counters and interrupts
    expect_write(RegIrqStatus, 32'h3, 2'b00, "clear interrupts");
    send_event(1'b1, SmpErrNone);
    send_event(1'b1, SmpErrNone);
    send_event(1'b1, SmpErrShort);
    send_event(1'b1, SmpErrAbort);
    send_event(1'b0, SmpErrLong);
    expect_read(RegPolyCount, 32'd4, "POLY_COUNT");
    read(RegErrorCount, data);
    // seven refused configurations and two polynomials that ended in error
    check(data == 32'd9, $sformatf("ERROR_COUNT %0d", data));
    expect_read(RegStatus, {25'd0, 3'(SmpErrAbort), 4'd0}, "LAST_ERROR ABORT");
    expect_read(RegIrqStatus, 32'h3, "DONE and ERROR");
    expect_write(RegIrqEnable, 32'h1, 2'b00, "DONE only");
    check(irq, "DONE interrupt");
    expect_write(RegIrqStatus, 32'h1, 2'b00, "W1C DONE");
    check(!irq, "DONE cleared");
    expect_read(RegIrqStatus, 32'h2, "ERROR kept");

    // an event in the cycle of a W1C write wins over the clear
    expect_write(RegIrqStatus, 32'h3, 2'b00, "clear before the race");
    read(RegPolyCount, data);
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
      write(RegIrqStatus, 32'h3, 4'hF, response);
    join
    expect_read(RegIrqStatus, 32'h3, "event beside W1C kept");
    expect_read(RegPolyCount, data + 1, "event beside W1C counted");
    expect_read(RegStatus, {25'd0, 3'(SmpErrLong), 4'd0}, "LAST_ERROR LONG");

    // reset in mid-transfer
    @(negedge clk);
    awaddr  = RegModulus;
    awvalid = 1'b1;
    @(negedge clk);
    rst_n   = 1'b0;
    awvalid = 1'b0;
    @(posedge clk);
    #1;
    check(!awready && !wready && !arready && !bvalid && !rvalid, "mid-transfer reset");
    @(negedge clk);
    rst_n = 1'b1;
    expect_read(RegModulus, 32'hD01, "MODULUS reset again");
    expect_read(RegPolyCount, 32'h0, "counter reset");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("regs unit test failed");
    end
    $finish;
  end

endmodule
