// Two resident parameter sets: the 2.5n table in B banks and the constants
module ond_twiddle
  import ond_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  // table reads of the compute path, data ReadLatency cycles later
  input  tw_req_t                       rd_i,
  input  tw_req_t                       rd_check_i,
  output operand_t [NumLanes-1:0]       rd_data_o,
  // single reads of the fault checker, served when rd_i is idle
  input  logic                          chk_rd_valid_i,
  output logic                          chk_rd_ready_o,
  input  logic                          chk_rd_set_i,
  input  table_index_t                  chk_rd_index_i,
  output logic                          chk_rd_data_valid_o,
  output operand_t                      chk_rd_data_o,
  // table and constant writes of the parameter generator
  input  tw_wr_t                        wr_i,
  input  logic                          const_wr_valid_i,
  input  logic                          const_wr_set_i,
  input  param_const_t                  const_wr_i,
  input  logic [NumSets-1:0]            set_validate_i,
  input  logic [NumSets-1:0]            set_invalidate_i,
  // constants and state of both sets
  output param_const_t [NumSets-1:0]    const_o,
  output logic [NumSets-1:0]            set_valid_o,
  // detectors
  output logic                          err_ecc_o,
  output logic [NumSets-1:0]            err_ecc_sets_o,
  output logic                          err_counter_o,
  output logic [LogNumLanes+1:0]        ecc_corrected_o
);
endmodule
