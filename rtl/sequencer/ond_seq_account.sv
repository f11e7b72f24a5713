// Error selection, recovery controls and the job's accounting
module ond_seq_account
  import ond_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // job state
    input  logic                           accept_i,
    input  logic                           active_i,
    input  logic                           check_stage_i,
    input  logic                           error_window_i,      // states that take an error
    input  logic                           recovering_i,
    input  logic                           result_i,            // result state
    input  logic                           finish_i,            // result given this cycle
    // error sources
    input  error_e                         check_error_i,
    input  logic         [            2:0] check_index_i,
    input  logic                           chk_abort_i,
    input  detector_e                      chk_detector_i,
    input  logic                           xfer_done_i,
    input  xfer_status_e                   xfer_status_i,
    input  logic                           xfer_pending_i,
    input  logic         [            2:0] xfer_index_i,
    input  logic         [            2:0] exec_index_i,
    input  logic                           err_parity_i,
    input  logic                           param_fail_i,
    input  logic                           tag_check_i,         // plan of the next command
    input  error_e                         tag_error_i,
    input  logic         [            2:0] prep_index_i,
    output logic                           err_event_o,
    // store outcome
    input  logic                           store_partial_i,
    input  logic                           store_started_i,
    // slots, sets and ECC reports
    input  logic         [            7:0] dst_mask_i,
    input  logic         [    NumSets-1:0] param_sets_i,
    input  logic         [            7:0] sp_ecc_slots_i,
    input  logic         [    NumSets-1:0] tw_ecc_sets_i,
    input  logic         [LogNumLanes+2:0] sp_ecc_corrected_i,
    input  logic         [LogNumLanes+1:0] tw_ecc_corrected_i,
    output logic         [            7:0] ecc_slots_o,
    output logic         [    NumSets-1:0] ecc_sets_o,
    output job_result_t                    result_o,
    // recovery
    output logic                           sp_scrub_valid_o,
    output logic         [            7:0] sp_scrub_slots_o,
    output logic                           flush_o,
    output logic                           block_writes_o,
    output logic                           dma_abort_o,
    output logic                           drained_o
);

  `include "ond_assert.svh"

  // ERRORS
  error_e    xfer_error;
  error_e    event_error;
  detector_e event_detector;
  logic [2:0] event_index;

  always_comb begin
    unique case (xfer_status_i)
      XferSlvErr:   xfer_error = ErrSlvErr;
      XferDecErr:   xfer_error = ErrDecErr;
      XferRange:    xfer_error = ErrOperand;
      XferMismatch: xfer_error = ErrFault;
      default:      xfer_error = ErrNone;
    endcase
    if (!(xfer_done_i && xfer_pending_i)) begin
      xfer_error = ErrNone;
    end

    event_error    = ErrNone;
    event_detector = DetNone;
    event_index    = exec_index_i;
    if (check_stage_i) begin
      event_error = check_error_i;
      event_index = check_index_i;
    end else if (chk_abort_i) begin
      event_error    = ErrFault;
      event_detector = chk_detector_i;
    end else if (xfer_error != ErrNone) begin
      event_error    = xfer_error;
      event_detector = (xfer_error == ErrFault) ? DetDma : DetNone;
      event_index    = xfer_index_i;
    end else if (err_parity_i) begin
      // Also acted on here, because a PARAM job runs without the checker
      event_error    = ErrFault;
      event_detector = DetParity;
    end else if (param_fail_i) begin
      event_error = ErrParamCheck;
      event_index = xfer_index_i;
    end else if (tag_check_i && (tag_error_i != ErrNone)) begin
      event_error = tag_error_i;
      event_index = prep_index_i;
    end
  end

  assign err_event_o = (event_error != ErrNone) && error_window_i;

  // RECOVERY
  ond_seq_recover u_recover (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enter_i       (err_event_o),
      .recovering_i  (recovering_i),
      .result_i      (result_i),
      .accept_i      (accept_i),
      .dst_mask_i    (dst_mask_i),
      .scrub_valid_o (sp_scrub_valid_o),
      .scrub_slots_o (sp_scrub_slots_o),
      .flush_o       (flush_o),
      .block_writes_o(block_writes_o),
      .dma_abort_o   (dma_abort_o),
      .drained_o     (drained_o)
  );

  // ACCOUNTING AND RESULT
  ond_seq_result u_result (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .accept_i          (accept_i),
      .active_i          (active_i),
      .sp_ecc_slots_i    (sp_ecc_slots_i),
      .tw_ecc_sets_i     (tw_ecc_sets_i),
      .sp_ecc_corrected_i(sp_ecc_corrected_i),
      .tw_ecc_corrected_i(tw_ecc_corrected_i),
      .store_partial_i   (store_partial_i),
      .store_started_i   (store_started_i),
      .error_event_i     (err_event_o),
      .event_error_i     (event_error),
      .event_detector_i  (event_detector),
      .event_index_i     (event_index),
      .finish_i          (finish_i),
      .recovering_i      (recovering_i),
      .dst_mask_i        (dst_mask_i),
      .param_sets_i      (param_sets_i),
      .result_o          (result_o),
      .ecc_slots_o       (ecc_slots_o),
      .ecc_sets_o        (ecc_sets_o)
  );

  // ASSERTIONS
  `OND_ASSERT(AccountNoEventOutsideJob, err_event_o |-> active_i)

endmodule
