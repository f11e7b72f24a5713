// Job accounting and the result word
module ond_seq_result
  import ond_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          accept_i,
    input  logic                          active_i,
    // ECC reports and commit outcome
    input  logic        [            7:0] sp_ecc_slots_i,
    input  logic        [    NumSets-1:0] tw_ecc_sets_i,
    input  logic        [LogNumLanes+2:0] sp_ecc_corrected_i,
    input  logic        [LogNumLanes+1:0] tw_ecc_corrected_i,
    input  logic                          commit_partial_i,
    input  logic                          committed_i,
    // first error of the job
    input  logic                          error_event_i,
    input  error_e                        event_error_i,
    input  detector_e                     event_detector_i,
    input  logic        [            2:0] event_index_i,
    // result selection
    input  logic                          finish_i,            // result given this cycle
    input  logic                          recovering_i,
    input  logic        [            7:0] dst_mask_i,
    input  logic        [    NumSets-1:0] param_sets_i,
    output job_result_t                   result_o,
    output logic        [            7:0] ecc_slots_o,
    output logic        [    NumSets-1:0] ecc_sets_o
);

  `include "ond_assert.svh"

  localparam int unsigned CountWidth = 16;

  // ACCOUNTING
  logic      [            7:0] ecc_slots_q;
  logic      [    NumSets-1:0] ecc_sets_q;
  logic      [LogNumLanes+2:0] sp_corrected_q;
  logic      [LogNumLanes+1:0] tw_corrected_q;
  logic      [ CountWidth-1:0] corrected_q;
  logic      [   CountWidth:0] corrected_sum;
  logic      [           31:0] cycles_q;  // counts the result cycle ahead
  logic                        partial_q;
  error_e                      error_q;
  detector_e                   detector_q;
  logic      [            2:0] index_q;

  // The scratchpad and the twiddle store stop reporting from the job's first
  // error, so every report that arrives during the job is counted.
  logic                        take_reports;

  assign take_reports = active_i;

  assign corrected_sum = (CountWidth + 1)'(corrected_q) + (CountWidth + 1)'(sp_corrected_q)
      + (CountWidth + 1)'(tw_corrected_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_slots_q    <= '0;
      ecc_sets_q     <= '0;
      sp_corrected_q <= '0;
      tw_corrected_q <= '0;
      corrected_q    <= '0;
      cycles_q       <= 32'd1;
      partial_q      <= 1'b0;
      error_q        <= ErrNone;
      detector_q     <= DetNone;
      index_q        <= '0;
    end else begin
      sp_corrected_q <= sp_ecc_corrected_i;
      tw_corrected_q <= tw_ecc_corrected_i;
      if (accept_i) begin
        ecc_slots_q <= '0;
        ecc_sets_q  <= '0;
        corrected_q <= '0;
        cycles_q    <= 32'd1;
        partial_q   <= 1'b0;
        error_q     <= ErrNone;
        detector_q  <= DetNone;
        index_q     <= '0;
      end else begin
        // The commit outcome can arrive while recovery drains the DMA
        if (commit_partial_i) begin
          partial_q <= 1'b1;
        end
        if (take_reports) begin
          ecc_slots_q <= ecc_slots_q | sp_ecc_slots_i;
          ecc_sets_q  <= ecc_sets_q | tw_ecc_sets_i;
          corrected_q <= corrected_sum[CountWidth] ? '1 : corrected_sum[CountWidth-1:0];
        end
        if (active_i) begin
          cycles_q <= cycles_q + 32'd1;
          if (error_event_i) begin
            error_q    <= event_error_i;
            detector_q <= event_detector_i;
            index_q    <= event_index_i;
          end
        end
      end
    end
  end

  assign ecc_slots_o = ecc_slots_q;
  assign ecc_sets_o  = ecc_sets_q;

  // RESULT
  // A damaged resident source or set rules out a retry, and so does a commit
  // that has started, because memory may be partly written and may hold an
  // operand of the retry.
  job_result_t result_d;
  logic [7:0] damaged_slots;

  assign damaged_slots = ecc_slots_q & ~dst_mask_i;

  always_comb begin
    result_d               = '0;
    result_d.ecc_corrected = corrected_q;
    result_d.cycles        = cycles_q;
    if (recovering_i) begin
      result_d.error = error_q;
      result_d.detector = detector_q;
      result_d.command = index_q;
      result_d.partial = partial_q || commit_partial_i;
      result_d.slots_invalidated = dst_mask_i | ecc_slots_q;
      result_d.sets_invalidated = ecc_sets_q | param_sets_i;
      result_d.retry_allowed = (error_q == ErrFault) && (damaged_slots == '0) && (ecc_sets_q == '0)
          && !committed_i;
    end
  end

  assign result_o = result_d;

  // ASSERTIONS
  `OND_ASSERT(ResultErrorBeforeRecovery, (finish_i && recovering_i) |-> (error_q != ErrNone))
  `OND_ASSERT(ResultOneError, (error_event_i && active_i) |-> (error_q == ErrNone))
  `OND_ASSERT_KNOWN(ResultKnown, finish_i, result_d)

endmodule
