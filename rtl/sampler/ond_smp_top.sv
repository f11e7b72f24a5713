// Masked centered binomial sampler
module ond_smp_top
  import ond_smp_pkg::*;
#(
    // n = 2^(MinLogDim + CONFIG.LOG2N - 8); below 8 only for the formal proofs
    parameter int unsigned MinLogDim = MinLogN
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // AXI4-Lite subordinate
    input  logic [  LiteAddrWidth-1:0] s_axil_awaddr_i,
    input  logic                       s_axil_awvalid_i,
    output logic                       s_axil_awready_o,
    input  logic [  LiteDataWidth-1:0] s_axil_wdata_i,
    input  logic [LiteDataWidth/8-1:0] s_axil_wstrb_i,
    input  logic                       s_axil_wvalid_i,
    output logic                       s_axil_wready_o,
    output logic [                1:0] s_axil_bresp_o,
    output logic                       s_axil_bvalid_o,
    input  logic                       s_axil_bready_i,
    input  logic [  LiteAddrWidth-1:0] s_axil_araddr_i,
    input  logic                       s_axil_arvalid_i,
    output logic                       s_axil_arready_o,
    output logic [  LiteDataWidth-1:0] s_axil_rdata_o,
    output logic [                1:0] s_axil_rresp_o,
    output logic                       s_axil_rvalid_o,
    input  logic                       s_axil_rready_i,
    // hash stream in two Boolean shares
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic [      BeatWidth-1:0] in_share0_i,
    input  logic [      BeatWidth-1:0] in_share1_i,
    input  logic                       in_last_i,
    // coefficients in two arithmetic shares
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic [       OutWidth-1:0] out_share0_o,
    output logic [       OutWidth-1:0] out_share1_o,
    output logic                       out_last_o,
    output logic                       out_error_o,
    // fresh randomness
    input  logic                       entropy_valid_i,
    output logic                       entropy_ready_o,
    input  logic [   EntropyWidth-1:0] entropy_data_i,
    output logic                       irq_o
);

  `include "ond_assert.svh"

  localparam int unsigned BufferDepth = 2;
  localparam int unsigned FillWidth = $clog2(BufferDepth + 1);

  // REGISTERS
  smp_cfg_t   regs_cfg;
  logic       enable;
  logic       start;
  logic       abort;
  logic       busy;
  logic       ready_q;
  smp_event_t poly_event;

  ond_smp_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .cfg_o           (regs_cfg),
      .enable_o        (enable),
      .start_o         (start),
      .abort_o         (abort),
      .busy_i          (busy),
      .ready_i         (ready_q),
      .event_i         (poly_event),
      .irq_o           (irq_o)
  );

  // CONFIGURATION
  // Held from ENABLE accepted until the next start, because the registers
  // only promise cfg_o while ENABLE is set and a polynomial may finish after
  // ENABLE is cleared.
  smp_cfg_t cfg_q;
  logic     start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q   <= '0;
      start_q <= 1'b0;
    end else begin
      start_q <= start;
      if (start) begin
        cfg_q <= regs_cfg;
      end
    end
  end

  // RANDOMNESS
  logic                    idle_disabled_q;
  logic                    poly_start;
  logic                    stream_valid;
  logic                    stream_ready;
  logic  [StreamWidth-1:0] stream;
  logic  [   NumLanes-1:0] r_valid;
  logic  [   NumLanes-1:0] r_pop;
  coef_t [   NumLanes-1:0] r_value;
  logic                    fresh_valid;
  logic                    fresh_pop;
  logic  [  FreshBits-1:0] fresh;
  logic                    filled;

  // Registered, to keep the status logic off the randomness valid path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_disabled_q <= 1'b1;
    end else begin
      idle_disabled_q <= !enable && !busy && !start;
    end
  end

  ond_smp_prng u_prng (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (idle_disabled_q),
      .reseed_i       (start_q || poly_start),
      .entropy_valid_i(entropy_valid_i),
      .entropy_ready_o(entropy_ready_o),
      .entropy_data_i (entropy_data_i),
      .stream_valid_o (stream_valid),
      .stream_ready_i (stream_ready),
      .stream_o       (stream)
  );

  // The flush lasts into the cycle after the start, in which the held
  // configuration changes, so that no candidate is judged against the old q.
  ond_smp_uniform u_uniform (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (start || start_q || idle_disabled_q),
      .cfg_i         (cfg_q),
      .stream_valid_i(stream_valid),
      .stream_ready_o(stream_ready),
      .stream_i      (stream),
      .r_valid_o     (r_valid),
      .r_pop_i       (r_pop),
      .r_o           (r_value),
      .fresh_valid_o (fresh_valid),
      .fresh_pop_i   (fresh_pop),
      .fresh_o       (fresh),
      .filled_o      (filled)
  );

  // Seeded and filled since the last start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else if (start || !enable) begin
      ready_q <= 1'b0;
    end else if (filled && !start_q) begin
      ready_q <= 1'b1;
    end
  end

  // PIPELINE ENABLE
  // The whole pipeline advances in step. It waits while the output buffer is
  // full, judged from registered state only, and while a stage that draws
  // randomness holds a coefficient whose values are not there.
  smp_ctrl_t                unpack_ctrl;
  smp_group_t               group_s0;
  smp_group_t               group_s1;
  smp_ctrl_t                popcount_ctrl;
  logic       [SumBits-1:0] y_s0;
  logic       [SumBits-1:0] y_s1;
  smp_ctrl_t                b2a_ctrl;
  coef_t                    c_s0;
  coef_t                    c_s1;
  logic                     unpack_busy;
  logic                     fresh_needed;
  logic                     r_needed;
  logic                     buffer_full;
  logic                     advance;

  assign fresh_needed = unpack_ctrl.valid && !unpack_ctrl.zero;
  assign r_needed     = popcount_ctrl.valid && !popcount_ctrl.zero;
  assign advance      = !buffer_full && (!fresh_needed || fresh_valid) && (!r_needed || &r_valid);
  assign fresh_pop    = advance && fresh_needed;
  assign r_pop        = {NumLanes{advance && r_needed}};

  // DATAPATH
  // A packet starts only while its tag is free, so at most two polynomials
  // are open. At n of 256 and up a tag is always free by then; at the small
  // sizes of the formal proofs this can hold a start back.
  logic       start_allowed;
  logic [1:0] open_q;
  logic       start_tag_q;

  assign start_allowed = enable && ready_q && !open_q[start_tag_q];

  ond_smp_unpack #(
      .MinLogDim(MinLogDim)
  ) u_unpack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_q),
      .start_allowed_i(start_allowed),
      .abort_i        (abort),
      .in_valid_i     (in_valid_i),
      .in_ready_o     (in_ready_o),
      .in_share0_i    (in_share0_i),
      .in_share1_i    (in_share1_i),
      .in_last_i      (in_last_i),
      .advance_i      (advance),
      .ctrl_o         (unpack_ctrl),
      .group0_o       (group_s0),
      .group1_o       (group_s1),
      .poly_start_o   (poly_start),
      .busy_o         (unpack_busy)
  );

  ond_smp_popcount u_popcount (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .advance_i(advance),
      .flush_i  (abort),
      .ctrl_i   (unpack_ctrl),
      .ctrl_o   (popcount_ctrl),
      .group0_i (group_s0),
      .group1_i (group_s1),
      .fresh_i  (fresh),
      .y0_o     (y_s0),
      .y1_o     (y_s1)
  );

  ond_smp_b2a u_b2a (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .advance_i(advance),
      .flush_i  (abort),
      .cfg_i    (cfg_q),
      .ctrl_i   (popcount_ctrl),
      .ctrl_o   (b2a_ctrl),
      .y0_i     (y_s0),
      .y1_i     (y_s1),
      .r_i      (r_value),
      .c0_o     (c_s0),
      .c1_o     (c_s1)
  );

  // POLYNOMIALS IN FLIGHT
  // A polynomial is open from its first input beat until its beat with
  // out_last_o is taken. Tags alternate, so two open polynomials never share
  // one, and the oldest open tag is the one expected next at the output.
  logic      out_tag_q;
  logic      pop;
  logic      pop_last;
  smp_ctrl_t head_ctrl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= '0;
      start_tag_q <= 1'b0;
      out_tag_q   <= 1'b0;
    end else begin
      if (pop_last) begin
        open_q[head_ctrl.tag] <= 1'b0;
        out_tag_q             <= !out_tag_q;
      end
      if (poly_start) begin
        open_q[start_tag_q] <= 1'b1;
        start_tag_q         <= !start_tag_q;
      end
    end
  end

  // ABORT SEQUENCE
  // Every open polynomial gets one closing beat, oldest first, except one
  // whose beat n is the beat already offered.
  logic      [FillWidth-1:0] fill_q;
  logic      [          1:0] closing_q;  // closing beats still to send, by count
  logic                      closing_tag_q;
  logic                      head_kept;
  logic      [          1:0] open_after;
  logic                      oldest;
  logic                      close_push;
  smp_ctrl_t                 close_ctrl;

  always_comb begin
    open_after = open_q;
    oldest     = out_tag_q;
    if (pop_last) begin
      open_after[head_ctrl.tag] = 1'b0;
      oldest                    = !out_tag_q;
    end
    head_kept = (fill_q != '0) && !pop;
    if (head_kept && head_ctrl.last) begin
      open_after[head_ctrl.tag] = 1'b0;
      oldest                    = !oldest;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closing_q     <= '0;
      closing_tag_q <= 1'b0;
    end else if (abort) begin
      closing_q     <= 2'(open_after[0]) + 2'(open_after[1]);
      closing_tag_q <= open_after[oldest] ? oldest : !oldest;
    end else if (close_push) begin
      closing_q     <= closing_q - 1'b1;
      closing_tag_q <= !closing_tag_q;
    end
  end

  assign close_push = (closing_q != '0) && !buffer_full && !abort;

  always_comb begin
    close_ctrl       = '0;
    close_ctrl.valid = 1'b1;
    close_ctrl.tag   = closing_tag_q;
    close_ctrl.last  = 1'b1;
    close_ctrl.error = SmpErrAbort;
    close_ctrl.zero  = 1'b1;
  end

  // OUTPUT BUFFER
  // Two entries per share, head in entry 0. An entry that holds no beat is
  // zero.
  smp_ctrl_t [BufferDepth-1:0] out_ctrl_q;
  coef_t     [BufferDepth-1:0] out_s0_q;
  coef_t     [BufferDepth-1:0] out_s1_q;
  logic                        pipe_push;
  logic                        push;
  smp_ctrl_t                   push_ctrl;

  assign head_ctrl   = out_ctrl_q[0];
  assign buffer_full = (fill_q == FillWidth'(BufferDepth));
  assign pop         = out_valid_o && out_ready_i;
  assign pop_last    = pop && head_ctrl.last;
  assign pipe_push   = advance && b2a_ctrl.valid && !abort;
  assign push        = pipe_push || close_push;
  assign push_ctrl   = pipe_push ? b2a_ctrl : close_ctrl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_ctrl_q <= '0;
      fill_q     <= '0;
    end else if (abort) begin
      // The offered beat stays until it is taken, the one behind it is dropped.
      out_ctrl_q[1] <= '0;
      if (head_kept) begin
        fill_q <= FillWidth'(1);
      end else begin
        out_ctrl_q[0] <= '0;
        fill_q        <= '0;
      end
    end else begin
      if (pop) begin
        out_ctrl_q[0] <= out_ctrl_q[1];
        out_ctrl_q[1] <= '0;
      end
      if (push) begin
        if (fill_q == '0 || (fill_q == FillWidth'(1) && pop)) begin
          out_ctrl_q[0] <= push_ctrl;
        end else begin
          out_ctrl_q[1] <= push_ctrl;
        end
      end
      fill_q <= fill_q + FillWidth'(push) - FillWidth'(pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_s0_q <= '0;
      out_s1_q <= '0;
    end else if (abort) begin
      out_s0_q[1] <= '0;
      out_s1_q[1] <= '0;
      if (!head_kept) begin
        out_s0_q[0] <= '0;
        out_s1_q[0] <= '0;
      end
    end else begin
      if (pop) begin
        out_s0_q[0] <= out_s0_q[1];
        out_s1_q[0] <= out_s1_q[1];
        out_s0_q[1] <= '0;
        out_s1_q[1] <= '0;
      end
      if (push) begin
        if (fill_q == '0 || (fill_q == FillWidth'(1) && pop)) begin
          out_s0_q[0] <= pipe_push ? c_s0 : '0;
          out_s1_q[0] <= pipe_push ? c_s1 : '0;
        end else begin
          out_s0_q[1] <= pipe_push ? c_s0 : '0;
          out_s1_q[1] <= pipe_push ? c_s1 : '0;
        end
      end
    end
  end

  assign out_valid_o = head_ctrl.valid;
  assign out_share0_o = OutWidth'(out_s0_q[0]);
  assign out_share1_o = OutWidth'(out_s1_q[0]);
  assign out_last_o = head_ctrl.last;
  assign out_error_o = (head_ctrl.error != SmpErrNone);

  // STATUS
  assign busy = unpack_busy || (open_q != '0) || (closing_q != '0) || (fill_q != '0);

  always_comb begin
    poly_event           = '0;
    poly_event.poly_done = pop_last;
    poly_event.error     = pop_last ? head_ctrl.error : SmpErrNone;
  end

  // ASSERTIONS
  `OND_ASSERT_HANDSHAKE(OutBeatHeld, out_valid_o, out_ready_i, {out_share0_o, out_share1_o,
                                                                out_last_o, out_error_o})
  `OND_ASSERT(OutValidMatchesFill, out_valid_o == (fill_q != '0))
  `OND_ASSERT(OutSecondEntryMeansFirst, out_ctrl_q[1].valid |-> out_ctrl_q[0].valid)
  `OND_ASSERT(OutNoOverflow, !(push && buffer_full && !pop))
  `OND_ASSERT(OutZeroBeatZeroShares,
              out_valid_o && head_ctrl.zero |-> out_share0_o == '0 && out_share1_o == '0)
  `OND_ASSERT(OutEmptyEntriesZero, !out_ctrl_q[1].valid |-> out_s0_q[1] == '0 && out_s1_q[1] == '0)
  `OND_ASSERT(OutSharesInRange, out_valid_o |-> out_s0_q[0] < cfg_q.q && out_s1_q[0] < cfg_q.q)
  `OND_ASSERT(OutTagInOrder, out_valid_o |-> head_ctrl.tag == out_tag_q)
  `OND_ASSERT(ClosingOnlyWhenDrained, close_push |-> !b2a_ctrl.valid)
  `OND_ASSERT(StartTagFree, poly_start |-> !open_q[start_tag_q])
  `OND_ASSERT(FreshPopOnlyWhenHeld, fresh_pop |-> fresh_valid)
  `OND_ASSERT(MaskPopOnlyWhenHeld, r_pop != '0 |-> &r_valid)
  `OND_ASSERT(StartOnlyWhenReady, poly_start |-> enable && ready_q)
  `OND_ASSERT_KNOWN(OutControlKnown, 1'b1, {out_valid_o, in_ready_o, entropy_ready_o, irq_o})
  `OND_COVER(AbortWithTwoOpen, abort && open_q == 2'b11)
  `OND_COVER(AbortWithHeadHeld, abort && head_kept && !head_ctrl.last)
  `OND_COVER(BackToBackAtOutput, pop_last && out_ctrl_q[1].valid)

endmodule
