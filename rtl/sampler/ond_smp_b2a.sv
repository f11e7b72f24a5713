// Boolean to arithmetic conversion of y and the weighted sums mod q
module ond_smp_b2a
  import ond_smp_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     advance_i,
    input  logic                     flush_i,
    input  smp_cfg_t                 cfg_i,
    input  smp_ctrl_t                ctrl_i,
    output smp_ctrl_t                ctrl_o,
    input  logic      [ SumBits-1:0] y0_i,
    input  logic      [ SumBits-1:0] y1_i,
    input  coef_t     [NumLanes-1:0] r_i,
    output coef_t                    c0_o,
    output coef_t                    c1_o
);

  `include "ond_assert.svh"

  localparam int unsigned NumStages = 6;
  localparam int unsigned WideWidth = CoefWidth + 2;
  localparam coef_t Offset = coef_t'(3);

  typedef logic [WideWidth-1:0] wide_t;

  // CARRY-SAVE LEVEL
  function automatic wide_t save_sum(wide_t first, wide_t second, wide_t third);
    return first ^ second ^ third;
  endfunction

  function automatic wide_t save_carry(wide_t first, wide_t second, wide_t third);
    return ((first & second) | (first & third) | (second & third)) << 1;
  endfunction

  // MODULAR SELECTS
  // The sum and the sum less q are formed side by side by their own adders,
  // then one is selected, so every stage holds at most one add and compare.
  function automatic coef_t mod_add(coef_t sum, wide_t over);
    return over[WideWidth-1] ? sum : coef_t'(over);
  endfunction

  function automatic coef_t mod_double(coef_t x, wide_t over);
    return over[WideWidth-1] ? coef_t'({x, 1'b0}) : coef_t'(over);
  endfunction

  // (bit - x) mod q for a bit and x in [0, q), from wrapped = q - x + bit
  function automatic coef_t bit_minus(logic value, coef_t x, coef_t wrapped);
    if (x == '0 || (x == coef_t'(1) && value)) begin
      return coef_t'(value && x == '0);
    end
    return wrapped;
  endfunction

  smp_ctrl_t [NumStages-1:0] ctrl_q;
  logic      [NumStages-1:0] load;

  // STAGE CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
    end else if (flush_i) begin
      ctrl_q <= '0;
    end else if (advance_i) begin
      ctrl_q <= {ctrl_q[NumStages-2:0], ctrl_i};
    end
  end

  assign load[0] = ctrl_i.valid && !ctrl_i.zero;
  for (genvar stage = 1; stage < NumStages; stage++) begin : gen_load
    assign load[stage] = ctrl_q[stage-1].valid && !ctrl_q[stage-1].zero;
  end

  assign ctrl_o = ctrl_q[NumStages-1];

  // MODULUS COPIES
  // q and -q are held in a few copies, each driving one stage and share, to
  // keep the fan-out of every copy low. Synthesis keeps registers named
  // copy apart. The subtracts that form -q here and q - 3 below are the only
  // adds left to synthesis. Both only follow the configuration, and as prefix
  // adder instances they cost the converter up to 240 ps of slack in synthesis.
  localparam int unsigned CopyZ = 0;
  localparam int unsigned CopyArith0 = 1;
  localparam int unsigned CopyArith1 = 2;
  localparam int unsigned NumModulusCopies = 3;
  localparam int unsigned CopyDouble0 = 0;
  localparam int unsigned CopyDouble1 = 1;
  localparam int unsigned CopySum0 = 2;
  localparam int unsigned CopySum1 = 3;
  localparam int unsigned NumNegativeCopies = 4;

  coef_t [ NumModulusCopies-1:0] modulus_copy_q;
  wide_t [NumNegativeCopies-1:0] negative_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      modulus_copy_q  <= '0;
      negative_copy_q <= '0;
    end else begin
      modulus_copy_q  <= {NumModulusCopies{cfg_i.q}};
      negative_copy_q <= {NumNegativeCopies{-wide_t'(cfg_i.q)}};
    end
  end

  // MASKS AND BITS
  logic  [ SumBits-1:0] bit_s0_q;
  logic  [ SumBits-1:0] bit_s1_q;
  coef_t [NumLanes-1:0] mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bit_s0_q <= '0;
      bit_s1_q <= '0;
      mask_q   <= '0;
    end else if (flush_i) begin
      bit_s0_q <= '0;
      bit_s1_q <= '0;
      mask_q   <= '0;
    end else if (advance_i) begin
      bit_s0_q <= load[0] ? y0_i : '0;
      bit_s1_q <= load[0] ? y1_i : '0;
      mask_q   <= load[0] ? r_i : '0;
    end
  end

  // Z IN SHARE 1
  // z = (b1 - r) mod q is registered before it meets b0.
  coef_t [NumLanes-1:0] z_s1_q;
  logic  [ SumBits-1:0] bit2_s0_q;
  coef_t [NumLanes-1:0] mask2_q;
  coef_t [NumLanes-1:0] z_wrapped_s1;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_z
    coef_t modulus;
    coef_t inverse;
    coef_t value;
    coef_t sum_bits;
    coef_t carry_bits;

    assign modulus    = modulus_copy_q[CopyZ];
    assign inverse    = ~mask_q[lane];
    assign value      = coef_t'(bit_s1_q[lane]);
    assign sum_bits   = modulus ^ inverse ^ value;
    assign carry_bits = ((modulus & inverse) | (modulus & value) | (inverse & value)) << 1;

    ond_prefix_add #(
        .Width(CoefWidth)
    ) u_add (
        .a_i    (sum_bits),
        .b_i    (carry_bits),
        .carry_i(1'b1),
        .sum_o  (z_wrapped_s1[lane])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      z_s1_q    <= '0;
      bit2_s0_q <= '0;
      mask2_q   <= '0;
    end else if (flush_i) begin
      z_s1_q    <= '0;
      bit2_s0_q <= '0;
      mask2_q   <= '0;
    end else if (advance_i) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        z_s1_q[lane] <= load[1] ? bit_minus(bit_s1_q[lane], mask_q[lane], z_wrapped_s1[lane]) : '0;
      end
      bit2_s0_q <= load[1] ? bit_s0_q : '0;
      mask2_q   <= load[1] ? mask_q : '0;
    end
  end

  // ARITHMETIC SHARES OF EACH BIT
  // A0 = b0 ? 1 - z : z and A1 = b0 ? q - r : r, all mod q
  coef_t [NumLanes-1:0] arith_s0_q;
  coef_t [NumLanes-1:0] arith_s1_q;
  coef_t [NumLanes-1:0] arith_wrapped_s0;
  coef_t [NumLanes-1:0] arith_wrapped_s1;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_arith_s0
    coef_t modulus;
    coef_t inverse;
    coef_t sum_bits;
    coef_t carry_bits;

    assign modulus = modulus_copy_q[CopyArith0];
    assign inverse = ~z_s1_q[lane];
    assign sum_bits = modulus ^ inverse ^ coef_t'(1);
    assign carry_bits = ((modulus & inverse) | (modulus & coef_t'(1)) | (inverse & coef_t'(1))) << 1;

    ond_prefix_add #(
        .Width(CoefWidth)
    ) u_add (
        .a_i    (sum_bits),
        .b_i    (carry_bits),
        .carry_i(1'b1),
        .sum_o  (arith_wrapped_s0[lane])
    );
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_arith_s1
    ond_prefix_add #(
        .Width(CoefWidth)
    ) u_add (
        .a_i    (modulus_copy_q[CopyArith1]),
        .b_i    (~mask2_q[lane]),
        .carry_i(1'b1),
        .sum_o  (arith_wrapped_s1[lane])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arith_s0_q <= '0;
      arith_s1_q <= '0;
    end else if (flush_i) begin
      arith_s0_q <= '0;
      arith_s1_q <= '0;
    end else if (advance_i) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (!load[2]) begin
          arith_s0_q[lane] <= '0;
          arith_s1_q[lane] <= '0;
        end else if (bit2_s0_q[lane]) begin
          arith_s0_q[lane] <= bit_minus(1'b1, z_s1_q[lane], arith_wrapped_s0[lane]);
          arith_s1_q[lane] <= bit_minus(1'b0, mask2_q[lane], arith_wrapped_s1[lane]);
        end else begin
          arith_s0_q[lane] <= z_s1_q[lane];
          arith_s1_q[lane] <= mask2_q[lane];
        end
      end
    end
  end

  // WEIGHTED SUMS
  // c0 = A0_0 - 3 + 2 A0_1 + 4 A0_2 and c1 = A1_0 + 2 A1_1 + 4 A1_2, mod q
  coef_t low_s0_q;
  coef_t low_s1_q;
  coef_t twice_s0_q;
  coef_t twice_s1_q;
  coef_t four_p1_s0_q;
  coef_t four_p1_s1_q;
  coef_t wrap_offset_q;
  coef_t offset_low;

  // q - 3 is held in a register so that it adds no carry chain in series.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrap_offset_q <= '0;
    end else begin
      wrap_offset_q <= cfg_i.q - Offset;
    end
  end

  wide_t offset_below_s0;
  coef_t offset_above_s0;
  wide_t twice_over_s0;
  wide_t twice_over_s1;
  wide_t four_p1_over_s0;
  wide_t four_p1_over_s1;

  ond_prefix_add #(
      .Width(WideWidth)
  ) u_offset_below_s0 (
      .a_i    (wide_t'(arith_s0_q[0])),
      .b_i    (~wide_t'(Offset)),
      .carry_i(1'b1),
      .sum_o  (offset_below_s0)
  );

  ond_prefix_add #(
      .Width(CoefWidth)
  ) u_offset_above_s0 (
      .a_i    (arith_s0_q[0]),
      .b_i    (wrap_offset_q),
      .carry_i(1'b0),
      .sum_o  (offset_above_s0)
  );

  assign offset_low = offset_below_s0[WideWidth-1] ? offset_above_s0 : coef_t'(offset_below_s0);

  ond_prefix_add #(
      .Width(WideWidth)
  ) u_twice_s0 (
      .a_i    (wide_t'({arith_s0_q[1], 1'b0})),
      .b_i    (negative_copy_q[CopyDouble0]),
      .carry_i(1'b0),
      .sum_o  (twice_over_s0)
  );

  ond_prefix_add #(
      .Width(WideWidth)
  ) u_twice_s1 (
      .a_i    (wide_t'({arith_s1_q[1], 1'b0})),
      .b_i    (negative_copy_q[CopyDouble1]),
      .carry_i(1'b0),
      .sum_o  (twice_over_s1)
  );

  ond_prefix_add #(
      .Width(WideWidth)
  ) u_four_p1_s0 (
      .a_i    (wide_t'({arith_s0_q[2], 1'b0})),
      .b_i    (negative_copy_q[CopyDouble0]),
      .carry_i(1'b0),
      .sum_o  (four_p1_over_s0)
  );

  ond_prefix_add #(
      .Width(WideWidth)
  ) u_four_p1_s1 (
      .a_i    (wide_t'({arith_s1_q[2], 1'b0})),
      .b_i    (negative_copy_q[CopyDouble1]),
      .carry_i(1'b0),
      .sum_o  (four_p1_over_s1)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_s0_q     <= '0;
      low_s1_q     <= '0;
      twice_s0_q   <= '0;
      twice_s1_q   <= '0;
      four_p1_s0_q <= '0;
      four_p1_s1_q <= '0;
    end else if (flush_i) begin
      low_s0_q     <= '0;
      low_s1_q     <= '0;
      twice_s0_q   <= '0;
      twice_s1_q   <= '0;
      four_p1_s0_q <= '0;
      four_p1_s1_q <= '0;
    end else if (advance_i) begin
      low_s0_q     <= load[3] ? offset_low : '0;
      low_s1_q     <= load[3] ? arith_s1_q[0] : '0;
      twice_s0_q   <= load[3] ? mod_double(arith_s0_q[1], twice_over_s0) : '0;
      twice_s1_q   <= load[3] ? mod_double(arith_s1_q[1], twice_over_s1) : '0;
      four_p1_s0_q <= load[3] ? mod_double(arith_s0_q[2], four_p1_over_s0) : '0;
      four_p1_s1_q <= load[3] ? mod_double(arith_s1_q[2], four_p1_over_s1) : '0;
    end
  end

  coef_t partial_s0_q;
  coef_t partial_s1_q;
  coef_t four_s0_q;
  coef_t four_s1_q;
  coef_t partial_sum_s0;
  coef_t partial_sum_s1;
  wide_t partial_over_s0;
  wide_t partial_over_s1;
  wide_t four_over_s0;
  wide_t four_over_s1;

  ond_prefix_add #(
      .Width(CoefWidth)
  ) u_partial_s0_sum (
      .a_i    (low_s0_q),
      .b_i    (twice_s0_q),
      .carry_i(1'b0),
      .sum_o  (partial_sum_s0)
  );

  ond_prefix_add #(
      .Width(WideWidth)
  ) u_partial_s0_over (
      .a_i    (save_sum(wide_t'(low_s0_q), wide_t'(twice_s0_q), negative_copy_q[CopySum0])),
      .b_i    (save_carry(wide_t'(low_s0_q), wide_t'(twice_s0_q), negative_copy_q[CopySum0])),
      .carry_i(1'b0),
      .sum_o  (partial_over_s0)
  );

  ond_prefix_add #(
      .Width(CoefWidth)
  ) u_partial_s1_sum (
      .a_i    (low_s1_q),
      .b_i    (twice_s1_q),
      .carry_i(1'b0),
      .sum_o  (partial_sum_s1)
  );

  ond_prefix_add #(
      .Width(WideWidth)
  ) u_partial_s1_over (
      .a_i    (save_sum(wide_t'(low_s1_q), wide_t'(twice_s1_q), negative_copy_q[CopySum1])),
      .b_i    (save_carry(wide_t'(low_s1_q), wide_t'(twice_s1_q), negative_copy_q[CopySum1])),
      .carry_i(1'b0),
      .sum_o  (partial_over_s1)
  );

  ond_prefix_add #(
      .Width(WideWidth)
  ) u_four_s0 (
      .a_i    (wide_t'({four_p1_s0_q, 1'b0})),
      .b_i    (negative_copy_q[CopySum0]),
      .carry_i(1'b0),
      .sum_o  (four_over_s0)
  );

  ond_prefix_add #(
      .Width(WideWidth)
  ) u_four_s1 (
      .a_i    (wide_t'({four_p1_s1_q, 1'b0})),
      .b_i    (negative_copy_q[CopySum1]),
      .carry_i(1'b0),
      .sum_o  (four_over_s1)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_s0_q <= '0;
      partial_s1_q <= '0;
      four_s0_q    <= '0;
      four_s1_q    <= '0;
    end else if (flush_i) begin
      partial_s0_q <= '0;
      partial_s1_q <= '0;
      four_s0_q    <= '0;
      four_s1_q    <= '0;
    end else if (advance_i) begin
      partial_s0_q <= load[4] ? mod_add(partial_sum_s0, partial_over_s0) : '0;
      partial_s1_q <= load[4] ? mod_add(partial_sum_s1, partial_over_s1) : '0;
      four_s0_q    <= load[4] ? mod_double(four_p1_s0_q, four_over_s0) : '0;
      four_s1_q    <= load[4] ? mod_double(four_p1_s1_q, four_over_s1) : '0;
    end
  end

  coef_t sum_s0_q;
  coef_t sum_s1_q;
  coef_t sum_sum_s0;
  coef_t sum_sum_s1;
  wide_t sum_over_s0;
  wide_t sum_over_s1;

  ond_prefix_add #(
      .Width(CoefWidth)
  ) u_sum_s0_sum (
      .a_i    (partial_s0_q),
      .b_i    (four_s0_q),
      .carry_i(1'b0),
      .sum_o  (sum_sum_s0)
  );

  ond_prefix_add #(
      .Width(WideWidth)
  ) u_sum_s0_over (
      .a_i    (save_sum(wide_t'(partial_s0_q), wide_t'(four_s0_q), negative_copy_q[CopySum0])),
      .b_i    (save_carry(wide_t'(partial_s0_q), wide_t'(four_s0_q), negative_copy_q[CopySum0])),
      .carry_i(1'b0),
      .sum_o  (sum_over_s0)
  );

  ond_prefix_add #(
      .Width(CoefWidth)
  ) u_sum_s1_sum (
      .a_i    (partial_s1_q),
      .b_i    (four_s1_q),
      .carry_i(1'b0),
      .sum_o  (sum_sum_s1)
  );

  ond_prefix_add #(
      .Width(WideWidth)
  ) u_sum_s1_over (
      .a_i    (save_sum(wide_t'(partial_s1_q), wide_t'(four_s1_q), negative_copy_q[CopySum1])),
      .b_i    (save_carry(wide_t'(partial_s1_q), wide_t'(four_s1_q), negative_copy_q[CopySum1])),
      .carry_i(1'b0),
      .sum_o  (sum_over_s1)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_s0_q <= '0;
      sum_s1_q <= '0;
    end else if (flush_i) begin
      sum_s0_q <= '0;
      sum_s1_q <= '0;
    end else if (advance_i) begin
      sum_s0_q <= load[5] ? mod_add(sum_sum_s0, sum_over_s0) : '0;
      sum_s1_q <= load[5] ? mod_add(sum_sum_s1, sum_over_s1) : '0;
    end
  end

  assign c0_o = sum_s0_q;
  assign c1_o = sum_s1_q;

  `OND_ASSERT_KNOWN(B2aCtrlKnown, 1'b1, ctrl_q)
  `OND_ASSERT_KNOWN(B2aMaskKnown, advance_i && load[0], r_i)
  `OND_ASSERT(B2aMaskInRange,
              advance_i && load[0] |-> r_i[0] < cfg_i.q && r_i[1] < cfg_i.q && r_i[2] < cfg_i.q)
  `OND_ASSERT(B2aShare0InRange, ctrl_o.valid |-> c0_o < cfg_i.q)
  `OND_ASSERT(B2aShare1InRange, ctrl_o.valid |-> c1_o < cfg_i.q)
  `OND_ASSERT(B2aEmptyIsZero, !(ctrl_o.valid && !ctrl_o.zero) |-> c0_o == '0 && c1_o == '0)

endmodule
