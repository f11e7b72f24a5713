// Stream properties of the sampler: beat counts, order and no beat lost or used twice
module ond_smp_props
  import ond_smp_pkg::*;
#(
    parameter int unsigned MinLogDim = MinLogN,
    // 1: the checked coefficient index moves on with every polynomial
    parameter bit RotateSelect = 1'b1,
    localparam int unsigned IndexBits = MinLogDim + 3
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     in_valid_i,
    input logic                     in_ready_i,
    input logic     [BeatWidth-1:0] in_share0_i,
    input logic     [BeatWidth-1:0] in_share1_i,
    input logic                     in_last_i,
    input logic                     out_valid_i,
    input logic                     out_ready_i,
    input logic     [ OutWidth-1:0] out_share0_i,
    input logic     [ OutWidth-1:0] out_share1_i,
    input logic                     out_last_i,
    input logic                     out_error_i,
    input smp_cfg_t                 cfg_i,
    input logic                     abort_i,
    input logic     [IndexBits-1:0] select_i
);

  localparam int unsigned PolyBits = 2;  // polynomials in flight, numbered mod 4
  localparam int unsigned BeatBits = 16;  // long packets are counted, never wrapped

  typedef logic [IndexBits-1:0] index_t;
  typedef logic [PolyBits-1:0] poly_t;


  function automatic index_t dimension(smp_cfg_t cfg);
    return index_t'(1) << (MinLogDim + 32'(cfg.log_n));
  endfunction

  function automatic coef_t expected(logic [2*GroupBits-1:0] bits, logic eta3, coef_t q);
    logic [2:0] a;
    logic [2:0] b;
    a = 3'(bits[0]) + 3'(bits[1]) + (eta3 ? 3'(bits[2]) : 3'd0);
    b = (eta3 ? 3'(bits[3]) + 3'(bits[4]) + 3'(bits[5]) : 3'(bits[2]) + 3'(bits[3]));
    return (a >= b) ? coef_t'(a - b) : q - coef_t'(b - a);
  endfunction

  // INPUT SIDE
  logic in_take;
  logic in_open_q;  // a packet is between its first beat and in_last_i
  logic [BeatBits-1:0] in_beat_q;
  poly_t in_poly_q;
  index_t rotate_q;
  index_t select;
  // One record per polynomial: the unmasked bits of its checked coefficient
  index_t [3:0] select_q;
  logic [3:0] eta3_q;
  logic [3:0][2*GroupBits-1:0] bits_q;
  logic [3:0] aborted_q;
  logic [2*GroupBits-1:0] bits_next;
  logic [BeatWidth-1:0] unmasked;
  poly_t capture_poly;
  index_t capture_select;
  logic capture_eta3;
  logic [BeatBits-1:0] capture_beat;
  logic [15:0] position[2*GroupBits];
  logic [2*GroupBits-1:0] capture_hit;
  logic [2*GroupBits-1:0] capture_bit;

  assign in_take  = in_valid_i && in_ready_i;
  assign unmasked = in_share0_i ^ in_share1_i;
  assign select   = RotateSelect ? (rotate_q & (dimension(cfg_i) - 1'b1)) : select_i;

  // Stream bits of the checked coefficient that the offered beat carries
  always_comb begin
    capture_poly   = in_open_q ? in_poly_q : in_poly_q + 1'b1;
    capture_select = in_open_q ? select_q[in_poly_q] : select;
    capture_eta3   = in_open_q ? eta3_q[in_poly_q] : cfg_i.eta3;
    capture_beat   = in_open_q ? in_beat_q : '0;
    for (int unsigned bit_index = 0; bit_index < 2 * GroupBits; bit_index++) begin
      position[bit_index] = 16'(capture_select) * (capture_eta3 ? 16'd6 : 16'd4) + 16'(bit_index);
      capture_hit[bit_index] = (bit_index < (capture_eta3 ? 6 : 4))
          && (position[bit_index][15:6] == 10'(capture_beat));
      capture_bit[bit_index] = unmasked[position[bit_index][5:0]];
    end
    bits_next = in_open_q ? bits_q[in_poly_q] : '0;
    for (int unsigned bit_index = 0; bit_index < 2 * GroupBits; bit_index++) begin
      if (capture_hit[bit_index]) begin
        bits_next[bit_index] = capture_bit[bit_index];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_open_q <= 1'b0;
      in_beat_q <= '0;
      in_poly_q <= '0;
      rotate_q  <= '0;
      select_q  <= '0;
      eta3_q    <= '0;
      bits_q    <= '0;
      aborted_q <= '0;
    end else begin
      if (in_take) begin
        in_open_q <= !in_last_i;
        in_beat_q <= in_last_i ? '0 : in_beat_q + 1'b1;
        bits_q[capture_poly] <= bits_next;
        if (!in_open_q) begin
          select_q[capture_poly] <= select;
          eta3_q[capture_poly]   <= cfg_i.eta3;
          in_poly_q              <= capture_poly;
          rotate_q               <= rotate_q + index_t'(5);
        end
      end
      // A polynomial is aborted if ABORT comes while it is open
      for (int unsigned poly = 0; poly < 4; poly++) begin
        if (abort_i) begin
          aborted_q[poly] <= 1'b1;
        end else if (in_take && !in_open_q && poly_t'(poly) == capture_poly) begin
          aborted_q[poly] <= 1'b0;
        end
      end
    end
  end

  // OUTPUT SIDE
  logic out_take;
  index_t out_index_q;
  poly_t out_poly_q;
  poly_t out_current;
  logic [OutWidth:0] out_sum;
  coef_t out_value;

  assign out_take = out_valid_i && out_ready_i;
  assign out_current = out_poly_q + 1'b1;
  assign out_sum = {1'b0, out_share0_i} + {1'b0, out_share1_i};
  assign out_value   = coef_t'((out_sum >= (OutWidth + 1)'(cfg_i.q)) ? out_sum - (OutWidth + 1)'(cfg_i.q) : out_sum);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_index_q <= '0;
      out_poly_q  <= '0;
    end else if (out_take) begin
      out_index_q <= out_last_i ? '0 : out_index_q + 1'b1;
      if (out_last_i) begin
        out_poly_q <= out_poly_q + 1'b1;
      end
    end
  end

  // PROPERTIES
  // Never more than n beats, and beat n always closes the polynomial
  assert property (@(posedge clk_i) !rst_ni || !out_valid_i || (out_index_q < dimension(cfg_i)))
  else $error("sampler property AtMostNBeats failed");

  assert property (@(posedge clk_i) !rst_ni || !out_valid_i || (out_index_q != dimension(
      cfg_i
  ) - 1'b1) || out_last_i)
  else $error("sampler property LastOnBeatN failed");

  // An earlier last beat closes a polynomial that ABORT ended
  assert property (@(posedge clk_i)
      !rst_ni || !out_valid_i || !out_last_i || (out_index_q == dimension(
      cfg_i
  ) - 1'b1) || (out_error_i && aborted_q[out_current]))
  else $error("sampler property EarlyLastIsAbort failed");

  // Output polynomials follow input packets, at most two in flight
  assert property (@(posedge clk_i)
      !rst_ni || !out_valid_i || (poly_t'(in_poly_q - out_poly_q) inside {poly_t'(1), poly_t'(2)}))
  else $error("sampler property OutputOfStartedPolynomial failed");

  assert property (@(posedge clk_i) !rst_ni || (poly_t'(in_poly_q - out_poly_q) <= poly_t'(2)))
  else $error("sampler property TwoPolynomialsInFlight failed");

  // The proof of the beat counts leaves out every property that reads a
  // share, so the data path falls out of its cone and it reaches a deeper bound.
`ifndef SAMPLER_PROPS_COUNTS_ONLY
  // A last beat before beat n carries zero shares
  assert property (@(posedge clk_i)
      !rst_ni || !out_valid_i || !out_last_i || (out_index_q == dimension(
      cfg_i
  ) - 1'b1) || (out_share0_i == '0 && out_share1_i == '0))
  else $error("sampler property EarlyLastZeroShares failed");

  // The checked coefficient comes out in its place with its own input bits
  assert property (@(posedge clk_i)
      !rst_ni || !out_valid_i || out_error_i || (out_index_q != select_q[out_current])
      || (out_share0_i < OutWidth'(cfg_i.q) && out_share1_i < OutWidth'(cfg_i.q)
          && out_value == expected(
      bits_q[out_current], eta3_q[out_current], cfg_i.q
  )))
  else $error("sampler property CoefficientInPlace failed");

  // Shares of every beat lie in [0, q)
  assert property (@(posedge clk_i)
      !rst_ni || !out_valid_i || (out_share0_i < OutWidth'(cfg_i.q) && out_share1_i < OutWidth'(cfg_i.q)))
  else $error("sampler property SharesInRange failed");

  // An offered beat stays, unchanged, until it is taken
  logic                  held_q;
  logic [2*OutWidth+1:0] held_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= 1'b0;
      held_beat_q <= '0;
    end else begin
      held_q      <= out_valid_i && !out_ready_i;
      held_beat_q <= {out_share0_i, out_share1_i, out_last_i, out_error_i};
    end
  end

  assert property (@(posedge clk_i)
      !rst_ni || !held_q || (out_valid_i && held_beat_q == {out_share0_i, out_share1_i, out_last_i, out_error_i}))
  else $error("sampler property OfferedBeatHeld failed");
`endif

endmodule
