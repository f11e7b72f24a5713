// Pipelined Montgomery multiplier for a run-time modulus, R = 2^CoefWidth
module ond_mont_mul
  import ond_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input mul_operand_t a_i,  // one copy per partial product
    input mul_operand_t b_i,
    input coef_t p_i,
    input coef_t p_inv_neg_i,
    output logic valid_o,  // MulLatency cycles after valid_i
    output coef_t product_o,  // a * b * R^-1 mod p, in [0, p)
    output coef_t quotient_o,  // m = (a * b mod R) * p_inv_neg mod R, a cycle before valid_o
    output logic reduced_o,  // final subtraction of p was applied
    output logic low_nonzero_o  // low half of a * b + m * p not zero
);

  `include "ond_assert.svh"

  localparam int unsigned Width = CoefWidth;
  localparam int unsigned LowWidth = MulLowWidth;
  localparam int unsigned HighWidth = MulHighWidth;
  localparam int unsigned WideWidth = 2 * Width;
  localparam int unsigned LowProdWidth = 2 * LowWidth;
  localparam int unsigned CrossWidth = LowWidth + HighWidth;
  localparam int unsigned HighProdWidth = 2 * HighWidth;
  localparam int unsigned SplitCarryWidth = 3;  // six low pieces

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

  // Each partial product is held as two words whose sum is the product, so
  // the multiplying stages end in carry-save adders and no carry network.
  // Both words stay below the product, so they fit its width.
  typedef struct packed {
    partial_t sum_bits;
    partial_t carry_bits;
  } redundant_t;

  // The low-half partial products that reach the low Width bits, in the same
  // redundant form
  typedef struct packed {
    low_prod_t low_low_sum;
    low_prod_t low_low_carry;
    high_t     low_high_sum;
    high_t     low_high_carry;
    high_t     high_low_sum;
    high_t     high_low_carry;
  } redundant_low_t;

  typedef mul_operand_t copies_t;

  // One copy of the low-half operand for each of its three partial products
  typedef struct packed {
    low_t  low_low;
    low_t  low_high;
    high_t high_low;
  } copies_low_t;

  // Two words whose sum is the value
  typedef struct packed {
    wide_t sum_bits;
    wide_t carry_bits;
  } pair_t;

  // A full product cut at R: the high half still lacks the carry of the low sum
  typedef struct packed {
    coef_t  high;
    split_t low;
  } cut_t;

  // STAGE REGISTERS
  logic           [     MulLatency-1:0] valid_q;
  redundant_t                           ab_parts_q;  // stage 1
  wide_t                                t_q                    [2:6];  // T = a * b, stages 2 to 6
  copies_low_t                          t_copy_q;  // stage 2
  logic                                 t_low_nonzero_q        [3:6];
  redundant_low_t                       m_parts_q;  // stage 3
  coef_t                                m_q                    [4:7];  // quotient, stages 4 to 7
  copies_t                              m_copy_q;  // stage 4
  redundant_t                           mp_parts_q;  // stage 5
  coef_t                                mp_low_q;  // stage 6
  logic           [SplitCarryWidth-1:0] mp_carry_q;
  coef_t                                mp_high_q;
  logic           [            Width:0] u_q;  // stage 7
  logic                                 low_nonzero_q          [7:8];
  coef_t                                product_q;  // stage 8
  logic                                 reduced_q;

  // Modulus copies, one per partial product. Sampling them adds no latency
  // because p and p_inv_neg are held for a cycle before every use
  // (ParametersStable).
  copies_low_t                          p_inv_neg_copy_q;
  copies_t                              p_copy_q;
  coef_t                                p_final_q;

  // STAGE LOGIC
  wide_t                                t_d;
  cut_t                                 mp_cut_d;
  coef_t                                m_d;
  logic           [            Width:0] u_d;
  coef_t                                low_sum_d;
  logic           [          Width+1:0] difference_d;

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
  pair_t t_parts;

  assign t_parts = combine(ab_parts_q);

  ond_prefix_add #(
      .Width(WideWidth)
  ) u_t_add (
      .a_i    (t_parts.sum_bits),
      .b_i    (t_parts.carry_bits),
      .carry_i(1'b0),
      .sum_o  (t_d)
  );

  // M = (T mod R) * P_INV_NEG mod R
  assign m_d = coef_t'(m_parts_q.low_low_sum + m_parts_q.low_low_carry
      + ((LowProdWidth'(m_parts_q.low_high_sum) + LowProdWidth'(m_parts_q.low_high_carry)
      + LowProdWidth'(m_parts_q.high_low_sum) + LowProdWidth'(m_parts_q.high_low_carry)) << LowWidth));

  // M * P SPLIT AT R
  assign mp_cut_d = combine_cut(mp_parts_q);

  // U = (T + M * P) / R
  // The low halves of T and M * P sum to 0 or R, so U needs only the high
  // halves and a carry of T mod R != 0. The low sum is kept for the check.
  assign u_d = {1'b0, coef_t'(t_q[6] >> Width)} + {1'b0, mp_high_q}
      + (Width + 1)'(mp_carry_q) + (Width + 1)'(t_low_nonzero_q[6]);
  ond_prefix_add #(
      .Width(Width)
  ) u_low_add (
      .a_i    (coef_t'(t_q[6])),
      .b_i    (mp_low_q),
      .carry_i(1'b0),
      .sum_o  (low_sum_d)
  );

  // FINAL SUBTRACTION
  ond_prefix_add #(
      .Width(Width + 2)
  ) u_final_sub (
      .a_i    ({1'b0, u_q}),
      .b_i    (~{2'b0, p_final_q}),
      .carry_i(1'b1),
      .sum_o  (difference_d)
  );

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
    m_parts_q <= split_multiply_low(t_copy_q, p_inv_neg_copy_q);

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
    low_nonzero_q[8] <= low_nonzero_q[7];
    reduced_q <= !difference_d[Width+1];
    product_q <= difference_d[Width+1] ? coef_t'(u_q) : coef_t'(difference_d);
  end

  // OUTPUTS
  assign valid_o = valid_q[MulLatency-1];
  assign product_o = product_q;
  assign quotient_o = m_q[7];
  assign reduced_o = reduced_q;
  assign low_nonzero_o = low_nonzero_q[8];

  // CARRY-SAVE ARITHMETIC
  // The products and the wide sums are written out as rows, 3:2 compressors
  // and a Kogge-Stone carry network (ond_prefix_add). Synthesis keeps the
  // carry-save products, whereas its own ended in ripple carries that missed
  // the clock.
  function automatic pair_t add_three_rows(wide_t first, wide_t second, wide_t third);
    pair_t result;
    result.sum_bits   = first ^ second ^ third;
    result.carry_bits = ((first & second) | (first & third) | (second & third)) << 1;
    return result;
  endfunction

  function automatic pair_t add_four_rows(wide_t first, wide_t second, wide_t third, wide_t fourth);
    pair_t partial;
    partial = add_three_rows(first, second, third);
    return add_three_rows(partial.sum_bits, partial.carry_bits, fourth);
  endfunction

  // A 16x16 product as two words, through a tree of three 4:2 levels
  function automatic pair_t multiply_rows(low_t lhs, low_t rhs);
    wide_t rows[LowWidth];
    pair_t level_one[4];
    pair_t level_two[2];
    for (int unsigned index = 0; index < LowWidth; index++) begin
      rows[index] = rhs[index] ? (wide_t'(lhs) << index) : '0;
    end
    for (int unsigned group = 0; group < 4; group++) begin
      level_one[group] =
          add_four_rows(rows[4*group], rows[4*group+1], rows[4*group+2], rows[4*group+3]);
    end
    for (int unsigned group = 0; group < 2; group++) begin
      level_two[group] = add_four_rows(
          level_one[2*group].sum_bits,
          level_one[2*group].carry_bits,
          level_one[2*group+1].sum_bits,
          level_one[2*group+1].carry_bits
      );
    end
    return add_four_rows(
        level_two[0].sum_bits,
        level_two[0].carry_bits,
        level_two[1].sum_bits,
        level_two[1].carry_bits
    );
  endfunction

  function automatic redundant_t split_multiply(copies_t lhs, copies_t rhs);
    pair_t      low_low;
    pair_t      low_high;
    pair_t      high_low;
    pair_t      high_high;
    redundant_t result;
    low_low                     = multiply_rows(lhs.low_low, rhs.low_low);
    low_high                    = multiply_rows(lhs.low_high, low_t'(rhs.high_high));
    high_low                    = multiply_rows(low_t'(lhs.high_low), rhs.low_high);
    high_high                   = multiply_rows(low_t'(lhs.high_high), low_t'(rhs.high_low));
    result.sum_bits.low_low     = low_prod_t'(low_low.sum_bits);
    result.carry_bits.low_low   = low_prod_t'(low_low.carry_bits);
    result.sum_bits.low_high    = cross_t'(low_high.sum_bits);
    result.carry_bits.low_high  = cross_t'(low_high.carry_bits);
    result.sum_bits.high_low    = cross_t'(high_low.sum_bits);
    result.carry_bits.high_low  = cross_t'(high_low.carry_bits);
    result.sum_bits.high_high   = high_prod_t'(high_high.sum_bits);
    result.carry_bits.high_high = high_prod_t'(high_high.carry_bits);
    return result;
  endfunction

  // The low Width bits of a product, from the three partial products that reach them
  function automatic redundant_low_t split_multiply_low(copies_low_t lhs, copies_low_t rhs);
    pair_t          low_low;
    pair_t          low_high;
    pair_t          high_low;
    redundant_low_t result;
    low_low               = multiply_rows(lhs.low_low, rhs.low_low);
    low_high              = multiply_rows(lhs.low_high, low_t'(rhs.high_low));
    high_low              = multiply_rows(low_t'(lhs.high_low), rhs.low_high);
    result.low_low_sum    = low_prod_t'(low_low.sum_bits);
    result.low_low_carry  = low_prod_t'(low_low.carry_bits);
    result.low_high_sum   = high_t'(low_high.sum_bits);
    result.low_high_carry = high_t'(low_high.carry_bits);
    result.high_low_sum   = high_t'(high_low.sum_bits);
    result.high_low_carry = high_t'(high_low.carry_bits);
    return result;
  endfunction

  function automatic pair_t combine(redundant_t parts);
    pair_t outer;
    pair_t middle;
    outer = add_three_rows(
        {
          parts.sum_bits.high_high, parts.sum_bits.low_low
        },
        {
          parts.carry_bits.high_high, parts.carry_bits.low_low
        },
        wide_t'(parts.sum_bits.low_high) << LowWidth
    );
    middle = add_three_rows(
        wide_t'(parts.carry_bits.low_high) << LowWidth,
        wide_t'(parts.sum_bits.high_low) << LowWidth,
        wide_t'(parts.carry_bits.high_low) << LowWidth
    );
    return add_four_rows(outer.sum_bits, outer.carry_bits, middle.sum_bits, middle.carry_bits);
  endfunction

  function automatic split_t low_piece(high_t value);
    return split_t'(value) << LowWidth;
  endfunction

  function automatic coef_t high_piece(cross_t value);
    return coef_t'(value >> HighWidth);
  endfunction

  function automatic cut_t cut_word(partial_t word);
    cut_t result;
    result.low = split_t'(coef_t'(word.low_low)) + low_piece(high_t'(word.low_high)) +
        low_piece(high_t'(word.high_low));
    result.high = coef_t'(word.low_low >> Width) + high_piece(word.low_high) +
        high_piece(word.high_low) + coef_t'(wide_t'(word.high_high) << (LowProdWidth - Width));
    return result;
  endfunction

  function automatic cut_t combine_cut(redundant_t parts);
    cut_t sum_cut;
    cut_t carry_cut;
    cut_t result;
    sum_cut     = cut_word(parts.sum_bits);
    carry_cut   = cut_word(parts.carry_bits);
    result.low  = sum_cut.low + carry_cut.low;
    result.high = sum_cut.high + carry_cut.high;
    return result;
  endfunction

  // ASSERTIONS
  if (LowWidth != 16) begin : gen_tree_check
    $fatal(1, "the product tree is built for 16 rows");
  end

  `OND_ASSERT(ModulusOdd, valid_i |-> p_i[0])
  `OND_ASSERT(OperandsReduced, valid_i |-> (mul_value(a_i) < p_i) && (mul_value(b_i) < p_i))
  `OND_ASSERT(ParametersStable, (|valid_q) |-> $stable(p_i) && $stable(p_inv_neg_i))
  `OND_ASSERT(ProductReduced, valid_o |-> product_o < p_i)
  `OND_ASSERT_KNOWN(ValidKnown, 1'b1, valid_o)
  `OND_ASSERT_KNOWN(ProductKnown, valid_o, {product_o, reduced_o, low_nonzero_o})

endmodule
