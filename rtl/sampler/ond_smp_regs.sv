// AXI4-Lite registers and configuration check of the masked sampler
module ond_smp_regs
  import ond_smp_pkg::*;
#(
    localparam int unsigned StrbWidth = LiteDataWidth / 8,
    localparam int unsigned ProductWidth = CoefWidth + 3,  // 7q below 2^34
    localparam int unsigned IrqBits = 2
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic       [LiteAddrWidth-1:0] s_axil_awaddr_i,
    input  logic                           s_axil_awvalid_i,
    output logic                           s_axil_awready_o,
    input  logic       [LiteDataWidth-1:0] s_axil_wdata_i,
    input  logic       [    StrbWidth-1:0] s_axil_wstrb_i,
    input  logic                           s_axil_wvalid_i,
    output logic                           s_axil_wready_o,
    output logic       [              1:0] s_axil_bresp_o,
    output logic                           s_axil_bvalid_o,
    input  logic                           s_axil_bready_i,
    input  logic       [LiteAddrWidth-1:0] s_axil_araddr_i,
    input  logic                           s_axil_arvalid_i,
    output logic                           s_axil_arready_o,
    output logic       [LiteDataWidth-1:0] s_axil_rdata_o,
    output logic       [              1:0] s_axil_rresp_o,
    output logic                           s_axil_rvalid_o,
    input  logic                           s_axil_rready_i,
    output smp_cfg_t                       cfg_o,
    output logic                           enable_o,
    output logic                           start_o,
    output logic                           abort_o,
    input  logic                           busy_i,
    input  logic                           ready_i,
    input  smp_event_t                     event_i,
    output logic                           irq_o
);

  `include "ond_assert.svh"

  typedef enum logic [2:0] {
    CheckIdle,
    CheckRange,
    CheckMultiple,
    CheckCompare,
    CheckDone
  } check_state_e;

  typedef logic [ProductWidth-1:0] product_t;

  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqError = 1;

  // field positions
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlAbort = 1;
  localparam int unsigned StatusBusy = 0;
  localparam int unsigned StatusReady = 1;
  localparam int unsigned StatusErrorLow = 4;

  logic                             alive_q;

  // WRITE CHANNEL HOLDING
  logic                             aw_held_q;
  logic         [LiteAddrWidth-1:0] aw_addr_q;
  logic                             w_held_q;
  logic         [LiteDataWidth-1:0] w_data_q;
  logic         [    StrbWidth-1:0] w_strb_q;
  logic                             b_valid_q;
  smp_resp_e                        b_resp_q;

  // REGISTERS
  logic                             enable_q;
  logic         [              1:0] eta_q;
  logic         [              3:0] log2n_q;
  logic         [LiteDataWidth-1:0] modulus_q;
  smp_error_e                       last_error_q;
  logic         [LiteDataWidth-1:0] poly_count_q;
  logic         [LiteDataWidth-1:0] error_count_q;
  logic         [      IrqBits-1:0] irq_status_q;
  logic         [      IrqBits-1:0] irq_enable_q;
  logic                             start_q;
  logic                             abort_q;

  // CONFIGURATION CHECK
  check_state_e                     check_q;
  logic                             range_ok_q;
  logic         [              4:0] k_q;
  logic         [              2:0] m_q;
  product_t                         times5_q;
  product_t                         times6_q;
  product_t                         times7_q;
  product_t                         power_q;

  logic                             write_go;
  logic         [LiteDataWidth-1:0] write_mask;
  logic         [LiteDataWidth-1:0] write_merge_modulus;
  logic                             ctrl_enable_bit;
  logic                             ctrl_abort_bit;
  logic                             config_locked;
  logic                             check_start;
  logic                             check_done;
  logic                             config_error;
  logic                             range_ok;
  logic         [              4:0] bit_length;
  logic                             event_error;

  assign write_go = aw_held_q && w_held_q && !b_valid_q && (check_q == CheckIdle);

  for (genvar byte_index = 0; byte_index < StrbWidth; byte_index++) begin : gen_mask
    assign write_mask[byte_index*8+:8] = {8{w_strb_q[byte_index]}};
  end

  assign write_merge_modulus = (w_data_q & write_mask) | (modulus_q & ~write_mask);

  assign ctrl_enable_bit = w_strb_q[0] && w_data_q[CtrlEnable];
  assign ctrl_abort_bit = w_strb_q[0] && w_data_q[CtrlAbort];
  assign config_locked = enable_q || busy_i;
  assign check_start = write_go && (smp_reg_e'(aw_addr_q) == RegCtrl) && ctrl_enable_bit &&
                       !ctrl_abort_bit && !enable_q && !busy_i;
  assign check_done = (check_q == CheckDone);
  assign config_error = check_done && !range_ok_q;
  assign event_error = event_i.poly_done && (event_i.error != SmpErrNone);

  // Range of the configuration and the bit length of q
  always_comb begin
    range_ok = (eta_q == 2'd2 || eta_q == 2'd3) &&
               (log2n_q >= 4'(MinLogN)) && (log2n_q <= 4'(MaxLogN)) &&
               modulus_q[0] && !modulus_q[LiteDataWidth-1] &&
               (modulus_q >= LiteDataWidth'(MinModulus));
    bit_length = '0;
    for (int position = 0; position < CoefWidth; position++) begin
      if (modulus_q[position]) begin
        bit_length = 5'(position + 1);
      end
    end
  end

  // m = floor(2^(k+2) / q) lies in 4 to 7 for every q in range, so three
  // registered multiples of q compared with 2^(k+2) give it without a divide.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q    <= CheckIdle;
      range_ok_q <= 1'b0;
      k_q        <= '0;
      m_q        <= 3'd4;
      times5_q   <= '0;
      times6_q   <= '0;
      times7_q   <= '0;
      power_q    <= '0;
    end else begin
      unique case (check_q)
        CheckIdle: begin
          if (check_start) begin
            check_q <= CheckRange;
          end
        end
        CheckRange: begin
          range_ok_q <= range_ok;
          k_q        <= bit_length;
          check_q    <= CheckMultiple;
        end
        CheckMultiple: begin
          times5_q <= (product_t'(modulus_q[CoefWidth-1:0]) << 2) +
                      product_t'(modulus_q[CoefWidth-1:0]);
          times6_q <= (product_t'(modulus_q[CoefWidth-1:0]) << 2) +
                      (product_t'(modulus_q[CoefWidth-1:0]) << 1);
          times7_q <= (product_t'(modulus_q[CoefWidth-1:0]) << 3) -
                      product_t'(modulus_q[CoefWidth-1:0]);
          power_q <= product_t'(1) << (6'(k_q) + 6'd2);
          check_q <= CheckCompare;
        end
        CheckCompare: begin
          if (times7_q <= power_q) begin
            m_q <= 3'd7;
          end else if (times6_q <= power_q) begin
            m_q <= 3'd6;
          end else if (times5_q <= power_q) begin
            m_q <= 3'd5;
          end else begin
            m_q <= 3'd4;
          end
          check_q <= CheckDone;
        end
        CheckDone: begin
          check_q <= CheckIdle;
        end
        default: begin
          check_q <= CheckIdle;
        end
      endcase
    end
  end

  // WRITE PATH
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q       <= 1'b0;
      aw_held_q     <= 1'b0;
      aw_addr_q     <= '0;
      w_held_q      <= 1'b0;
      w_data_q      <= '0;
      w_strb_q      <= '0;
      b_valid_q     <= 1'b0;
      b_resp_q      <= AxiRespOkay;
      enable_q      <= 1'b0;
      eta_q         <= 2'd2;
      log2n_q       <= 4'(MinLogN);
      modulus_q     <= 32'h0000_0D01;
      last_error_q  <= SmpErrNone;
      poly_count_q  <= '0;
      error_count_q <= '0;
      irq_status_q  <= '0;
      irq_enable_q  <= '0;
      start_q       <= 1'b0;
      abort_q       <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      start_q <= 1'b0;
      abort_q <= 1'b0;

      // channel capture
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= {s_axil_awaddr_i[LiteAddrWidth-1:2], 2'b00};
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end
      if (s_axil_bvalid_o && s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end

      // events from the datapath
      if (event_i.poly_done) begin
        poly_count_q <= poly_count_q + 1'b1;
        irq_status_q[IrqDone] <= 1'b1;
      end
      if (event_error || config_error) begin
        error_count_q <= error_count_q + LiteDataWidth'(event_error) + LiteDataWidth'(config_error);
        irq_status_q[IrqError] <= 1'b1;
        last_error_q <= config_error ? SmpErrConfig : event_i.error;
      end

      // register write, except an ENABLE that waits for its check
      if (write_go && !check_start) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        b_valid_q <= 1'b1;
        b_resp_q  <= AxiRespOkay;
        unique case (smp_reg_e'(aw_addr_q))
          RegCtrl: begin
            if (ctrl_abort_bit) begin
              enable_q <= 1'b0;
              abort_q  <= 1'b1;
            end else if (w_strb_q[0] && !w_data_q[CtrlEnable]) begin
              enable_q <= 1'b0;
            end else if (ctrl_enable_bit && !enable_q && busy_i) begin
              b_resp_q <= AxiRespSlvErr;
            end
          end
          RegConfig: begin
            if (config_locked) begin
              b_resp_q <= AxiRespSlvErr;
            end else begin
              if (w_strb_q[0]) begin
                eta_q <= w_data_q[1:0];
              end
              if (w_strb_q[1]) begin
                log2n_q <= w_data_q[11:8];
              end
            end
          end
          RegModulus: begin
            if (config_locked) begin
              b_resp_q <= AxiRespSlvErr;
            end else begin
              modulus_q <= write_merge_modulus;
            end
          end
          RegIrqStatus: begin
            for (int bit_index = 0; bit_index < IrqBits; bit_index++) begin
              if (w_strb_q[0] && w_data_q[bit_index]) begin
                irq_status_q[bit_index] <= 1'b0;
              end
            end
            // a new event in the same cycle wins over the clear
            if (event_i.poly_done) begin
              irq_status_q[IrqDone] <= 1'b1;
            end
            if (event_error) begin
              irq_status_q[IrqError] <= 1'b1;
            end
          end
          RegIrqEnable: begin
            if (w_strb_q[0]) begin
              irq_enable_q <= w_data_q[IrqBits-1:0];
            end
          end
          default: begin
          end
        endcase
      end

      // end of the ENABLE check
      if (check_done) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        b_valid_q <= 1'b1;
        b_resp_q  <= AxiRespOkay;
        if (range_ok_q) begin
          enable_q     <= 1'b1;
          start_q      <= 1'b1;
          last_error_q <= SmpErrNone;
        end
      end
    end
  end

  assign s_axil_awready_o = alive_q && !aw_held_q;
  assign s_axil_wready_o  = alive_q && !w_held_q;
  assign s_axil_bvalid_o  = b_valid_q;
  assign s_axil_bresp_o   = b_resp_q;

  // READ PATH
  logic                     r_valid_q;
  logic [LiteDataWidth-1:0] r_data_q;
  logic [LiteDataWidth-1:0] read_data;

  always_comb begin
    read_data = '0;
    unique case (smp_reg_e'({
      s_axil_araddr_i[LiteAddrWidth-1:2], 2'b00
    }))
      RegId:         read_data = SamplerId;
      RegCtrl:       read_data[CtrlEnable] = enable_q;
      RegConfig:     read_data = {20'd0, log2n_q, 6'd0, eta_q};
      RegModulus:    read_data = modulus_q;
      RegStatus: begin
        read_data[StatusBusy] = busy_i;
        read_data[StatusReady] = enable_q && ready_i;
        read_data[StatusErrorLow+:3] = last_error_q;
      end
      RegPolyCount:  read_data = poly_count_q;
      RegErrorCount: read_data = error_count_q;
      RegIrqStatus:  read_data[IrqBits-1:0] = irq_status_q;
      RegIrqEnable:  read_data[IrqBits-1:0] = irq_enable_q;
      default:       read_data = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
    end else begin
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        r_valid_q <= 1'b1;
        r_data_q  <= read_data;
      end else if (s_axil_rready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  assign s_axil_arready_o = alive_q && !r_valid_q;
  assign s_axil_rvalid_o  = r_valid_q;
  assign s_axil_rdata_o   = r_data_q;
  assign s_axil_rresp_o   = AxiRespOkay;

  // OUTPUTS
  always_comb begin
    cfg_o       = '0;
    cfg_o.eta3  = (eta_q == 2'd3);
    cfg_o.log_n = 2'(log2n_q - 4'(MinLogN));
    cfg_o.q     = modulus_q[CoefWidth-1:0];
    cfg_o.k     = k_q;
    cfg_o.m     = m_q;
  end

  assign enable_o = enable_q;
  assign start_o  = start_q;
  assign abort_o  = abort_q;
  assign irq_o    = |(irq_status_q & irq_enable_q);

  // ASSERTIONS
  `OND_ASSERT_HANDSHAKE(RegsWriteResponse, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `OND_ASSERT_HANDSHAKE(RegsReadResponse, s_axil_rvalid_o, s_axil_rready_i, s_axil_rdata_o)
  `OND_ASSERT(RegsStartWithEnable, start_o |-> enable_o)
  `OND_ASSERT(RegsMultipleInRange, start_o |-> (cfg_o.m >= 3'd4))
  `OND_ASSERT(RegsKMatchesModulus, start_o |-> (cfg_o.q >> cfg_o.k) == '0 && cfg_o.q[cfg_o.k-5'd1])
  `OND_ASSERT(RegsNoStartAndAbort, !(start_o && abort_o))
  `OND_ASSERT(RegsConfigStableWhileEnabled, enable_o && !start_o |-> $stable(cfg_o))
  `OND_ASSERT_KNOWN(RegsIrqKnown, 1'b1, irq_o)
  `OND_ASSERT_KNOWN(RegsAwKnown, s_axil_awvalid_i && s_axil_awready_o, s_axil_awaddr_i)
  `OND_ASSERT_KNOWN(RegsArKnown, s_axil_arvalid_i && s_axil_arready_o, s_axil_araddr_i)
  `OND_ASSERT_KNOWN(RegsWKnown, s_axil_wvalid_i && s_axil_wready_o, s_axil_wstrb_i)
  `OND_COVER(RegsConfigRefused, config_error)
  `OND_COVER(
      RegsLockedWrite,
      write_go && config_locked && (smp_reg_e'(aw_addr_q) == RegConfig || smp_reg_e'(aw_addr_q) == RegModulus))

endmodule
