// B lanes of the unified CT/GS butterfly with residue prediction and check
module ond_bfly_array
  import ond_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  lane_ctrl_t [NumLanes-1:0] ctrl_i,
  input  lane_ctrl_t [NumLanes-1:0] ctrl_check_i,
  input  operand_t   [NumLanes-1:0] group_x_i,
  input  operand_t   [NumLanes-1:0] group_y_i,
  input  operand_t   [NumLanes-1:0] group_w_i,
  input  operand_t   [NumLanes-1:0] twiddle_i,
  input  operand_t   [NumLanes-1:0] imm_x_i,
  input  operand_t   [NumLanes-1:0] imm_y_i,
  input  operand_t   [NumLanes-1:0] imm_w_i,
  input  coef_t                     p_i,
  input  coef_t                     p_inv_neg_i,
  // LaneLatency cycles after the operands
  output logic       [NumLanes-1:0] out_valid_o,
  output operand_t   [NumLanes-1:0] out0_o,
  output operand_t   [NumLanes-1:0] out1_o,
  output logic                      err_residue_o,
  output logic                      err_counter_o
);

  `include "ond_assert.svh"

  // RESIDUE OF P
  // Every lane registers its own copy of the modulus and of this residue.
  residue_t p_residue;

  ond_residue #(
    .Width(CoefWidth)
  ) u_residue_p (
    .value_i  (p_i),
    .residue_o(p_residue)
  );

  // LANES
  logic [NumLanes-1:0] lane_err_residue;
  logic [NumLanes-1:0] lane_err_counter;
  logic [NumLanes-1:0] lane_issue;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
    assign lane_issue[lane] = ctrl_i[lane].valid;

    ond_bfly_lane u_lane (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       (ctrl_i[lane]),
      .ctrl_check_i (ctrl_check_i[lane]),
      .group_x_i    (group_x_i[lane]),
      .group_y_i    (group_y_i[lane]),
      .group_w_i    (group_w_i[lane]),
      .twiddle_i    (twiddle_i[lane]),
      .imm_x_i      (imm_x_i[lane]),
      .imm_y_i      (imm_y_i[lane]),
      .imm_w_i      (imm_w_i[lane]),
      .p_i          (p_i),
      .p_inv_neg_i  (p_inv_neg_i),
      .p_residue_i  (p_residue),
      .out_valid_o  (out_valid_o[lane]),
      .out0_o       (out0_o[lane]),
      .out1_o       (out1_o[lane]),
      .err_residue_o(lane_err_residue[lane]),
      .err_counter_o(lane_err_counter[lane])
    );
  end

  assign err_residue_o = |lane_err_residue;
  assign err_counter_o = |lane_err_counter;

  // ASSERTIONS
  `OND_ASSERT_KNOWN(ErrorsKnown, 1'b1, {err_residue_o, err_counter_o})
  `OND_ASSERT(ModulusOdd, (|lane_issue) |-> p_i[0])

endmodule
