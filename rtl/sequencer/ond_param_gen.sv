// On-chip generation and checking of a parameter set through lane 0
module ond_param_gen
  import ond_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         start_i,
  input  logic                         set_i,
  input  param_block_t                 block_i,
  output logic                         busy_o,
  output logic                         done_o,    // pulse, with ok_o
  output logic                         ok_o,
  // lane 0 while busy
  output lane_ctrl_t                   lane_ctrl_o,
  output lane_ctrl_t                   lane_ctrl_check_o,
  output operand_t                     imm_x_o,
  output operand_t                     imm_y_o,
  output operand_t                     imm_w_o,
  output coef_t                        lane_p_o,
  output coef_t                        lane_p_inv_neg_o,
  input  logic                         lane_valid_i,
  input  operand_t                     lane_out0_i,
  input  operand_t                     lane_out1_i,
  // twiddle store writes
  output tw_wr_t                       tw_wr_o,
  output logic                         const_wr_valid_o,
  output param_const_t                 const_wr_o,
  output logic                         set_validate_o
);
endmodule
