// Top-level testbench of the engine, build chosen by the file list
module tb_top;
  import ond_tb_pkg::*;
  import ond_tb_regs_pkg::*;
  import ond_tb_test_pkg::*;

  localparam int unsigned AxiDataWidth = ond_cfg_pkg::AxiDataWidth;
  localparam int unsigned IdWidth = 4;
  localparam int unsigned HalfPeriod = 5;  // time units; measurements count cycles

  // SIGNALS
  logic                      clk;


  logic [       IdWidth-1:0] m_axi_awid;
  logic [              63:0] m_axi_awaddr;
  logic [               7:0] m_axi_awlen;
  logic [               2:0] m_axi_awsize;
  logic [               1:0] m_axi_awburst;
  logic [               3:0] m_axi_awcache;
  logic [               2:0] m_axi_awprot;
  logic                      m_axi_awvalid;
  logic                      m_axi_awready;
  logic [  AxiDataWidth-1:0] m_axi_wdata;
  logic [AxiDataWidth/8-1:0] m_axi_wstrb;
  logic                      m_axi_wlast;
  logic                      m_axi_wvalid;
  logic                      m_axi_wready;
  logic [       IdWidth-1:0] m_axi_bid;
  logic [               1:0] m_axi_bresp;
  logic                      m_axi_bvalid;
  logic                      m_axi_bready;
  logic [       IdWidth-1:0] m_axi_arid;
  logic [              63:0] m_axi_araddr;
  logic [               7:0] m_axi_arlen;
  logic [               2:0] m_axi_arsize;
  logic [               1:0] m_axi_arburst;
  logic [               3:0] m_axi_arcache;
  logic [               2:0] m_axi_arprot;
  logic                      m_axi_arvalid;
  logic                      m_axi_arready;
  logic [       IdWidth-1:0] m_axi_rid;
  logic [  AxiDataWidth-1:0] m_axi_rdata;
  logic [               1:0] m_axi_rresp;
  logic                      m_axi_rlast;
  logic                      m_axi_rvalid;
  logic                      m_axi_rready;

  logic                      entropy_valid;
  logic                      entropy_ready;
  logic [              31:0] entropy_data;


  ond_tb_if tb_if (.clk(clk));

  // DUT
  ond_top dut (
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
      .m_axi_awid_o    (m_axi_awid),
      .m_axi_awaddr_o  (m_axi_awaddr),
      .m_axi_awlen_o   (m_axi_awlen),
      .m_axi_awsize_o  (m_axi_awsize),
      .m_axi_awburst_o (m_axi_awburst),
      .m_axi_awcache_o (m_axi_awcache),
      .m_axi_awprot_o  (m_axi_awprot),
      .m_axi_awvalid_o (m_axi_awvalid),
      .m_axi_awready_i (m_axi_awready),
      .m_axi_wdata_o   (m_axi_wdata),
      .m_axi_wstrb_o   (m_axi_wstrb),
      .m_axi_wlast_o   (m_axi_wlast),
      .m_axi_wvalid_o  (m_axi_wvalid),
      .m_axi_wready_i  (m_axi_wready),
      .m_axi_bid_i     (m_axi_bid),
      .m_axi_bresp_i   (m_axi_bresp),
      .m_axi_bvalid_i  (m_axi_bvalid),
      .m_axi_bready_o  (m_axi_bready),
      .m_axi_arid_o    (m_axi_arid),
      .m_axi_araddr_o  (m_axi_araddr),
      .m_axi_arlen_o   (m_axi_arlen),
      .m_axi_arsize_o  (m_axi_arsize),
      .m_axi_arburst_o (m_axi_arburst),
      .m_axi_arcache_o (m_axi_arcache),
      .m_axi_arprot_o  (m_axi_arprot),
      .m_axi_arvalid_o (m_axi_arvalid),
      .m_axi_arready_i (m_axi_arready),
      .m_axi_rid_i     (m_axi_rid),
      .m_axi_rdata_i   (m_axi_rdata),
      .m_axi_rresp_i   (m_axi_rresp),
      .m_axi_rlast_i   (m_axi_rlast),
      .m_axi_rvalid_i  (m_axi_rvalid),
      .m_axi_rready_o  (m_axi_rready),
      .entropy_valid_i (entropy_valid),
      .entropy_ready_o (entropy_ready),
      .entropy_data_i  (entropy_data),
      .irq_o           (tb_if.irq)
  );

  // MEMORY, PROTOCOL CHECKS AND ENTROPY
  ond_tb_axi_mem #(
      .DataWidth(AxiDataWidth),
      .IdWidth  (IdWidth)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (tb_if.rst_n),
      .awid_i   (m_axi_awid),
      .awaddr_i (m_axi_awaddr),
      .awlen_i  (m_axi_awlen),
      .awsize_i (m_axi_awsize),
      .awburst_i(m_axi_awburst),
      .awvalid_i(m_axi_awvalid),
      .awready_o(m_axi_awready),
      .wdata_i  (m_axi_wdata),
      .wstrb_i  (m_axi_wstrb),
      .wlast_i  (m_axi_wlast),
      .wvalid_i (m_axi_wvalid),
      .wready_o (m_axi_wready),
      .bid_o    (m_axi_bid),
      .bresp_o  (m_axi_bresp),
      .bvalid_o (m_axi_bvalid),
      .bready_i (m_axi_bready),
      .arid_i   (m_axi_arid),
      .araddr_i (m_axi_araddr),
      .arlen_i  (m_axi_arlen),
      .arsize_i (m_axi_arsize),
      .arburst_i(m_axi_arburst),
      .arvalid_i(m_axi_arvalid),
      .arready_o(m_axi_arready),
      .rid_o    (m_axi_rid),
      .rdata_o  (m_axi_rdata),
      .rresp_o  (m_axi_rresp),
      .rlast_o  (m_axi_rlast),
      .rvalid_o (m_axi_rvalid),
      .rready_i (m_axi_rready)
  );

  ond_tb_axi_checker #(
      .DataWidth(AxiDataWidth),
      .IdWidth  (IdWidth)
  ) u_axi_checker (
      .clk_i    (clk),
      .rst_ni   (tb_if.rst_n),
      .enable_i (tb_if.dut_checks_en),
      .awid_i   (m_axi_awid),
      .awaddr_i (m_axi_awaddr),
      .awlen_i  (m_axi_awlen),
      .awsize_i (m_axi_awsize),
      .awburst_i(m_axi_awburst),
      .awcache_i(m_axi_awcache),
      .awprot_i (m_axi_awprot),
      .awvalid_i(m_axi_awvalid),
      .awready_i(m_axi_awready),
      .wdata_i  (m_axi_wdata),
      .wstrb_i  (m_axi_wstrb),
      .wlast_i  (m_axi_wlast),
      .wvalid_i (m_axi_wvalid),
      .wready_i (m_axi_wready),
      .bvalid_i (m_axi_bvalid),
      .bready_i (m_axi_bready),
      .arid_i   (m_axi_arid),
      .araddr_i (m_axi_araddr),
      .arlen_i  (m_axi_arlen),
      .arsize_i (m_axi_arsize),
      .arburst_i(m_axi_arburst),
      .arcache_i(m_axi_arcache),
      .arprot_i (m_axi_arprot),
      .arvalid_i(m_axi_arvalid),
      .arready_i(m_axi_arready),
      .rlast_i  (m_axi_rlast),
      .rvalid_i (m_axi_rvalid),
      .rready_i (m_axi_rready)
  );

  ond_tb_entropy u_entropy (
      .clk_i  (clk),
      .rst_ni (tb_if.rst_n),
      .valid_o(entropy_valid),
      .ready_i(entropy_ready),
      .data_o (entropy_data)
  );

  // CLOCK
  initial clk = 1'b0;
  always #HalfPeriod clk = ~clk;

  // MONITORS
  // One block keeps the cycle count and every timestamp, so they agree.
  ond_tb_env env;
  u64_t cycle;
  u64_t aw_addrs[$];
  bit burst_strobed;  // a beat of the current W burst had a strobe high
  u64_t max_cycles;

  function automatic bit is_doorbell(logic [11:0] addr);
    for (int r = 0; r < NumRings; r++) begin
      if (addr == ring_reg_addr("OND_RING_PROD", r)) return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    int active;
    cycle++;
    if (!tb_if.rst_n) begin
      aw_addrs.delete();
      burst_strobed = 1'b0;
    end
    if (env != null) begin
      env.cycle = cycle;
      if (tb_if.rst_n) begin
        if (tb_if.s_axil_wvalid && tb_if.s_axil_wready && is_doorbell(env.lite_write_addr)) begin
          env.doorbell_cycle = cycle;
        end

        // A record burst sent with every strobe low after a detection writes no record
        if (m_axi_awvalid && m_axi_awready) aw_addrs.push_back(m_axi_awaddr);
        if (m_axi_wvalid && m_axi_wready && m_axi_wstrb != '0) burst_strobed = 1'b1;
        if (m_axi_wvalid && m_axi_wready && m_axi_wlast && aw_addrs.size() != 0) begin
          u64_t addr;
          addr = aw_addrs.pop_front();
          if (burst_strobed && addr >= env.CplBase &&
              addr < env.CplBase + (RecordBytes << env.CplSizeLog2)) begin
            env.record_cycles.push_back(cycle);
          end
          burst_strobed = 1'b0;
        end

        // Lane control fields have no names in a netlist
`ifndef OND_NETLIST
        active = 0;
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (dut.u_bfly_array.ctrl_i[lane].valid === 1'b1) active++;
        end
        if (env.lane_count_en && active != 0) begin
          if (env.first_lane_cycle == 0) env.first_lane_cycle = cycle;
          env.lane_cycles += u64_t'(active);
        end
`endif

        if (dut.u_bfly_array.err_residue_o === 1'b1 || dut.u_bfly_array.err_counter_o === 1'b1) begin
          env.scoreboard.detector_events++;
        end
      end
    end
  end

  // QUIET IN RESET
  always @(posedge clk) begin
    if (!tb_if.rst_n && tb_if.dut_checks_en) begin
      if ({tb_if.s_axil_awready, tb_if.s_axil_wready, tb_if.s_axil_bvalid, tb_if.s_axil_arready,
           tb_if.s_axil_rvalid, entropy_ready, tb_if.irq} !== '0) begin
        ond_tb_report::check(0, $sformatf("output high or unknown in reset at cycle %0d", cycle));
      end
    end
  end

  // POWER-ON RESET
  // Reset falls after time 0 rather than starting low. From a random start
  // state only a falling edge clears the registers before the first clock.
  initial #1 tb_if.rst_n = 1'b0;

  // TEST
  initial begin
    string test_name;
    string cases_dir;
    u64_t seed;
    int unsigned backpressure;
    tb_if.rst_n = 1'b1;
    tb_if.dut_checks_en = 1'b1;
    tb_if.s_axil_awaddr = '0;
    tb_if.s_axil_awvalid = 1'b0;
    tb_if.s_axil_wdata = '0;
    tb_if.s_axil_wstrb = '0;
    tb_if.s_axil_wvalid = 1'b0;
    tb_if.s_axil_bready = 1'b0;
    tb_if.s_axil_araddr = '0;
    tb_if.s_axil_arvalid = 1'b0;
    tb_if.s_axil_rready = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "model_selftest";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4_000_000;
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
    ond_tb_knobs::seed = seed;

    env = new(tb_if, test_name, seed, cases_dir);
    if ($value$plusargs("backpressure=%d", backpressure)) env.set_backpressure(backpressure);
    env.use_irq = $test$plusargs("irq");
    env.verbose = $test$plusargs("verbose");
    // The netlist flip tests drive the environment themselves
`ifndef OND_NETLIST_FLIP
    env.run();
`endif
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
