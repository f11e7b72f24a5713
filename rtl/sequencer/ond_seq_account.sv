// Error selection, recovery controls and the job's accounting
module ond_seq_account
  import ond_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // job state
    input logic accept_i,
    input logic active_i,
    input logic check_stage_i,
    input logic error_window_i,  // states that take an error
    input logic recovering_i,
    input logic result_i,  // result state
    input logic finish_i,  // result given this cycle
    // error sources
    input error_e check_error_i,
    input logic [2:0] check_index_i,
    input logic chk_abort_i,
    input detector_e chk_detector_i,
    input logic xfer_done_i,
    input xfer_status_e xfer_status_i,
    input logic xfer_pending_i,
    input logic [2:0] xfer_index_i,
    input logic [2:0] exec_index_i,
    input logic err_parity_i,
    input logic param_fail_i,
    input logic tag_check_i,  // plan of the next command
    input error_e tag_error_i,
    input logic [2:0] prep_index_i,
    input logic scan_fail_i,
    input logic [2:0] scan_index_i,
    input logic commit_done_i,
    input xfer_status_e commit_status_i,
    input logic commit_partial_i,
    input logic [2:0] commit_command_i,
    input logic committed_i,
    input logic err_progress_i,
    output logic err_event_o,
    output logic stop_o,  // err_event_o less the job and tag checks
    // slots, sets and ECC reports
    input logic [7:0] dst_mask_i,
    input logic [NumSets-1:0] param_sets_i,
    input logic [7:0] sp_ecc_slots_i,
    input logic [NumSets-1:0] tw_ecc_sets_i,
    input logic [LogNumLanes+2:0] sp_ecc_corrected_i,
    input logic [LogNumLanes+1:0] tw_ecc_corrected_i,
    output logic [7:0] ecc_slots_o,
    output logic [NumSets-1:0] ecc_sets_o,
    output job_result_t result_o,
    // recovery
    output logic sp_scrub_valid_o,
    output logic [7:0] sp_scrub_slots_o,
    output logic flush_o,
    output logic block_writes_o,
    output logic dma_abort_o,
    output logic drained_o
);

  `include "ond_assert.svh"

  // ERRORS
  function automatic error_e status_error(xfer_status_e status);
    unique case (status)
      XferSlvErr:   return ErrSlvErr;
      XferDecErr:   return ErrDecErr;
      XferRange:    return ErrOperand;
      XferMismatch: return ErrFault;
      XferAborted:  return ErrFault;
      default:      return ErrNone;
    endcase
  endfunction

  error_e    xfer_error;
  error_e    commit_error;
  error_e    event_error;
  detector_e event_detector;
  logic [2:0] event_index;

  assign xfer_error   = (xfer_done_i && xfer_pending_i) ? status_error(xfer_status_i) : ErrNone;
  assign commit_error = commit_done_i ? status_error(commit_status_i) : ErrNone;

  always_comb begin
    event_error    = ErrNone;
    event_detector = DetNone;
    event_index    = exec_index_i;
    // A held word that fails its parity in the load stage may have turned
    // the descriptor decision, so the parity detection takes its place
    if (check_stage_i && err_parity_i) begin
      event_error    = ErrFault;
      event_detector = DetParity;
    end else if (check_stage_i) begin
      event_error = check_error_i;
      event_index = check_index_i;
    end else if (scan_fail_i) begin
      event_error = ErrDescriptor;
      event_index = scan_index_i;
    end else if (chk_abort_i) begin
      event_error    = ErrFault;
      event_detector = chk_detector_i;
    end else if (commit_error != ErrNone) begin
      event_error    = commit_error;
      event_detector = (commit_error == ErrFault) ? DetDma : DetNone;
      event_index    = commit_command_i;
    end else if (err_progress_i) begin
      event_error    = ErrFault;
      event_detector = DetProgress;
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

  // No pass runs before the job's checks have passed, so the descriptor and
  // range checks are left out of the stop that holds the address generators
  assign stop_o = error_window_i && !check_stage_i && (chk_abort_i || (commit_error != ErrNone)
      || err_progress_i || (xfer_error != ErrNone) || err_parity_i || param_fail_i);

  // A commit that ends cleanly in the cycle of a detection has written
  // every byte, so the record of that job is PARTIAL as well
  logic commit_written;

  assign commit_written = commit_done_i && (commit_partial_i || (commit_status_i == XferOk));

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
      .commit_partial_i  (commit_written),
      .committed_i       (committed_i),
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
