// Pipelined Montgomery multiplier for a run-time modulus, R = 2^CoefWidth
module ond_mont_mul
  import ond_pkg::*;
(
  input  logic  clk_i,
  input  logic  rst_ni,
  input  logic  valid_i,
  input  mul_operand_t a_i,    // one copy per partial product
  input  mul_operand_t b_i,
  input  coef_t p_i,
  input  coef_t p_inv_neg_i,
  output logic  valid_o,       // MulLatency cycles after valid_i
  output coef_t product_o,     // a * b * R^-1 mod p, in [0, p)
  output coef_t quotient_o,    // m = (a * b mod R) * p_inv_neg mod R
  output logic  reduced_o,     // final subtraction of p was applied
  output logic  low_nonzero_o  // low half of a * b + m * p not zero
);

  `include "ond_assert.svh"

  localparam int unsigned Width = CoefWidth;
  localparam int unsigned LowWidth = MulLowWidth;
  localparam int unsigned HighWidth = MulHighWidth;
  localparam int unsigned WideWidth = 2 * Width;
  localparam int unsigned LowProdWidth = 2 * LowWidth;
  localparam int unsigned CrossWidth = LowWidth + HighWidth;
  localparam int unsigned HighProdWidth = 2 * HighWidth;
  localparam int unsigned SplitCarryWidth = 2;

  typedef logic [LowWidth-1:0] low_t;
  typedef logic [HighWidth-1:0] high_t;
  typedef logic [LowProdWidth-1:0] low_prod_t;
  typedef logic [CrossWidth-1:0] cross_t;
  typedef logic [HighProdWidth-1:0] high_prod_t;
  typedef logic [WideWidth-1:0] wide_t;
  typedef logic [Width+SplitCarryWidth-1:0] split_t;

  // Four 16x16 partial products of one full product
  typedef struct packed {
    low_prod_t  low_low;
    cross_t     low_high;
    cross_t     high_low;
    high_prod_t high_high;
  } partial_t;

  // Partial products that reach the low Width bits only
  typedef struct packed {
    low_prod_t low_low;
    high_t     low_high;
    high_t     high_low;
  } partial_low_t;

  typedef mul_operand_t copies_t;

  // One copy of the low-half operand for each of its three partial products
  typedef struct packed {
    low_t  low_low;
    low_t  low_high;
    high_t high_low;
  } copies_low_t;

  function automatic partial_t split_multiply(copies_t lhs, copies_t rhs);
    partial_t result;
    result.low_low   = lhs.low_low * rhs.low_low;
    result.low_high  = lhs.low_high * rhs.high_high;
    result.high_low  = lhs.high_low * rhs.low_high;
    result.high_high = lhs.high_high * rhs.high_low;
    return result;
  endfunction

  function automatic wide_t combine(partial_t parts);
    wide_t outer;
    wide_t middle;
    outer  = {parts.high_high, parts.low_low};
    middle = wide_t'(parts.low_high) + wide_t'(parts.high_low);
    return outer + (middle << LowWidth);
  endfunction

  // A full product cut at R: the high half still lacks the carry of the low sum
  typedef struct packed {
    coef_t  high;
    split_t low;
  } cut_t;

  function automatic cut_t combine_cut(partial_t parts);
    cut_t result;
    result.low = split_t'(coef_t'(parts.low_low)) + (split_t'(high_t'(parts.low_high)) << LowWidth)
        + (split_t'(high_t'(parts.high_low)) << LowWidth);
    result.high = coef_t'(parts.low_low >> Width) + coef_t'(parts.low_high >> HighWidth)
        + coef_t'(parts.high_low >> HighWidth)
        + coef_t'(wide_t'(parts.high_high) << (LowProdWidth - Width));
    return result;
  endfunction

  // STAGE REGISTERS
  logic         [     MulLatency-1:0] valid_q;
  partial_t                           ab_parts_q;  // stage 1
  wide_t                              t_q                    [2:6];  // T = a * b, stages 2 to 6
  copies_low_t                        t_copy_q;  // stage 2
  logic                               t_low_nonzero_q        [3:6];
  partial_low_t                       m_parts_q;  // stage 3
  coef_t                              m_q                    [4:8];  // quotient, stages 4 to 8
  copies_t                            m_copy_q;  // stage 4
  partial_t                           mp_parts_q;  // stage 5
  coef_t                              mp_low_q;  // stage 6
  logic         [SplitCarryWidth-1:0] mp_carry_q;
  coef_t                              mp_high_q;
  logic         [            Width:0] u_q;  // stage 7
  logic                               low_nonzero_q          [7:8];
  coef_t                              product_q;  // stage 8
  logic                               reduced_q;

  // Modulus copies, one per partial product. Sampling them adds no latency
  // because p and p_inv_neg are held for a cycle before every use
  // (ParametersStable).
  copies_low_t                        p_inv_neg_copy_q;
  copies_t                            p_copy_q;
  coef_t                              p_final_q;

  // STAGE LOGIC
  wide_t                              t_d;
  cut_t                               mp_cut_d;
  coef_t                              m_d;
  logic         [            Width:0] u_d;
  coef_t                              low_sum_d;
  logic         [          Width+1:0] difference_d;

  // VALID PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[MulLatency-2:0], valid_i};
    end
  end

  // MODULUS COPIES
  always_ff @(posedge clk_i) begin
    p_inv_neg_copy_q.low_low  <= low_t'(p_inv_neg_i);
    p_inv_neg_copy_q.low_high <= low_t'(p_inv_neg_i);
    p_inv_neg_copy_q.high_low <= high_t'(p_inv_neg_i >> LowWidth);
    p_copy_q                  <= mul_operand(p_i);
    p_final_q                 <= p_i;
  end

  // T = A * B
  assign t_d = combine(ab_parts_q);

  // M = (T mod R) * P_INV_NEG mod R
  assign m_d = coef_t'(m_parts_q.low_low
      + ((LowProdWidth'(m_parts_q.low_high) + LowProdWidth'(m_parts_q.high_low)) << LowWidth));

  // M * P SPLIT AT R
  assign mp_cut_d = combine_cut(mp_parts_q);

  // U = (T + M * P) / R
  // The low halves of T and M * P sum to 0 or R, so U needs only the high
  // halves and a carry of T mod R != 0. The low sum is kept for the check.
  assign u_d = {1'b0, coef_t'(t_q[6] >> Width)} + {1'b0, mp_high_q}
      + (Width + 1)'(mp_carry_q) + (Width + 1)'(t_low_nonzero_q[6]);
  assign low_sum_d = coef_t'(t_q[6]) + mp_low_q;

  // FINAL SUBTRACTION
  assign difference_d = {1'b0, u_q} - {2'b0, p_final_q};

  always_ff @(posedge clk_i) begin
    // Stage 1
    ab_parts_q <= split_multiply(a_i, b_i);

    // Stage 2
    t_q[2] <= t_d;
    t_copy_q.low_low <= low_t'(t_d);
    t_copy_q.low_high <= low_t'(t_d);
    t_copy_q.high_low <= high_t'(t_d >> LowWidth);

    // Stage 3
    t_q[3] <= t_q[2];
    t_low_nonzero_q[3] <= |coef_t'(t_q[2]);
    m_parts_q.low_low <= t_copy_q.low_low * p_inv_neg_copy_q.low_low;
    m_parts_q.low_high <= high_t'(t_copy_q.low_high * p_inv_neg_copy_q.high_low);
    m_parts_q.high_low <= high_t'(t_copy_q.high_low * p_inv_neg_copy_q.low_high);

    // Stage 4
    t_q[4] <= t_q[3];
    t_low_nonzero_q[4] <= t_low_nonzero_q[3];
    m_q[4] <= m_d;
    m_copy_q <= mul_operand(m_d);

    // Stage 5
    t_q[5] <= t_q[4];
    t_low_nonzero_q[5] <= t_low_nonzero_q[4];
    m_q[5] <= m_q[4];
    mp_parts_q <= split_multiply(m_copy_q, p_copy_q);

    // Stage 6
    t_q[6] <= t_q[5];
    t_low_nonzero_q[6] <= t_low_nonzero_q[5];
    m_q[6] <= m_q[5];
    mp_low_q <= coef_t'(mp_cut_d.low);
    mp_carry_q <= mp_cut_d.low[Width+:SplitCarryWidth];
    mp_high_q <= mp_cut_d.high;

    // Stage 7
    m_q[7] <= m_q[6];
    u_q <= u_d;
    low_nonzero_q[7] <= |low_sum_d;

    // Stage 8
    m_q[8] <= m_q[7];
    low_nonzero_q[8] <= low_nonzero_q[7];
    reduced_q <= !difference_d[Width+1];
    product_q <= difference_d[Width+1] ? coef_t'(u_q) : coef_t'(difference_d);
  end

  assign valid_o = valid_q[MulLatency-1];
  assign product_o = product_q;
  assign quotient_o = m_q[8];
  assign reduced_o = reduced_q;
  assign low_nonzero_o = low_nonzero_q[8];

  // ASSERTIONS
  `OND_ASSERT(ModulusOdd, valid_i |-> p_i[0])
  `OND_ASSERT(OperandsReduced, valid_i |-> (mul_value(a_i) < p_i) && (mul_value(b_i) < p_i))
  `OND_ASSERT(ParametersStable, (|valid_q) |-> $stable(p_i) && $stable(p_inv_neg_i))
  `OND_ASSERT(ProductReduced, valid_o |-> product_o < p_i)
  `OND_ASSERT_KNOWN(ValidKnown, 1'b1, valid_o)
  `OND_ASSERT_KNOWN(ProductKnown, valid_o, {product_o, quotient_o, reduced_o, low_nonzero_o})

endmodule
