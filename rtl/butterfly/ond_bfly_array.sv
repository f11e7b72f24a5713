// B lanes of the unified CT/GS butterfly with residue prediction and check
module ond_bfly_array
  import ond_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  lane_ctrl_t [NumLanes-1:0]    ctrl_i,
  input  lane_ctrl_t [NumLanes-1:0]    ctrl_check_i,
  input  operand_t [NumLanes-1:0]      group_x_i,
  input  operand_t [NumLanes-1:0]      group_y_i,
  input  operand_t [NumLanes-1:0]      group_w_i,
  input  operand_t [NumLanes-1:0]      twiddle_i,
  input  operand_t [NumLanes-1:0]      imm_x_i,
  input  operand_t [NumLanes-1:0]      imm_y_i,
  input  operand_t [NumLanes-1:0]      imm_w_i,
  input  coef_t                        p_i,
  input  coef_t                        p_inv_neg_i,
  // LaneLatency cycles after the operands
  output logic [NumLanes-1:0]          out_valid_o,
  output operand_t [NumLanes-1:0]      out0_o,
  output operand_t [NumLanes-1:0]      out1_o,
  output logic                         err_residue_o,
  output logic                         err_counter_o
);
endmodule
