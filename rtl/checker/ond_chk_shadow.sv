// Slot shadows: retires checker commands in order and compares stream results
`include "ond_assert.svh"

module ond_chk_shadow
  import ond_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     flush_i,
    input  coef_t    p_i,
    input  coef_t    p_inv_neg_i,
    // oldest command, with its stream result where it has one
    input  logic     op_present_i,  // oldest command, stream perhaps unfinished
    input  logic     op_valid_i,
    input  chk_op_e  op_i,
    input  slot_id_t dst_i,
    input  slot_id_t a_i,
    input  slot_id_t b_i,
    input  coef_t    value_i,
    input  logic     start_ok_i,    // entropy word and table port free
    output logic     op_done_o,
    output logic     start_o,
    output logic     mismatch_o,
    output logic     busy_o
);

  localparam int unsigned SlotSpace = 1 << SlotIdWidth;

  // SHADOWS
  // Reads go through views padded to every slot id, so an id past the last
  // slot reads an unknown zero shadow and its compare fails.
  coef_t [ NumSlots-1:0] shadow_q;
  logic  [ NumSlots-1:0] known_q;
  coef_t [SlotSpace-1:0] shadow_view;
  logic  [SlotSpace-1:0] known_view;

  always_comb begin
    shadow_view = '0;
    known_view  = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      shadow_view[slot] = shadow_q[slot];
      known_view[slot]  = known_q[slot];
    end
  end

  // COMMAND CLASSES
  logic arithmetic;
  logic store_op;
  logic fast_done;
  logic alu_start;
  logic scale_start;

  assign store_op = (op_i == ChkStoreEval) || (op_i == ChkStoreCapture);

  always_comb begin
    arithmetic = 1'b0;
    unique case (op_i)
      ChkCopy, ChkMul, ChkMac, ChkAdd, ChkSub: arithmetic = 1'b1;
      default: arithmetic = 1'b0;
    endcase
  end

  // ARITHMETIC UNIT
  logic                          alu_busy_q;
  chk_op_e                       alu_op_q;
  logic                          alu_add_q;  // decoded alu_op_q
  logic                          alu_sub_q;
  logic                          alu_mul_q;
  logic                          alu_mac_q;
  coef_t                         sum_result;
  coef_t                         difference_result;
  coef_t                         mac_result;
  slot_id_t                      alu_dst_q;
  coef_t                         alu_a_q;
  coef_t                         alu_b_q;
  coef_t                         alu_d_q;
  coef_t                         difference_operand_a_q;  // subtractor's own copies
  coef_t                         difference_operand_b_q;
  mul_operand_t                  mul_a_q;  // one copy per partial product
  mul_operand_t                  mul_b_q;
  logic                          alu_first_q;
  logic         [MulLatency-1:0] mul_line_q;
  logic                          alu_finish;
  coef_t                         alu_result;
  logic                          result_valid_q;
  slot_id_t                      result_dst_q;
  coef_t                         result_q;
  coef_t                         product;
  logic                          product_valid;
  coef_t                         unused_quotient;
  logic                          unused_reduced;
  logic                          unused_low_nonzero;

  logic                          scale_first_q;
  logic         [MulLatency-1:0] scale_line_q;
  logic                          scale_valid_q;
  coef_t                         scale_q;

  assign alu_start = op_valid_i && !alu_busy_q && arithmetic;
  assign fast_done = op_valid_i && !alu_busy_q && !arithmetic && (op_i != ChkStart || start_ok_i)
                     && (!store_op || scale_valid_q);

  // A store compare has its shadow scaled as soon as it is the oldest
  // command, so the product is ready long before its stream result
  assign scale_start = op_present_i && store_op && !alu_busy_q && !scale_first_q
                       && (scale_line_q == '0) && !scale_valid_q;

  ond_mont_mul u_mul (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      ((alu_first_q && (alu_op_q == ChkMul || alu_op_q == ChkMac)) || scale_first_q),
      .a_i          (mul_a_q),
      .b_i          (mul_b_q),
      .p_i          (p_i),
      .p_inv_neg_i  (p_inv_neg_i),
      .valid_o      (product_valid),
      .product_o    (product),
      .quotient_o   (unused_quotient),
      .reduced_o    (unused_reduced),
      .low_nonzero_o(unused_low_nonzero)
  );

  // Multiplier operands, without reset so that synthesis can size them
  always_ff @(posedge clk_i) begin
    if (alu_start || scale_start) begin
      mul_a_q <= mul_operand(shadow_view[a_i]);
      mul_b_q <= mul_operand(scale_start ? coef_t'(1) : shadow_view[b_i]);
    end
  end

  // STORE SCALE
  // The shadow is in Montgomery form (V R) and a converted stream evaluates
  // to V, so the shadow is taken through a Montgomery product by 1.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_first_q <= 1'b0;
      scale_line_q  <= '0;
      scale_valid_q <= 1'b0;
      scale_q       <= '0;
    end else if (flush_i) begin
      scale_first_q <= 1'b0;
      scale_line_q  <= '0;
      scale_valid_q <= 1'b0;
    end else begin
      scale_first_q <= scale_start;
      scale_line_q  <= {scale_line_q[MulLatency-2:0], scale_first_q};
      if (scale_line_q[MulLatency-1]) begin
        scale_valid_q <= 1'b1;
        scale_q       <= product;
      end else if (fast_done && store_op) begin
        scale_valid_q <= 1'b0;
      end
    end
  end

  // The result is picked by the decoded operation registers, so that the
  // adders start straight from their operand registers.
  logic [2:0] unused_wrapped;

  ond_mod_add #(
      .Subtract(1'b0)
  ) u_sum (
      .a_i      (alu_a_q),
      .b_i      (alu_b_q),
      .p_i      (p_i),
      .value_o  (sum_result),
      .wrapped_o(unused_wrapped[0])
  );

  ond_mod_add #(
      .Subtract(1'b1)
  ) u_difference (
      .a_i      (difference_operand_a_q),
      .b_i      (difference_operand_b_q),
      .p_i      (p_i),
      .value_o  (difference_result),
      .wrapped_o(unused_wrapped[1])
  );

  ond_mod_add #(
      .Subtract(1'b0)
  ) u_mac (
      .a_i      (alu_d_q),
      .b_i      (product),
      .p_i      (p_i),
      .value_o  (mac_result),
      .wrapped_o(unused_wrapped[2])
  );

  always_comb begin
    if (alu_op_q == ChkMul || alu_op_q == ChkMac) begin
      alu_finish = mul_line_q[MulLatency-1];
    end else begin
      alu_finish = alu_first_q;
    end
    alu_finish = alu_finish && alu_busy_q;
  end

  always_comb begin
    alu_result = alu_a_q;
    if (alu_add_q) begin
      alu_result = sum_result;
    end
    if (alu_sub_q) begin
      alu_result = difference_result;
    end
    if (alu_mul_q) begin
      alu_result = product;
    end
    if (alu_mac_q) begin
      alu_result = mac_result;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alu_busy_q  <= 1'b0;
      alu_op_q    <= ChkCopy;
      alu_add_q   <= 1'b0;
      alu_sub_q   <= 1'b0;
      alu_mul_q   <= 1'b0;
      alu_mac_q   <= 1'b0;
      alu_dst_q   <= '0;
      alu_a_q     <= '0;
      alu_b_q     <= '0;
      alu_d_q     <= '0;
      alu_first_q <= 1'b0;
      difference_operand_a_q <= '0;
      difference_operand_b_q <= '0;
      mul_line_q  <= '0;
    end else if (flush_i) begin
      alu_busy_q  <= 1'b0;
      alu_first_q <= 1'b0;
      mul_line_q  <= '0;
    end else begin
      alu_first_q <= alu_start;
      mul_line_q <= {
        mul_line_q[MulLatency-2:0], alu_first_q && (alu_op_q == ChkMul || alu_op_q == ChkMac)
      };
      if (alu_start) begin
        alu_busy_q <= 1'b1;
        alu_op_q   <= op_i;
        alu_add_q  <= op_i == ChkAdd;
        alu_sub_q  <= op_i == ChkSub;
        alu_mul_q  <= op_i == ChkMul;
        alu_mac_q  <= op_i == ChkMac;
        alu_dst_q  <= dst_i;
        alu_a_q    <= shadow_view[a_i];
        alu_b_q    <= shadow_view[b_i];
        alu_d_q    <= shadow_view[dst_i];
        difference_operand_a_q <= shadow_view[a_i];
        difference_operand_b_q <= shadow_view[b_i];
      end else if (result_valid_q) begin
        alu_busy_q <= 1'b0;
      end
    end
  end

  // RESULT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_dst_q   <= '0;
      result_q       <= '0;
    end else if (flush_i) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= alu_finish;
      if (alu_finish) begin
        result_dst_q <= alu_dst_q;
        result_q     <= alu_result;
      end
    end
  end

  // RETIRE
  assign op_done_o = fast_done || result_valid_q;
  assign start_o   = fast_done && (op_i == ChkStart);
  assign busy_o    = alu_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q   <= '0;
      known_q    <= '0;
      mismatch_o <= 1'b0;
    end else if (flush_i) begin
      known_q    <= '0;
      mismatch_o <= 1'b0;
    end else begin
      mismatch_o <= 1'b0;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (result_valid_q && (result_dst_q == slot_id_t'(slot))) begin
          shadow_q[slot] <= result_q;
          known_q[slot]  <= 1'b1;
        end
      end
      if (fast_done) begin
        unique case (op_i)
          ChkStart, ChkEnd: known_q <= '0;
          ChkEval, ChkCapture: begin
            for (int unsigned slot = 0; slot < NumSlots; slot++) begin
              if (a_i == slot_id_t'(slot)) begin
                shadow_q[slot] <= value_i;
                known_q[slot]  <= 1'b1;
              end
            end
          end
          // A compare against a shadow that was never set fails safe
          ChkCompareEval, ChkCompareCapture: begin
            mismatch_o <= !known_view[a_i] || (shadow_view[a_i] != value_i);
          end
          ChkStoreEval, ChkStoreCapture: begin
            mismatch_o <= !known_view[a_i] || (scale_q != value_i);
          end
          default: ;
        endcase
      end
    end
  end

  // ASSERTIONS
  logic reads_a;
  logic reads_b;

  assign reads_a = op_valid_i && (arithmetic || store_op || op_i == ChkCompareEval
                                  || op_i == ChkCompareCapture);
  assign reads_b = op_valid_i && (op_i == ChkMul || op_i == ChkMac || op_i == ChkAdd
                                  || op_i == ChkSub);

  if (NumSlots < (1 << SlotIdWidth)) begin : gen_slot_range
    `OND_ASSERT(
        ShadowSlotInRange,
        op_valid_i |-> (int'(a_i) < NumSlots) && (int'(b_i) < NumSlots) && (int'(dst_i) < NumSlots))
  end
  `OND_ASSERT(ShadowDifferenceCopies,
              {difference_operand_a_q, difference_operand_b_q} == {alu_a_q, alu_b_q})
  `OND_ASSERT(ShadowKnownA, (reads_a && !alu_busy_q) |-> known_view[a_i])
  `OND_ASSERT(ShadowKnownB, (reads_b && !alu_busy_q) |-> known_view[b_i])
  `OND_ASSERT(ShadowKnownAcc, (op_valid_i && op_i == ChkMac && !alu_busy_q) |-> known_view[dst_i])
  `OND_ASSERT(ShadowProductAligned, mul_line_q[MulLatency-1] |-> product_valid)
  `OND_ASSERT(ShadowScaleAligned, scale_line_q[MulLatency-1] |-> product_valid)
  `OND_ASSERT(ShadowScaleAlone, scale_first_q |-> !alu_first_q && (mul_line_q == '0))
  `OND_ASSERT(ShadowStoreScaled, (fast_done && store_op) |-> scale_valid_q)
  `OND_ASSERT(ShadowValidIsPresent, op_valid_i |-> op_present_i)
  `OND_ASSERT_KNOWN(ShadowDoneKnown, 1'b1, op_done_o)

endmodule
