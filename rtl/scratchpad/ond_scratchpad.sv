// Slot banks with the conflict-free bank map, SECDED and residue generation
module ond_scratchpad
  import ond_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  // read groups and their check copies, data ReadLatency cycles later
  input  sp_req_t                      rd_x_i,
  input  sp_req_t                      rd_y_i,
  input  sp_req_t                      rd_w_i,
  input  sp_req_t                      rd_x_check_i,
  input  sp_req_t                      rd_y_check_i,
  input  sp_req_t                      rd_w_check_i,
  output operand_t [NumLanes-1:0]      rd_x_data_o,
  output operand_t [NumLanes-1:0]      rd_y_data_o,
  output operand_t [NumLanes-1:0]      rd_w_data_o,
  // write groups for lane outputs 0 and 1, with the data of the same cycle
  input  sp_req_t                      wr0_i,
  input  sp_req_t                      wr1_i,
  input  sp_req_t                      wr0_check_i,
  input  sp_req_t                      wr1_check_i,
  input  operand_t [NumLanes-1:0]      wr0_data_i,
  input  operand_t [NumLanes-1:0]      wr1_data_i,
  input  logic                         block_writes_i,
  // zero every bank of the slots in the mask
  input  logic                         scrub_valid_i,
  input  logic [7:0]                   scrub_slots_i,
  output logic                         scrub_busy_o,
  // detectors
  output logic                         err_ecc_o,
  output logic [7:0]                   err_ecc_slots_o,
  output logic                         err_counter_o,
  output logic [LogNumLanes+2:0]       ecc_corrected_o
);
endmodule
