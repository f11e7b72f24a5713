// AXI4-Lite registers, operand windows and command check of the elliptic-curve engine
module ond_ec_regs
  import ond_ec_pkg::*;
#(
    localparam int unsigned StrbWidth = LiteDataWidth / 8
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
    output host_req_t                      host_req_o,
    input  logic                           host_ready_i,
    input  host_rsp_t                      host_rsp_i,
    output logic                           start_o,
    output command_t                       command_o,
    output logic                           abort_o,
    output logic                           clear_o,
    output logic                           retry_en_o,
    input  ec_status_t                     status_i,
    output logic                           irq_o
);

  `include "ond_assert.svh"

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // field positions
  localparam int unsigned CtrlStart = 0;
  localparam int unsigned CtrlAbort = 1;
  localparam int unsigned CtrlClear = 2;
  localparam int unsigned CtrlRetryEn = 3;
  localparam int unsigned CommandCurveLow = 0;
  localparam int unsigned CommandOpLow = 8;
  localparam int unsigned FieldWidth = 4;
  localparam int unsigned StatusBusy = 0;
  localparam int unsigned StatusDone = 1;
  localparam int unsigned StatusSuccess = 2;
  localparam int unsigned StatusErrorLow = 4;
  localparam int unsigned StatusAttemptLow = 8;
  localparam int unsigned StatusReady = 12;
  localparam int unsigned CauseSeenLow = 16;
  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqError = 1;
  localparam int unsigned IrqBits = 2;

  // window decode
  localparam int unsigned SlotLow = 6;
  localparam int unsigned SlotWidth = LiteAddrWidth - SlotLow;
  localparam int unsigned WordIndexWidth = 4;
  localparam logic [SlotWidth-1:0] FirstSlot = SlotWidth'(AddrWindowBase >> SlotLow);
  localparam logic [SlotWidth-1:0] LastSlot = FirstSlot + SlotWidth'(NumHostElements - 1);

  typedef logic [LiteAddrWidth-1:0] lite_addr_t;
  typedef logic [LiteDataWidth-1:0] lite_data_t;

  logic                        alive_q;

  // CHANNEL HOLDING
  logic                        aw_held_q;
  lite_addr_t                  aw_addr_q;
  logic                        w_held_q;
  lite_data_t                  w_data_q;
  logic       [ StrbWidth-1:0] w_strb_q;
  logic                        b_valid_q;
  logic       [           1:0] b_resp_q;
  logic                        ar_held_q;
  lite_addr_t                  ar_addr_q;
  logic                        r_valid_q;
  lite_data_t                  r_data_q;
  logic       [           1:0] r_resp_q;

  // REGISTERS
  logic                        retry_en_q;
  logic       [FieldWidth-1:0] curve_field_q;
  logic       [FieldWidth-1:0] op_field_q;
  command_t                    command_q;
  logic                        pending_q;  // START or CLEAR taken, checker not yet busy
  logic                        clearing_q;  // the running job is a CLEAR
  logic                        refusing_q;  // that CLEAR follows a reserved command
  logic                        done_q;
  logic                        success_q;
  ec_error_e                   error_q;
  logic                        result_ok_q;  // last operation succeeded
  logic                        cause_hidden_q;  // FAULT_CAUSE of an older operation
  logic                        attempt_hidden_q;  // START ended as BAD_COMMAND
  lite_data_t                  op_count_q;
  lite_data_t                  fault_count_q;
  logic       [   IrqBits-1:0] irq_status_q;
  logic       [   IrqBits-1:0] irq_enable_q;
  logic                        start_q;
  logic                        abort_q;
  logic                        clear_q;

  // HOST ACCESS
  host_req_t                   host_req_q;
  logic                        host_wait_q;
  logic                        host_for_write_q;
  logic                        host_active;

  assign host_active = host_req_q.valid || host_wait_q;

  // STATE SEEN BY ACCESSES
  // The checker is idle in the cycle an operation ends, but DONE is set only
  // at the end of that cycle. BUSY is held through it, so that no STATUS read
  // falls between the two.
  logic running;  // START or CLEAR taken, checker not yet idle
  logic refused;  // reserved command ends after its clearing
  logic ending;
  logic busy;
  logic ready;

  assign running = pending_q || status_i.busy;
  assign refused = refusing_q && !running;
  assign ending  = status_i.end_valid || refused;
  assign busy    = running || ending;
  assign ready   = status_i.ready && !busy;

  // WRITE DECODE
  logic                      write_ctrl;
  logic                      write_command;
  logic                      write_irq_status;
  logic                      write_irq_enable;
  logic                      write_known_reg;
  logic                      write_window;
  logic [     SlotWidth-1:0] write_slot;
  logic [WordIndexWidth-1:0] write_word;
  logic [               2:0] write_elem;
  logic                      start_bit;
  logic                      abort_bit;
  logic                      clear_bit;
  logic                      kick;
  logic                      command_valid;
  logic                      write_wait;
  logic                      write_go;
  logic                      write_refused;
  logic                      write_to_host;

  assign write_ctrl = (aw_addr_q == AddrCtrl);
  assign write_command = (aw_addr_q == AddrCommand);
  assign write_irq_status = (aw_addr_q == AddrIrqStatus);
  assign write_irq_enable = (aw_addr_q == AddrIrqEnable);
  assign write_known_reg  = write_ctrl || write_command || write_irq_status || write_irq_enable ||
                            aw_addr_q == AddrId || aw_addr_q == AddrStatus ||
                            aw_addr_q == AddrFaultCause || aw_addr_q == AddrOpCount ||
                            aw_addr_q == AddrFaultCount;
  assign write_slot = aw_addr_q[LiteAddrWidth-1:SlotLow];
  assign write_word = aw_addr_q[SlotLow-1:2];
  assign write_elem = 3'(write_slot - FirstSlot);
  assign write_window     = write_slot >= FirstSlot && write_slot <= LastSlot &&
                            write_word < WordIndexWidth'(MaxWords);

  assign start_bit = w_strb_q[0] && w_data_q[CtrlStart];
  assign abort_bit = w_strb_q[0] && w_data_q[CtrlAbort];
  assign clear_bit = w_strb_q[0] && w_data_q[CtrlClear];
  assign kick = start_bit || clear_bit;

  assign command_valid = curve_field_q <= FieldWidth'(CurveX25519) &&
                         op_field_q <= FieldWidth'(OpEcdh);

  // A START or CLEAR that comes before the register file has been cleared
  // after reset is held, not refused, so the first access after reset is
  // served. A CTRL write in the cycle an operation ends is held as well, and
  // is then taken as while idle rather than refused by the BUSY still shown.
  assign write_wait = write_ctrl && ((kick && !busy && !status_i.ready) || ending);
  assign write_go = aw_held_q && w_held_q && !b_valid_q && !host_active && !write_wait;

  always_comb begin
    write_refused = 1'b0;
    write_to_host = 1'b0;
    if (write_ctrl) begin
      write_refused = kick && (busy || (start_bit && clear_bit));
    end else if (write_command) begin
      write_refused = busy;
    end else if (write_window) begin
      if (write_elem >= 3'(ElemResultX) || !ready) begin
        write_refused = 1'b1;
      end else begin
        write_to_host = 1'b1;
      end
    end else if (!write_known_reg) begin
      write_refused = 1'b1;
    end
  end

  // READ DECODE
  logic                            read_window;
  logic       [     SlotWidth-1:0] read_slot;
  logic       [WordIndexWidth-1:0] read_word;
  logic       [               2:0] read_elem;
  logic                            read_from_host;
  logic                            read_known_reg;
  logic                            read_go_local;
  logic                            read_go_host;
  lite_data_t                      read_data;

  assign read_slot = ar_addr_q[LiteAddrWidth-1:SlotLow];
  assign read_word = ar_addr_q[SlotLow-1:2];
  assign read_elem = 3'(read_slot - FirstSlot);
  assign read_window = read_slot >= FirstSlot && read_slot <= LastSlot &&
                       read_word < WordIndexWidth'(MaxWords);

  // SCALAR is write-only, and the results show only after a success.
  assign read_from_host = read_window && ready && read_elem != 3'(ElemScalar) &&
                          (read_elem < 3'(ElemResultX) || result_ok_q);

  assign read_go_local = ar_held_q && !r_valid_q && !read_from_host;
  assign read_go_host = ar_held_q && !r_valid_q && read_from_host && !host_active && !write_go;

  always_comb begin
    read_data      = '0;
    read_known_reg = 1'b1;
    unique case (ar_addr_q)
      AddrId:         read_data = EcId;
      AddrCtrl:       read_data[CtrlRetryEn] = retry_en_q;
      AddrCommand: begin
        read_data[CommandCurveLow+:FieldWidth] = curve_field_q;
        read_data[CommandOpLow+:FieldWidth]    = op_field_q;
      end
      AddrStatus: begin
        read_data[StatusBusy]                 = busy;
        read_data[StatusDone]                 = done_q;
        read_data[StatusSuccess]              = success_q;
        read_data[StatusErrorLow+:FieldWidth] = error_q;
        read_data[StatusAttemptLow+:2]        = attempt_hidden_q ? 2'd0 : status_i.attempt;
        read_data[StatusReady]                = ready;
      end
      AddrFaultCause: begin
        if (!cause_hidden_q) begin
          read_data[FieldWidth-1:0]          = status_i.first_cause;
          read_data[CauseSeenLow+:NumCauses] = status_i.seen;
        end
      end
      AddrOpCount:    read_data = op_count_q;
      AddrFaultCount: read_data = fault_count_q;
      AddrIrqStatus:  read_data[IrqBits-1:0] = irq_status_q;
      AddrIrqEnable:  read_data[IrqBits-1:0] = irq_enable_q;
      default:        read_known_reg = 1'b0;
    endcase
  end

  // ACCESS HANDLING
  logic end_error;
  logic bad_command;
  logic start_taken;

  assign end_error   = status_i.end_valid && (status_i.error != ErrNone);
  assign start_taken = write_go && write_ctrl && !write_refused && start_bit;
  assign bad_command = start_taken && !command_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q          <= 1'b0;
      aw_held_q        <= 1'b0;
      aw_addr_q        <= '0;
      w_held_q         <= 1'b0;
      w_data_q         <= '0;
      w_strb_q         <= '0;
      b_valid_q        <= 1'b0;
      b_resp_q         <= RespOkay;
      ar_held_q        <= 1'b0;
      ar_addr_q        <= '0;
      r_valid_q        <= 1'b0;
      r_data_q         <= '0;
      r_resp_q         <= RespOkay;
      host_req_q       <= '0;
      host_wait_q      <= 1'b0;
      host_for_write_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;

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
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= {s_axil_araddr_i[LiteAddrWidth-1:2], 2'b00};
      end
      if (s_axil_bvalid_o && s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end
      if (s_axil_rvalid_o && s_axil_rready_i) begin
        r_valid_q <= 1'b0;
      end

      // writes answered here
      if (write_go && !write_to_host) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        b_valid_q <= 1'b1;
        b_resp_q  <= write_refused ? RespSlvErr : RespOkay;
      end

      // reads answered here
      if (read_go_local) begin
        ar_held_q <= 1'b0;
        r_valid_q <= 1'b1;
        r_data_q  <= read_data;
        r_resp_q  <= (read_known_reg || read_window) ? RespOkay : RespSlvErr;
      end

      // window accesses through the register file
      if (write_go && write_to_host) begin
        host_req_q.valid <= 1'b1;
        host_req_q.write <= 1'b1;
        host_req_q.elem  <= write_elem;
        host_req_q.word  <= write_word;
        host_req_q.wdata <= w_data_q;
        host_req_q.wstrb <= w_strb_q;
        host_for_write_q <= 1'b1;
      end else if (read_go_host) begin
        host_req_q.valid <= 1'b1;
        host_req_q.write <= 1'b0;
        host_req_q.elem  <= read_elem;
        host_req_q.word  <= read_word;
        host_req_q.wdata <= '0;
        host_req_q.wstrb <= '0;
        host_for_write_q <= 1'b0;
      end else if (host_req_q.valid && host_ready_i) begin
        host_req_q.valid <= 1'b0;
        host_wait_q      <= 1'b1;
      end

      if (host_rsp_i.valid && host_wait_q) begin
        host_wait_q <= 1'b0;
        if (host_for_write_q) begin
          aw_held_q <= 1'b0;
          w_held_q  <= 1'b0;
          b_valid_q <= 1'b1;
          b_resp_q  <= host_rsp_i.error ? RespSlvErr : RespOkay;
        end else begin
          ar_held_q <= 1'b0;
          r_valid_q <= 1'b1;
          r_data_q  <= host_rsp_i.error ? '0 : host_rsp_i.rdata;
          r_resp_q  <= host_rsp_i.error ? RespSlvErr : RespOkay;
        end
      end
    end
  end

  // CONTROL AND STATUS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_en_q       <= 1'b0;
      curve_field_q    <= '0;
      op_field_q       <= '0;
      command_q        <= '{curve: CurveP256, op: OpKeygen};
      pending_q        <= 1'b0;
      clearing_q       <= 1'b0;
      refusing_q       <= 1'b0;
      done_q           <= 1'b0;
      success_q        <= 1'b0;
      error_q          <= ErrNone;
      result_ok_q      <= 1'b0;
      cause_hidden_q   <= 1'b0;
      attempt_hidden_q <= 1'b0;
      op_count_q       <= '0;
      fault_count_q    <= '0;
      irq_status_q     <= '0;
      irq_enable_q     <= '0;
      start_q          <= 1'b0;
      abort_q          <= 1'b0;
      clear_q          <= 1'b0;
    end else begin
      start_q <= 1'b0;
      abort_q <= 1'b0;
      clear_q <= 1'b0;

      if (status_i.busy) begin
        pending_q <= 1'b0;
      end

      // end of an operation
      if (status_i.end_valid) begin
        done_q      <= 1'b1;
        success_q   <= (status_i.error == ErrNone);
        error_q     <= status_i.error;
        result_ok_q <= (status_i.error == ErrNone);
        op_count_q  <= op_count_q + 1'b1;
      end
      if (status_i.fault_event) begin
        fault_count_q <= fault_count_q + 1'b1;
      end
      if (refused) begin
        done_q     <= 1'b1;
        error_q    <= ErrBadCommand;
        op_count_q <= op_count_q + 1'b1;
        refusing_q <= 1'b0;
      end

      // register writes
      if (write_go && !write_refused) begin
        if (write_ctrl) begin
          if (w_strb_q[0]) begin
            retry_en_q <= w_data_q[CtrlRetryEn];
          end
          if (abort_bit && busy && !clearing_q) begin
            abort_q <= 1'b1;
          end
          if (kick) begin
            done_q         <= 1'b0;
            success_q      <= 1'b0;
            error_q        <= ErrNone;
            result_ok_q    <= 1'b0;
            cause_hidden_q <= 1'b1;
          end
          if (clear_bit) begin
            clear_q    <= 1'b1;
            pending_q  <= 1'b1;
            clearing_q <= 1'b1;
          end
          if (start_bit && command_valid) begin
            start_q          <= 1'b1;
            pending_q        <= 1'b1;
            clearing_q       <= 1'b0;
            cause_hidden_q   <= 1'b0;
            attempt_hidden_q <= 1'b0;
            command_q        <= '{curve: curve_e'(curve_field_q[1:0]), op: ec_op_e'(op_field_q[0])};
          end
          // A reserved command runs nothing, but the scalar and operands are
          // cleared as after any other outcome, so it ends after a CLEAR.
          if (bad_command) begin
            clear_q          <= 1'b1;
            pending_q        <= 1'b1;
            clearing_q       <= 1'b1;
            refusing_q       <= 1'b1;
            attempt_hidden_q <= 1'b1;
          end
        end
        if (write_command) begin
          if (w_strb_q[CommandCurveLow/8]) begin
            curve_field_q <= w_data_q[CommandCurveLow+:FieldWidth];
          end
          if (w_strb_q[CommandOpLow/8]) begin
            op_field_q <= w_data_q[CommandOpLow+:FieldWidth];
          end
        end
        if (write_irq_status && w_strb_q[0]) begin
          irq_status_q <= irq_status_q & ~w_data_q[IrqBits-1:0];
        end
        if (write_irq_enable && w_strb_q[0]) begin
          irq_enable_q <= w_data_q[IrqBits-1:0];
        end
      end

      // A new event wins over a clear of IRQ_STATUS in the same cycle.
      if (status_i.end_valid && !end_error) begin
        irq_status_q[IrqDone] <= 1'b1;
      end
      if (end_error || refused) begin
        irq_status_q[IrqError] <= 1'b1;
      end
    end
  end

  // OUTPUTS
  assign s_axil_awready_o = alive_q && !aw_held_q && !b_valid_q;
  assign s_axil_wready_o  = alive_q && !w_held_q && !b_valid_q;
  assign s_axil_bvalid_o  = b_valid_q;
  assign s_axil_bresp_o   = b_resp_q;
  assign s_axil_arready_o = alive_q && !ar_held_q && !r_valid_q;
  assign s_axil_rvalid_o  = r_valid_q;
  assign s_axil_rdata_o   = r_data_q;
  assign s_axil_rresp_o   = r_resp_q;

  assign host_req_o       = host_req_q;
  assign start_o          = start_q;
  assign command_o        = command_q;
  assign abort_o          = abort_q;
  assign clear_o          = clear_q;
  assign retry_en_o       = retry_en_q;
  assign irq_o            = |(irq_status_q & irq_enable_q);

  // ASSERTIONS
  `OND_ASSERT_HANDSHAKE(RegsWriteAddress, s_axil_awvalid_i, s_axil_awready_o, s_axil_awaddr_i)
  `OND_ASSERT_HANDSHAKE(RegsWriteData, s_axil_wvalid_i, s_axil_wready_o, {s_axil_wdata_i,
                                                                          s_axil_wstrb_i})
  `OND_ASSERT_HANDSHAKE(RegsWriteResponse, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `OND_ASSERT_HANDSHAKE(RegsReadAddress, s_axil_arvalid_i, s_axil_arready_o, s_axil_araddr_i)
  `OND_ASSERT_HANDSHAKE(RegsReadResponse, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o,
                                                                             s_axil_rresp_o})
  `OND_ASSERT_HANDSHAKE(RegsHostRequest, host_req_o.valid, host_ready_i, host_req_o)
  `OND_ASSERT(RegsHostResponseExpected, host_rsp_i.valid |-> host_wait_q)
  `OND_ASSERT(RegsHostOnlyWhenIdle, host_active |-> !status_i.busy && !pending_q)
  `OND_ASSERT(RegsStartWhenIdle, start_o || clear_o |-> $past(!busy))
  `OND_ASSERT(RegsOneKick, !(start_o && clear_o))
  `OND_ASSERT(RegsCommandValid,
              start_o |-> command_o.curve inside {CurveP256, CurveP384, CurveX25519})
  `OND_ASSERT(RegsCommandHeld, busy && !start_o |-> $stable(command_o))
  // A CLEAR alone ends with DONE clear
  `OND_ASSERT(RegsBusyFallsWithDone, $fell(busy) |-> done_q || $past(clearing_q && !refusing_q))
  `OND_ASSERT_KNOWN(RegsOutputsKnown, 1'b1, {s_axil_awready_o, s_axil_wready_o, s_axil_bvalid_o,
                                             s_axil_arready_o, s_axil_rvalid_o, host_req_o.valid,
                                             start_o, abort_o, clear_o, irq_o})
  `OND_ASSERT_KNOWN(RegsWriteAddressKnown, s_axil_awvalid_i, s_axil_awaddr_i)
  `OND_ASSERT_KNOWN(RegsReadAddressKnown, s_axil_arvalid_i, s_axil_araddr_i)
  `OND_COVER(RegsBadCommand, bad_command)
  `OND_COVER(RegsStartHeldForClearing, write_wait && !status_i.end_valid)
  `OND_COVER(RegsHostWriteRefusedByError, host_rsp_i.valid && host_rsp_i.error && host_for_write_q)

endmodule
