// Fault checker: per-job root r, evaluation lanes, slot shadows, detectors
module ond_checker
  import ond_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  // entropy
  input  logic                         entropy_valid_i,
  output logic                         entropy_ready_o,
  input  logic [EntropyWidth-1:0]      entropy_data_i,
  // commands from the sequencer, executed in order
  input  logic                         cmd_valid_i,
  output logic                         cmd_ready_o,
  input  chk_cmd_t                     cmd_i,
  output logic                         idle_o,    // every accepted command done
  // parameters of the job's set
  input  logic                         set_i,
  input  coef_t                        p_i,
  input  coef_t                        p_inv_neg_i,
  input  log_n_t                       log_n_i,
  // table reads for r
  output logic                         tw_rd_valid_o,
  input  logic                         tw_rd_ready_i,
  output logic                         tw_rd_set_o,
  output table_index_t                 tw_rd_index_o,
  input  logic                         tw_rd_data_valid_i,
  input  operand_t                     tw_rd_data_i,
  // taps: lane inputs x and y, lane outputs 0 and 1
  input  chk_tap_t                     tap_rd_i,
  input  operand_t [NumLanes-1:0]      tap_rd_data0_i,
  input  operand_t [NumLanes-1:0]      tap_rd_data1_i,
  input  chk_tap_t                     tap_wr_i,
  input  operand_t [NumLanes-1:0]      tap_wr_data0_i,
  input  operand_t [NumLanes-1:0]      tap_wr_data1_i,
  // detector inputs
  input  logic                         det_scratch_ecc_i,
  input  logic                         det_twiddle_ecc_i,
  input  logic                         det_residue_i,
  input  logic                         det_counter_i,
  input  logic                         det_parity_i,
  input  logic                         det_dma_i,
  // first detection of the job, held until clear_i
  output logic                         abort_o,
  output detector_e                    detector_o,
  input  logic                         clear_i
);
endmodule
