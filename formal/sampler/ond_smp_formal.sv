// Proof harness of the sampler top at a reduced ring dimension
module ond_smp_formal
  import ond_smp_pkg::*;
#(
    parameter  int unsigned MinLogDim = 2,
    localparam int unsigned IndexBits = MinLogDim + 3
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [  LiteAddrWidth-1:0] s_axil_awaddr_i,
    input logic                       s_axil_awvalid_i,
    input logic [  LiteDataWidth-1:0] s_axil_wdata_i,
    input logic [LiteDataWidth/8-1:0] s_axil_wstrb_i,
    input logic                       s_axil_wvalid_i,
    input logic                       s_axil_bready_i,
    input logic [  LiteAddrWidth-1:0] s_axil_araddr_i,
    input logic                       s_axil_arvalid_i,
    input logic                       s_axil_rready_i,
    input logic                       in_valid_i,
    input logic [      BeatWidth-1:0] in_share0_i,
    input logic [      BeatWidth-1:0] in_share1_i,
    input logic                       in_last_i,
    input logic                       out_ready_i,
    input logic                       entropy_valid_i,
    input logic [   EntropyWidth-1:0] entropy_data_i,
    input logic [      IndexBits-1:0] select_i
);

  logic                     s_axil_awready;
  logic                     s_axil_wready;
  logic [              1:0] s_axil_bresp;
  logic                     s_axil_bvalid;
  logic                     s_axil_arready;
  logic [LiteDataWidth-1:0] s_axil_rdata;
  logic [              1:0] s_axil_rresp;
  logic                     s_axil_rvalid;
  logic                     in_ready;
  logic                     out_valid;
  logic [     OutWidth-1:0] out_share0;
  logic [     OutWidth-1:0] out_share1;
  logic                     out_last;
  logic                     out_error;
  logic                     entropy_ready;
  logic                     irq;

  ond_smp_top #(
      .MinLogDim(MinLogDim)
  ) u_top (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready),
      .s_axil_bresp_o  (s_axil_bresp),
      .s_axil_bvalid_o (s_axil_bvalid),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready),
      .s_axil_rdata_o  (s_axil_rdata),
      .s_axil_rresp_o  (s_axil_rresp),
      .s_axil_rvalid_o (s_axil_rvalid),
      .s_axil_rready_i (s_axil_rready_i),
      .in_valid_i      (in_valid_i),
      .in_ready_o      (in_ready),
      .in_share0_i     (in_share0_i),
      .in_share1_i     (in_share1_i),
      .in_last_i       (in_last_i),
      .out_valid_o     (out_valid),
      .out_ready_i     (out_ready_i),
      .out_share0_o    (out_share0),
      .out_share1_o    (out_share1),
      .out_last_o      (out_last),
      .out_error_o     (out_error),
      .entropy_valid_i (entropy_valid_i),
      .entropy_ready_o (entropy_ready),
      .entropy_data_i  (entropy_data_i),
      .irq_o           (irq)
  );


  ond_smp_props #(
      .MinLogDim   (MinLogDim),
      .RotateSelect(1'b0)
  ) u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (in_valid_i),
      .in_ready_i  (in_ready),
      .in_share0_i (in_share0_i),
      .in_share1_i (in_share1_i),
      .in_last_i   (in_last_i),
      .out_valid_i (out_valid),
      .out_ready_i (out_ready_i),
      .out_share0_i(out_share0),
      .out_share1_i(out_share1),
      .out_last_i  (out_last),
      .out_error_i (out_error),
      .cfg_i       (u_top.cfg_q),
      .abort_i     (u_top.abort),
      .select_i    (select_i)
  );

  // ENVIRONMENT
  logic                 init_q = 1'b1;
  logic                 in_held_q;
  logic [BeatWidth-1:0] in_share0_q;
  logic [BeatWidth-1:0] in_share1_q;
  logic                 in_last_q;
  logic                 open_q;
  logic [          3:0] beat_q;
  logic [          3:0] last_beat;
  logic [IndexBits-1:0] select_q;

  // Beats of one polynomial at LOG2N 8: 2 eta n / 64, at least one
  assign last_beat = 4'(((u_top.cfg_q.eta3 ? 6 : 4) << MinLogDim) / BeatWidth) - 4'(
      ((u_top.cfg_q.eta3 ? 6 : 4) << MinLogDim) % BeatWidth == 0);

  always_ff @(posedge clk_i) begin
    init_q      <= 1'b0;
    in_held_q   <= in_valid_i && !in_ready;
    in_share0_q <= in_share0_i;
    in_share1_q <= in_share1_i;
    in_last_q   <= in_last_i;
    select_q    <= select_i;
    if (!rst_ni) begin
      open_q <= 1'b0;
      beat_q <= '0;
    end else if (in_valid_i && in_ready) begin
      open_q <= !in_last_i;
      beat_q <= in_last_i ? '0 : beat_q + 1'b1;
    end
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end

    // one coefficient index, free but fixed for the whole run
    assume (init_q || select_i == select_q);

    // software: writes to CTRL and CONFIG only, at the smallest LOG2N, so q
    // stays at its reset value and n at 2^MinLogDim
    assume (!s_axil_awvalid_i || s_axil_awaddr_i == RegCtrl || s_axil_awaddr_i == RegConfig);
    assume (!s_axil_wvalid_i || s_axil_wdata_i[11:8] == 4'd8);

    // stream source: a beat offered stays until taken, and every packet is
    // one polynomial long
    assume (!in_held_q || (in_valid_i && in_share0_i == in_share0_q && in_share1_i == in_share1_q
                           && in_last_i == in_last_q));
    assume (!in_valid_i || in_last_i == (beat_q == last_beat));
  end

  // REACHED STATES
  logic       abort_open_q;  // ABORT met an open polynomial
  logic       restarted_q;  // and a packet started after it
  logic       abort_two_q;
  logic [1:0] closed_after_q;  // last beats taken since ABORT met two open
  logic [1:0] complete_q;  // polynomials ended at beat n without an error

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      abort_open_q   <= 1'b0;
      restarted_q    <= 1'b0;
      abort_two_q    <= 1'b0;
      closed_after_q <= '0;
      complete_q     <= '0;
    end else begin
      if (u_top.abort && u_top.open_q != '0) begin
        abort_open_q <= 1'b1;
      end
      if (abort_open_q && u_top.poly_start) begin
        restarted_q <= 1'b1;
      end
      if (u_top.abort && u_top.open_q == 2'b11) begin
        abort_two_q    <= 1'b1;
        closed_after_q <= '0;
      end else if (out_valid && out_ready_i && out_last && closed_after_q != 2'd3) begin
        closed_after_q <= closed_after_q + 1'b1;
      end
      if (out_valid && out_ready_i && out_last && !out_error && complete_q != 2'd3) begin
        complete_q <= complete_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (out_valid && out_ready_i && out_last && !out_error);
      cover (out_valid && out_ready_i && out_last && out_error);
      cover (u_props.out_poly_q == 2'd2);
      cover (u_top.abort && u_top.open_q == 2'b11);
      cover (u_top.pop_last && u_top.out_ctrl_q[1].valid);
      cover (abort_two_q && closed_after_q == 2'd2);
      cover (complete_q == 2'd1 && out_valid && out_ready_i && out_last && !out_error);
      cover (restarted_q && out_valid && out_ready_i && out_last && !out_error);
    end
  end

endmodule
