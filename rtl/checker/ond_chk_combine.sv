// Weights the lane sums of finished streams by powers of r and adds them up
`include "ond_assert.svh"

module ond_chk_combine
  import ond_pkg::*;
#(
    parameter int unsigned NumGroups = 2,
    parameter int unsigned IdWidth   = 3
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                flush_i,
    input  coef_t                               p_i,
    input  coef_t                               p_inv_neg_i,
    // lane weights
    input  coef_t [ NumLanes-1:0]               lane_factor_i,     // r^l
    input  coef_t [ NumLanes-1:0]               layer_factor_i,    // -r^(n/2+l)
    // lane sums from the groups
    input  logic  [NumGroups-1:0]               snap_valid_i,
    output logic  [NumGroups-1:0]               snap_ready_o,
    input  coef_t [NumGroups-1:0][NumLanes-1:0] snap_sum_i,
    input  logic  [NumGroups-1:0][ IdWidth-1:0] snap_id_i,
    input  logic  [NumGroups-1:0]               snap_layer_low_i,
    // one weighted sum per stream part
    output logic                                part_valid_o,
    output logic  [  IdWidth-1:0]               part_id_o,
    output coef_t                               part_value_o,
    output logic                                busy_o
);

  localparam int unsigned GroupIdWidth = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned GroupSpace = 1 << GroupIdWidth;
  localparam int unsigned LaneSpace = 1 << LaneIdWidth;

  typedef struct packed {
    logic               first;
    logic               last;
    logic [IdWidth-1:0] id;
  } part_tag_t;

  // GROUP SELECTION
  logic                        active_q;
  logic     [GroupIdWidth-1:0] group_q;
  lane_id_t                    lane_q;
  logic     [GroupIdWidth-1:0] pick;
  logic                        any_valid;
  logic                        issue;
  logic     [GroupIdWidth-1:0] issue_group;
  lane_id_t                    issue_lane;
  logic                        issue_last;

  always_comb begin
    pick      = '0;
    any_valid = 1'b0;
    for (int group = NumGroups - 1; group >= 0; group--) begin
      if (snap_valid_i[group]) begin
        pick      = GroupIdWidth'(group);
        any_valid = 1'b1;
      end
    end
  end

  assign issue       = active_q || any_valid;
  assign issue_group = active_q ? group_q : pick;
  assign issue_lane  = active_q ? lane_q : lane_id_t'(0);
  assign issue_last  = issue_lane == lane_id_t'(NumLanes - 1);

  always_comb begin
    snap_ready_o = '0;
    if (issue && issue_last) begin
      snap_ready_o[issue_group] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      group_q  <= '0;
      lane_q   <= '0;
    end else if (flush_i) begin
      active_q <= 1'b0;
      lane_q   <= '0;
    end else if (issue) begin
      active_q <= !issue_last;
      group_q  <= issue_group;
      lane_q   <= issue_last ? lane_id_t'(0) : issue_lane + lane_id_t'(1);
    end
  end

  // PADDED VIEWS
  // Group and lane ids can name entries past the last one, which read zero
  coef_t [GroupSpace-1:0][LaneSpace-1:0] sum_view;
  logic  [GroupSpace-1:0]                layer_low_view;
  logic  [GroupSpace-1:0][  IdWidth-1:0] id_view;
  coef_t [ LaneSpace-1:0]                lane_view;
  coef_t [ LaneSpace-1:0]                layer_view;

  always_comb begin
    sum_view       = '0;
    layer_low_view = '0;
    id_view        = '0;
    lane_view      = '0;
    layer_view     = '0;
    for (int unsigned group = 0; group < NumGroups; group++) begin
      layer_low_view[group] = snap_layer_low_i[group];
      id_view[group]        = snap_id_i[group];
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        sum_view[group][lane] = snap_sum_i[group][lane];
      end
    end
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_view[lane]  = lane_factor_i[lane];
      layer_view[lane] = layer_factor_i[lane];
    end
  end

  // OPERAND STAGE
  // A first-layer half holds n/2 coefficients but its chains were scaled as
  // for n, which leaves it short by a factor of -r^(n/2). The lower half
  // therefore takes -r^(n/2+l) and the upper half, already at r^(n/2), r^l.
  mul_operand_t operand_a_q;  // one copy per partial product
  mul_operand_t operand_b_q;
  logic         operand_valid_q;
  part_tag_t    operand_tag_q;

  // The multiplier operands have no reset, so synthesis can size them
  always_ff @(posedge clk_i) begin
    if (issue) begin
      operand_a_q <= mul_operand(sum_view[issue_group][issue_lane]);
      operand_b_q <= mul_operand(
          layer_low_view[issue_group] ? layer_view[issue_lane] : lane_view[issue_lane]
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_valid_q <= 1'b0;
      operand_tag_q   <= '0;
    end else if (flush_i) begin
      operand_valid_q <= 1'b0;
    end else begin
      operand_valid_q <= issue;
      if (issue) begin
        operand_tag_q.first <= !active_q;
        operand_tag_q.last <= issue_last;
        operand_tag_q.id <= id_view[issue_group];
      end
    end
  end

  // MULTIPLIER
  logic                       product_valid;
  coef_t                      product;
  coef_t                      unused_quotient;
  logic                       unused_reduced;
  logic                       unused_low_nonzero;
  logic      [MulLatency-1:0] valid_line_q;
  part_tag_t [MulLatency-1:0] tag_line_q;
  logic                       out_valid;
  part_tag_t                  out_tag;

  ond_mont_mul u_mul (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (operand_valid_q),
      .a_i          (operand_a_q),
      .b_i          (operand_b_q),
      .p_i          (p_i),
      .p_inv_neg_i  (p_inv_neg_i),
      .valid_o      (product_valid),
      .product_o    (product),
      .quotient_o   (unused_quotient),
      .reduced_o    (unused_reduced),
      .low_nonzero_o(unused_low_nonzero)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_line_q <= '0;
      tag_line_q   <= '0;
    end else if (flush_i) begin
      valid_line_q <= '0;
    end else begin
      valid_line_q <= {valid_line_q[MulLatency-2:0], operand_valid_q};
      tag_line_q   <= {tag_line_q[MulLatency-2:0], operand_tag_q};
    end
  end

  assign out_valid = valid_line_q[MulLatency-1];
  assign out_tag   = tag_line_q[MulLatency-1];

  // ACCUMULATE
  coef_t acc_q;
  coef_t acc_next;

  coef_t acc_base;
  logic  unused_acc_wrapped;

  assign acc_base = out_tag.first ? '0 : acc_q;

  ond_mod_add #(
      .Subtract(1'b0)
  ) u_acc_add (
      .a_i      (acc_base),
      .b_i      (product),
      .p_i      (p_i),
      .value_o  (acc_next),
      .wrapped_o(unused_acc_wrapped)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q        <= '0;
      part_valid_o <= 1'b0;
      part_id_o    <= '0;
      part_value_o <= '0;
    end else if (flush_i) begin
      part_valid_o <= 1'b0;
    end else begin
      part_valid_o <= out_valid && out_tag.last;
      if (out_valid) begin
        acc_q <= acc_next;
      end
      if (out_valid && out_tag.last) begin
        part_id_o    <= out_tag.id;
        part_value_o <= acc_next;
      end
    end
  end

  assign busy_o = active_q || operand_valid_q || (valid_line_q != '0) || part_valid_o;

  // ASSERTIONS
  `OND_ASSERT(CombineProductAligned, out_valid |-> product_valid)
  `OND_ASSERT(CombineGroupHeld, active_q |-> snap_valid_i[group_q])
  `OND_ASSERT_KNOWN(CombinePartKnown, part_valid_o, {part_id_o, part_value_o})

endmodule
