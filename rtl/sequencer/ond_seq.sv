// Sequencer: job execution, slot tags, layer schedule and issue pipeline
module ond_seq
  import ond_pkg::*;
  import ond_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // jobs and results
    input logic job_valid_i,
    output logic job_ready_o,
    input job_t job_i,
    input job_parity_t job_parity_i,
    input logic job_fault_i,  // the ring manager's record fields failed their check
    output logic result_valid_o,
    output job_result_t result_o,
    output logic idle_o,
    // DMA transfers and streams
    output logic xfer_req_valid_o,
    input logic xfer_req_ready_i,
    output xfer_req_t xfer_req_o,
    input logic xfer_done_i,
    input xfer_status_e xfer_status_i,
    input logic ld_valid_i,
    output logic ld_ready_o,
    input raw_t [NumLanes-1:0] ld_data_i,
    output logic st_valid_o,  // WriteDelay after issue, data is lane output 0
    output logic st_poison_o,
    input logic st_credit_i,
    output logic dma_abort_o,
    input logic dma_idle_i,
    // staging, commit and bus activity
    output logic stage_clear_o,
    output logic commit_o,
    input logic commit_busy_i,
    input logic commit_started_i,
    input logic commit_done_i,
    input xfer_status_e commit_status_i,
    input logic commit_partial_i,
    input logic [2:0] commit_command_i,
    input logic dma_progress_i,
    input logic dma_bus_wait_i,
    // scratchpad
    output sp_req_t sp_rd_x_o,
    output sp_req_t sp_rd_y_o,
    output sp_req_t sp_rd_w_o,
    output sp_req_t sp_rd_x_check_o,
    output sp_req_t sp_rd_y_check_o,
    output sp_req_t sp_rd_w_check_o,
    output sp_req_t sp_wr0_o,
    output sp_req_t sp_wr1_o,
    output sp_req_t sp_wr0_check_o,
    output sp_req_t sp_wr1_check_o,
    output logic sp_block_writes_o,
    output logic sp_scrub_valid_o,
    output logic [7:0] sp_scrub_slots_o,
    input logic sp_scrub_busy_i,
    input logic [7:0] sp_ecc_slots_i,
    input logic [LogNumLanes+2:0] sp_ecc_corrected_i,
    // twiddle store
    output tw_req_t tw_rd_o,
    output tw_req_t tw_rd_check_o,
    output logic [NumSets-1:0] tw_set_invalidate_o,
    input param_const_t [NumSets-1:0] tw_const_i,
    input logic [NumSets-1:0] tw_set_valid_i,
    input logic [NumSets-1:0] tw_ecc_sets_i,
    input logic [LogNumLanes+1:0] tw_ecc_corrected_i,
    // butterfly array, ReadLatency after issue
    output lane_ctrl_t [NumLanes-1:0] lane_ctrl_o,
    output lane_ctrl_t [NumLanes-1:0] lane_ctrl_check_o,
    output operand_t [NumLanes-1:0] imm_x_o,
    output operand_t [NumLanes-1:0] imm_y_o,
    output operand_t [NumLanes-1:0] imm_w_o,
    output coef_t lane_p_o,
    output coef_t lane_p_inv_neg_o,
    // Lane outputs reach the parameter generator and the checker directly
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [NumLanes-1:0] lane_valid_i,
    input operand_t [NumLanes-1:0] lane_out0_i,
    input operand_t [NumLanes-1:0] lane_out1_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // parameter generator
    output logic pg_abort_o,
    output logic pg_start_o,
    output logic pg_set_o,
    output param_block_t pg_block_o,
    input logic pg_busy_i,
    input logic pg_done_i,
    input logic pg_ok_i,
    input lane_ctrl_t pg_lane_ctrl_i,
    input lane_ctrl_t pg_lane_ctrl_check_i,
    input operand_t pg_imm_x_i,
    input operand_t pg_imm_y_i,
    input operand_t pg_imm_w_i,
    input coef_t pg_lane_p_i,
    input coef_t pg_lane_p_inv_neg_i,
    // fault checker
    output logic chk_cmd_valid_o,
    input logic chk_cmd_ready_i,
    output chk_cmd_t chk_cmd_o,
    input logic chk_idle_i,
    output logic chk_set_o,
    output coef_t chk_p_o,
    output coef_t chk_p_inv_neg_o,
    output log_n_t chk_log_n_o,
    output chk_tap_t chk_tap_rd_o,  // ReadLatency after issue
    output chk_tap_t chk_tap_wr_o,  // WriteDelay after issue
    input logic chk_abort_i,
    input detector_e chk_detector_i,
    output logic chk_clear_o,
    input logic chk_step_i,  // checker table read
    input logic entropy_wait_i,
    output logic job_active_o,
    // progress watchdog
    input logic [15:0] progress_limit_i,
    // own detectors
    output logic err_parity_o,
    output logic err_counter_o
);

  `include "ond_assert.svh"

  // CONTROL
  logic   agen_start;
  pass_t  agen_pass;
  logic   agen_hold;
  logic   agen_flush;
  logic   agen_ready;
  logic   agen_busy;
  logic   agen_check_ready;
  logic   agen_check_busy;
  issue_t issue;
  issue_t issue_check;
  logic   issue_fire;
  logic   load_pass;
  logic   verify_pass;
  logic   store_enable;
  logic   credit_reset;
  logic   const_load;
  coef_t  job_p;
  coef_t  job_p_inv_neg;
  coef_t  job_r2;
  logic   param_ld_ready;
  logic   st_room;
  logic   pipe_mismatch;
  logic   watch;
  logic   err_progress;

  assign issue_fire = issue.valid && !agen_hold;
  assign ld_ready_o = (issue_fire && load_pass) || param_ld_ready;

  ond_seq_ctrl u_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .job_valid_i        (job_valid_i),
      .job_ready_o        (job_ready_o),
      .job_i              (job_i),
      .job_parity_i       (job_parity_i),
      .job_fault_i        (job_fault_i),
      .result_valid_o     (result_valid_o),
      .result_o           (result_o),
      .idle_o             (idle_o),
      .xfer_req_valid_o   (xfer_req_valid_o),
      .xfer_req_ready_i   (xfer_req_ready_i),
      .xfer_req_o         (xfer_req_o),
      .xfer_done_i        (xfer_done_i),
      .xfer_status_i      (xfer_status_i),
      .ld_valid_i         (ld_valid_i),
      .param_ld_ready_o   (param_ld_ready),
      .ld_data_i          (ld_data_i),
      .dma_abort_o        (dma_abort_o),
      .dma_idle_i         (dma_idle_i),
      .stage_clear_o      (stage_clear_o),
      .commit_o           (commit_o),
      .commit_busy_i      (commit_busy_i),
      .commit_started_i   (commit_started_i),
      .commit_done_i      (commit_done_i),
      .commit_status_i    (commit_status_i),
      .commit_partial_i   (commit_partial_i),
      .commit_command_i   (commit_command_i),
      .job_active_o       (job_active_o),
      .watch_o            (watch),
      .err_progress_i     (err_progress),
      .sp_block_writes_o  (sp_block_writes_o),
      .sp_scrub_valid_o   (sp_scrub_valid_o),
      .sp_scrub_slots_o   (sp_scrub_slots_o),
      .sp_scrub_busy_i    (sp_scrub_busy_i),
      .sp_ecc_slots_i     (sp_ecc_slots_i),
      .sp_ecc_corrected_i (sp_ecc_corrected_i),
      .tw_set_invalidate_o(tw_set_invalidate_o),
      .tw_const_i         (tw_const_i),
      .tw_set_valid_i     (tw_set_valid_i),
      .tw_ecc_sets_i      (tw_ecc_sets_i),
      .tw_ecc_corrected_i (tw_ecc_corrected_i),
      .agen_start_o       (agen_start),
      .agen_pass_o        (agen_pass),
      .agen_hold_o        (agen_hold),
      .agen_flush_o       (agen_flush),
      .agen_ready_i       (agen_ready),
      .issue_fire_i       (issue_fire),
      .issue_last_i       (issue.last),
      .load_pass_o        (load_pass),
      .verify_pass_o      (verify_pass),
      .store_enable_o     (store_enable),
      .credit_reset_o     (credit_reset),
      .const_load_o       (const_load),
      .job_p_o            (job_p),
      .job_p_inv_neg_o    (job_p_inv_neg),
      .job_r2_o           (job_r2),
      .pg_abort_o         (pg_abort_o),
      .pg_start_o         (pg_start_o),
      .pg_set_o           (pg_set_o),
      .pg_block_o         (pg_block_o),
      .pg_busy_i          (pg_busy_i),
      .pg_done_i          (pg_done_i),
      .pg_ok_i            (pg_ok_i),
      .chk_cmd_valid_o    (chk_cmd_valid_o),
      .chk_cmd_ready_i    (chk_cmd_ready_i),
      .chk_cmd_o          (chk_cmd_o),
      .chk_idle_i         (chk_idle_i),
      .chk_set_o          (chk_set_o),
      .chk_p_o            (chk_p_o),
      .chk_p_inv_neg_o    (chk_p_inv_neg_o),
      .chk_log_n_o        (chk_log_n_o),
      .chk_abort_i        (chk_abort_i),
      .chk_detector_i     (chk_detector_i),
      .chk_clear_o        (chk_clear_o),
      .err_parity_o       (err_parity_o)
  );

  // ADDRESS GENERATORS
  logic [2:0] agen_steer;
  logic [2:0] agen_check_steer;

  ond_seq_agen u_agen (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .abort_i   (agen_flush),
      .start_i   (agen_start),
      .pass_i    (agen_pass),
      .ready_o   (agen_ready),
      .busy_o    (agen_busy),
      .hold_i    (agen_hold),
      .ld_valid_i(ld_valid_i),
      .st_room_i (st_room),
      .issue_o   (issue),
      .steer_o   (agen_steer)
  );

  ond_seq_agen u_agen_check (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .abort_i   (agen_flush),
      .start_i   (agen_start),
      .pass_i    (agen_pass),
      .ready_o   (agen_check_ready),
      .busy_o    (agen_check_busy),
      .hold_i    (agen_hold),
      .ld_valid_i(ld_valid_i),
      .st_room_i (st_room),
      .issue_o   (issue_check),
      .steer_o   (agen_check_steer)
  );

  // Counter state of the two copies. The tap enables and the domain of the
  // check copy steer nothing, so they are compared here to keep a flip of
  // them visible.
  logic err_counter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_counter_q <= 1'b0;
    end else begin
      err_counter_q <= (agen_ready != agen_check_ready) || (agen_busy != agen_check_busy)
          || (agen_steer != agen_check_steer) || pipe_mismatch;
    end
  end

  assign err_counter_o = err_counter_q;

  // ISSUE PIPELINE
  ond_seq_pipe u_pipe (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .issue_i             (issue),
      .issue_check_i       (issue_check),
      .hold_i              (agen_hold),
      .load_pass_i         (load_pass),
      .verify_pass_i       (verify_pass),
      .store_enable_i      (store_enable),
      .credit_reset_i      (credit_reset),
      .st_room_o           (st_room),
      .mismatch_o          (pipe_mismatch),
      .ld_data_i           (ld_data_i),
      .const_load_i        (const_load),
      .job_p_i             (job_p),
      .job_p_inv_neg_i     (job_p_inv_neg),
      .job_r2_i            (job_r2),
      .pg_busy_i           (pg_busy_i),
      .pg_lane_ctrl_i      (pg_lane_ctrl_i),
      .pg_lane_ctrl_check_i(pg_lane_ctrl_check_i),
      .pg_imm_x_i          (pg_imm_x_i),
      .pg_imm_y_i          (pg_imm_y_i),
      .pg_imm_w_i          (pg_imm_w_i),
      .pg_lane_p_i         (pg_lane_p_i),
      .pg_lane_p_inv_neg_i (pg_lane_p_inv_neg_i),
      .sp_rd_x_o           (sp_rd_x_o),
      .sp_rd_y_o           (sp_rd_y_o),
      .sp_rd_w_o           (sp_rd_w_o),
      .sp_rd_x_check_o     (sp_rd_x_check_o),
      .sp_rd_y_check_o     (sp_rd_y_check_o),
      .sp_rd_w_check_o     (sp_rd_w_check_o),
      .sp_wr0_o            (sp_wr0_o),
      .sp_wr1_o            (sp_wr1_o),
      .sp_wr0_check_o      (sp_wr0_check_o),
      .sp_wr1_check_o      (sp_wr1_check_o),
      .tw_rd_o             (tw_rd_o),
      .tw_rd_check_o       (tw_rd_check_o),
      .lane_ctrl_o         (lane_ctrl_o),
      .lane_ctrl_check_o   (lane_ctrl_check_o),
      .imm_x_o             (imm_x_o),
      .imm_y_o             (imm_y_o),
      .imm_w_o             (imm_w_o),
      .lane_p_o            (lane_p_o),
      .lane_p_inv_neg_o    (lane_p_inv_neg_o),
      .chk_tap_rd_o        (chk_tap_rd_o),
      .chk_tap_wr_o        (chk_tap_wr_o),
      .st_valid_o          (st_valid_o),
      .st_poison_o         (st_poison_o),
      .st_credit_i         (st_credit_i)
  );

  // PROGRESS WATCHDOG
  // Progress is a lane issue, a scratchpad write, a checker step or a DMA
  // handshake. The generator's lane issues count for a PARAM job.
  logic progress;

  assign progress = issue_fire || sp_wr0_o.valid || sp_wr1_o.valid || dma_progress_i
      || (chk_cmd_valid_o && chk_cmd_ready_i) || (chk_tap_rd_o.kind != TapNone)
      || (chk_tap_wr_o.kind != TapNone) || chk_step_i || (pg_busy_i && pg_lane_ctrl_i.valid);

  ond_seq_watchdog u_watchdog (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .accept_i  (job_valid_i && job_ready_o),
      .count_en_i(watch),
      .progress_i(progress),
      .pause_i   (dma_bus_wait_i || entropy_wait_i),
      .limit_i   (progress_limit_i),
      .fire_o    (err_progress)
  );

  // ASSERTIONS
  `OND_ASSERT(SeqLoadTakesValid, ld_ready_o && !param_ld_ready |-> ld_valid_i)
  `OND_ASSERT(SeqResultOnlyWhenBusy, result_valid_o |-> !idle_o)
  `OND_ASSERT_KNOWN(SeqJobReadyKnown, 1'b1, job_ready_o)
  `OND_ASSERT_KNOWN(SeqResultValidKnown, 1'b1, result_valid_o)

endmodule
