// AXI4-Lite register file of the engine
module ond_host_regs
  import ond_pkg::*;
#(
    localparam int unsigned SizeWidth  = 4,
    localparam int unsigned IndexWidth = 16
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // AXI4-Lite subordinate
    input  logic    [  LiteAddrWidth-1:0]                 s_axil_awaddr_i,
    input  logic                                          s_axil_awvalid_i,
    output logic                                          s_axil_awready_o,
    input  logic    [  LiteDataWidth-1:0]                 s_axil_wdata_i,
    input  logic    [LiteDataWidth/8-1:0]                 s_axil_wstrb_i,
    input  logic                                          s_axil_wvalid_i,
    output logic                                          s_axil_wready_o,
    output logic    [                1:0]                 s_axil_bresp_o,
    output logic                                          s_axil_bvalid_o,
    input  logic                                          s_axil_bready_i,
    input  logic    [  LiteAddrWidth-1:0]                 s_axil_araddr_i,
    input  logic                                          s_axil_arvalid_i,
    output logic                                          s_axil_arready_o,
    output logic    [  LiteDataWidth-1:0]                 s_axil_rdata_o,
    output logic    [                1:0]                 s_axil_rresp_o,
    output logic                                          s_axil_rvalid_o,
    input  logic                                          s_axil_rready_i,
    // ring registers
    output addr_t   [       NumRings-1:0]                 ring_base_o,
    output logic    [       NumRings-1:0][ SizeWidth-1:0] ring_size_o,
    output logic    [       NumRings-1:0][IndexWidth-1:0] ring_prod_o,
    output logic    [       NumRings-1:0]                 ring_enable_o,
    output logic    [       NumRings-1:0]                 ring_halt_on_error_o,
    output logic    [       NumRings-1:0]                 ring_retry_o,
    output logic    [       NumRings-1:0][           7:0] ring_slot_mask_o,
    output logic    [       NumRings-1:0][   NumSets-1:0] ring_set_mask_o,
    output logic    [       NumRings-1:0]                 ring_discard_o,
    output logic    [       NumRings-1:0]                 ring_halt_clear_o,
    input  logic    [       NumRings-1:0][IndexWidth-1:0] ring_cons_i,
    input  logic    [       NumRings-1:0]                 ring_halted_i,
    // completion ring and global control
    output logic                                          stop_o,
    output logic                                          clear_fatal_o,
    output addr_t                                         cpl_base_o,
    output logic    [      SizeWidth-1:0]                 cpl_size_o,
    output logic    [     IndexWidth-1:0]                 cpl_cons_o,
    input  logic    [     IndexWidth-1:0]                 cpl_prod_i,
    input  logic                                          fatal_i,
    input  record_t                                       fatal_record_i,
    // events and counters
    input  logic                                          record_written_i,
    input  logic                                          halt_event_i,
    input  logic                                          fatal_event_i,
    input  logic                                          result_fault_i,
    input  logic    [               15:0]                 result_ecc_i,
    input  logic                                          idle_fault_i,
    input  logic                                          record_fault_i,
    input  logic                                          fetch_fault_i,
    input  logic                                          idle_i,
    output logic    [               15:0]                 progress_limit_o,
    output logic                                          irq_o
);

  `include "ond_assert.svh"

  // OFFSETS
  localparam logic [LiteAddrWidth-1:0] AddrId = 12'h000;
  localparam logic [LiteAddrWidth-1:0] AddrBuild = 12'h004;
  localparam logic [LiteAddrWidth-1:0] AddrCtrl = 12'h008;
  localparam logic [LiteAddrWidth-1:0] AddrStatus = 12'h00C;
  localparam logic [LiteAddrWidth-1:0] AddrIrqStatus = 12'h010;
  localparam logic [LiteAddrWidth-1:0] AddrIrqEnable = 12'h014;
  localparam logic [LiteAddrWidth-1:0] AddrCplBaseLo = 12'h020;
  localparam logic [LiteAddrWidth-1:0] AddrCplBaseHi = 12'h024;
  localparam logic [LiteAddrWidth-1:0] AddrCplSize = 12'h028;
  localparam logic [LiteAddrWidth-1:0] AddrCplProd = 12'h02C;
  localparam logic [LiteAddrWidth-1:0] AddrCplCons = 12'h030;
  localparam logic [LiteAddrWidth-1:0] AddrJobCount = 12'h040;
  localparam logic [LiteAddrWidth-1:0] AddrFaultCount = 12'h044;
  localparam logic [LiteAddrWidth-1:0] AddrEccCount = 12'h048;
  localparam logic [LiteAddrWidth-1:0] AddrIdleFaultCount = 12'h04C;
  localparam logic [LiteAddrWidth-1:0] AddrFatalRecord = 12'h050;
  localparam logic [LiteAddrWidth-1:0] AddrWatchdog = 12'h060;
  localparam logic [LiteAddrWidth-1:0] AddrRingFirst = 12'h100;

  // Ring register index within the 32-byte block of a ring
  typedef enum logic [2:0] {
    RingBaseLo = 3'd0,
    RingBaseHi = 3'd1,
    RingSize   = 3'd2,
    RingProd   = 3'd3,
    RingCons   = 3'd4,
    RingCtrl   = 3'd5,
    RingMask   = 3'd6,
    RingStatus = 3'd7
  } ring_reg_e;

  localparam logic [31:0] IdValue = 32'h4F4E5454;
  localparam logic [31:0] BuildValue = {
    4'd0, 8'(AxiDataWidth / 8), 4'(NumSlots), 8'(CoefWidth), 4'(MaxLogN), 4'(NumLanes)
  };
  localparam logic [9:0] MaskReset = 10'h3FF;

  typedef logic [LiteDataWidth-1:0] word_t;

  // AXI4-LITE STATE
  logic                                      active_q;
  logic                                      aw_held_q;
  logic  [LiteAddrWidth-1:2]                 aw_addr_q;
  logic                                      w_held_q;
  word_t                                     w_data_q;
  logic  [              3:0]                 w_strb_q;
  logic                                      bvalid_q;
  logic                                      rvalid_q;
  word_t                                     rdata_q;
  logic                                      write_en;
  word_t                                     write_mask;
  word_t                                     read_word;

  // REGISTERS
  logic                                      stop_q;
  logic                                      clear_fatal_q;
  logic  [              2:0]                 irq_status_q;
  logic  [              2:0]                 irq_enable_q;
  logic  [              2:0]                 irq_set;
  logic                                      irq_q;
  logic  [             63:4]                 cpl_base_q;
  logic  [    SizeWidth-1:0]                 cpl_size_q;
  logic  [   IndexWidth-1:0]                 cpl_cons_q;
  word_t                                     job_count_q;
  word_t                                     fault_count_q;
  word_t                                     ecc_count_q;
  word_t                                     idle_fault_count_q;  // saturates
  logic  [             15:0]                 watchdog_limit_q;
  logic  [     NumRings-1:0][          63:7] ring_base_q;
  logic  [     NumRings-1:0][ SizeWidth-1:0] ring_size_q;
  logic  [     NumRings-1:0][IndexWidth-1:0] ring_prod_q;
  logic  [     NumRings-1:0][           2:0] ring_ctrl_q;
  logic  [     NumRings-1:0][           9:0] ring_mask_q;

  // AXI4-LITE HANDSHAKES
  // Readies come from flops that are low in reset, so nothing is accepted
  // until the first clock edge after rst_ni rises.
  assign s_axil_awready_o = active_q && !aw_held_q && !bvalid_q;
  assign s_axil_wready_o = active_q && !w_held_q && !bvalid_q;
  assign s_axil_arready_o = active_q && !rvalid_q;
  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = AxiRespOkay;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rresp_o = AxiRespOkay;
  assign s_axil_rdata_o = rdata_q;

  assign write_en = aw_held_q && w_held_q;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < 4; byte_index++) begin
      write_mask[8*byte_index+:8] = {8{w_strb_q[byte_index]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      bvalid_q  <= 1'b0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
    end else begin
      active_q <= 1'b1;

      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr_i[LiteAddrWidth-1:2];
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end
      if (write_en) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        bvalid_q  <= 1'b1;
      end else if (s_axil_bready_i) begin
        bvalid_q <= 1'b0;
      end

      if (s_axil_arvalid_i && s_axil_arready_o) begin
        rvalid_q <= 1'b1;
        rdata_q  <= read_word;
      end else if (s_axil_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  // READ
  always_comb begin
    logic [LiteAddrWidth-1:0] addr;
    logic [1:0] ring;
    addr = {s_axil_araddr_i[LiteAddrWidth-1:2], 2'b00};
    ring = addr[6:5];
    read_word = '0;
    if (addr[LiteAddrWidth-1:7] == AddrRingFirst[LiteAddrWidth-1:7]) begin
      unique case (ring_reg_e'(addr[4:2]))
        RingBaseLo: read_word = {ring_base_q[ring][31:7], 7'd0};
        RingBaseHi: read_word = ring_base_q[ring][63:32];
        RingSize:   read_word = word_t'(ring_size_q[ring]);
        RingProd:   read_word = word_t'(ring_prod_q[ring]);
        RingCons:   read_word = word_t'(ring_cons_i[ring]);
        RingCtrl:   read_word = word_t'(ring_ctrl_q[ring]);
        RingMask:   read_word = word_t'(ring_mask_q[ring]);
        RingStatus: read_word = word_t'(ring_halted_i[ring]);
        default:    read_word = '0;
      endcase
    end else begin
      unique case (addr)
        AddrId:                  read_word = IdValue;
        AddrBuild:               read_word = BuildValue;
        AddrCtrl:                read_word = word_t'(stop_q);
        AddrStatus:              read_word = word_t'({fatal_i, stop_q && idle_i, idle_i});
        AddrIrqStatus:           read_word = word_t'(irq_status_q);
        AddrIrqEnable:           read_word = word_t'(irq_enable_q);
        AddrCplBaseLo:           read_word = {cpl_base_q[31:4], 4'd0};
        AddrCplBaseHi:           read_word = cpl_base_q[63:32];
        AddrCplSize:             read_word = word_t'(cpl_size_q);
        AddrCplProd:             read_word = word_t'(cpl_prod_i);
        AddrCplCons:             read_word = word_t'(cpl_cons_q);
        AddrJobCount:            read_word = job_count_q;
        AddrFaultCount:          read_word = fault_count_q;
        AddrEccCount:            read_word = ecc_count_q;
        AddrIdleFaultCount:      read_word = idle_fault_count_q;
        AddrFatalRecord:         read_word = fatal_record_i[31:0];
        AddrFatalRecord + 12'h4: read_word = fatal_record_i[63:32];
        AddrFatalRecord + 12'h8: read_word = fatal_record_i[95:64];
        AddrFatalRecord + 12'hC: read_word = fatal_record_i[127:96];
        AddrWatchdog:            read_word = word_t'(watchdog_limit_q);
        default:                 read_word = '0;
      endcase
    end
  end

  // WRITE
  function automatic word_t merge(word_t old_value, word_t new_value, word_t mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  logic      [LiteAddrWidth-1:0] write_addr;
  logic                          write_ring_block;
  logic      [              1:0] write_ring;
  ring_reg_e                     write_ring_reg;

  assign write_addr = {aw_addr_q, 2'b00};
  assign write_ring_block = write_en
      && (write_addr[LiteAddrWidth-1:7] == AddrRingFirst[LiteAddrWidth-1:7]);
  assign write_ring = write_addr[6:5];
  assign write_ring_reg = ring_reg_e'(write_addr[4:2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q           <= 1'b0;
      clear_fatal_q    <= 1'b0;
      irq_enable_q     <= '0;
      cpl_base_q       <= '0;
      cpl_size_q       <= '0;
      cpl_cons_q       <= '0;
      watchdog_limit_q <= 16'(ProgressLimitReset);
    end else begin
      clear_fatal_q <= 1'b0;
      if (write_en) begin
        unique case (write_addr)
          AddrCtrl: begin
            if (w_strb_q[0]) begin
              stop_q <= w_data_q[0];
            end
            clear_fatal_q <= w_data_q[1] && w_strb_q[0];
          end
          AddrIrqEnable: irq_enable_q <= 3'(merge(word_t'(irq_enable_q), w_data_q, write_mask));
          AddrCplBaseLo: begin
            cpl_base_q[31:4] <= 28'(merge({cpl_base_q[31:4], 4'd0}, w_data_q, write_mask) >> 4);
          end
          AddrCplBaseHi: cpl_base_q[63:32] <= merge(cpl_base_q[63:32], w_data_q, write_mask);
          AddrCplSize: cpl_size_q <= SizeWidth'(merge(word_t'(cpl_size_q), w_data_q, write_mask));
          AddrCplCons: cpl_cons_q <= IndexWidth'(merge(word_t'(cpl_cons_q), w_data_q, write_mask));
          AddrWatchdog: begin
            watchdog_limit_q <= 16'(merge(word_t'(watchdog_limit_q), w_data_q, write_mask));
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_base_q <= '0;
      ring_size_q <= '0;
      ring_prod_q <= '0;
      ring_ctrl_q <= '0;
      ring_mask_q <= {NumRings{MaskReset}};
    end else if (write_ring_block) begin
      unique case (write_ring_reg)
        RingBaseLo: begin
          ring_base_q[write_ring][31:7] <=
              25'(merge({ring_base_q[write_ring][31:7], 7'd0}, w_data_q, write_mask) >> 7);
        end
        RingBaseHi: begin
          ring_base_q[write_ring][63:32] <=
              merge(ring_base_q[write_ring][63:32], w_data_q, write_mask);
        end
        RingSize: begin
          ring_size_q[write_ring] <=
              SizeWidth'(merge(word_t'(ring_size_q[write_ring]), w_data_q, write_mask));
        end
        RingProd: begin
          ring_prod_q[write_ring] <=
              IndexWidth'(merge(word_t'(ring_prod_q[write_ring]), w_data_q, write_mask));
        end
        RingCtrl: begin
          ring_ctrl_q[write_ring] <=
              3'(merge(word_t'(ring_ctrl_q[write_ring]), w_data_q, write_mask));
        end
        RingMask: begin
          ring_mask_q[write_ring] <=
              10'(merge(word_t'(ring_mask_q[write_ring]), w_data_q, write_mask));
        end
        default: ;
      endcase
    end
  end

  // Base and size writes drop a prefetched descriptor of the ring
  always_comb begin
    ring_discard_o    = '0;
    ring_halt_clear_o = '0;
    if (write_ring_block) begin
      ring_discard_o[write_ring] = (write_ring_reg == RingBaseLo)
          || (write_ring_reg == RingBaseHi) || (write_ring_reg == RingSize);
      ring_halt_clear_o[write_ring] = (write_ring_reg == RingStatus) && w_data_q[0] && w_strb_q[0];
    end
  end

  // INTERRUPT
  assign irq_set = {fatal_event_i, halt_event_i, record_written_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      if (write_en && (write_addr == AddrIrqStatus)) begin
        irq_status_q <= (irq_status_q & ~3'(w_data_q & write_mask)) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // COUNTERS
  // The three fault sources can pulse in one cycle, so the count may move by three
  logic [1:0] idle_fault_add;
  logic [LiteDataWidth:0] idle_fault_sum;

  assign idle_fault_add = 2'(idle_fault_i) + 2'(fetch_fault_i) + 2'(record_fault_i);
  assign idle_fault_sum = {1'b0, idle_fault_count_q} + (LiteDataWidth + 1)'(idle_fault_add);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_count_q        <= '0;
      fault_count_q      <= '0;
      ecc_count_q        <= '0;
      idle_fault_count_q <= '0;
    end else begin
      if (idle_fault_sum[LiteDataWidth]) begin
        idle_fault_count_q <= '1;
      end else begin
        idle_fault_count_q <= idle_fault_sum[LiteDataWidth-1:0];
      end
      if (record_written_i) begin
        job_count_q <= job_count_q + word_t'(1);
      end
      if (result_fault_i) begin
        fault_count_q <= fault_count_q + word_t'(1);
      end
      ecc_count_q <= ecc_count_q + word_t'(result_ecc_i);
    end
  end

  // OUTPUTS
  always_comb begin
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      ring_base_o[ring]          = {ring_base_q[ring], 7'd0};
      ring_size_o[ring]          = ring_size_q[ring];
      ring_prod_o[ring]          = ring_prod_q[ring];
      ring_enable_o[ring]        = ring_ctrl_q[ring][0];
      ring_halt_on_error_o[ring] = ring_ctrl_q[ring][1];
      ring_retry_o[ring]         = ring_ctrl_q[ring][2];
      ring_slot_mask_o[ring]     = ring_mask_q[ring][7:0];
      ring_set_mask_o[ring]      = ring_mask_q[ring][9:8];
    end
  end

  assign stop_o           = stop_q;
  assign clear_fatal_o    = clear_fatal_q;
  assign cpl_base_o       = {cpl_base_q, 4'd0};
  assign cpl_size_o       = cpl_size_q;
  assign cpl_cons_o       = cpl_cons_q;
  assign irq_o            = irq_q;
  assign progress_limit_o = watchdog_limit_q;

  // ASSERTIONS
  `OND_ASSERT_HANDSHAKE(BStable, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `OND_ASSERT_HANDSHAKE(RStable, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o})
  `OND_ASSERT(OneWriteInFlight, bvalid_q |-> !(aw_held_q && w_held_q))
  `OND_ASSERT_KNOWN(AwKnown, s_axil_awvalid_i && s_axil_awready_o, s_axil_awaddr_i)
  `OND_ASSERT_KNOWN(ArKnown, s_axil_arvalid_i && s_axil_arready_o, s_axil_araddr_i)

endmodule
