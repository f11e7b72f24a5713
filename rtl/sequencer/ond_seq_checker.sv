// Checker command register, checker set and the preparation between jobs
module ond_seq_checker
  import ond_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // job control
    input  logic                       accept_i,
    input  logic                       job_set_i,        // set of the offered job
    input  logic                       start_checker_i,
    input  logic                       job_idle_i,
    input  logic                       result_i,         // result state
    input  logic                       param_job_i,
    input  logic                       set_i,            // set of the held job
    input  logic                       end_ready_i,      // last command launched, no error
    input  logic                       emit_i,
    input  chk_cmd_t                   emit_cmd_i,
    output logic                       end_sent_o,
    output logic                       cmd_free_o,       // register empty or emptied now
    output logic                       idle_ok_o,        // checker idle, nothing queued
    // constants of the checker's set
    input  param_const_t [NumSets-1:0] tw_const_i,
    input  logic         [NumSets-1:0] tw_set_valid_i,
    // fault checker
    output logic                       chk_cmd_valid_o,
    input  logic                       chk_cmd_ready_i,
    output chk_cmd_t                   chk_cmd_o,
    input  logic                       chk_idle_i,
    output logic                       chk_set_o,
    output coef_t                      chk_p_o,
    output coef_t                      chk_p_inv_neg_o,
    output log_n_t                     chk_log_n_o,
    input  logic                       chk_abort_i,
    output logic                       chk_clear_o
);

  `include "ond_assert.svh"

  localparam chk_cmd_t ChkStartCmd = '{
      op: ChkStart,
      port: TapPortRead,
      halves: 2'b00,
      dst: '0,
      a: '0,
      b: '0
  };
  localparam chk_cmd_t ChkEndCmd = '{
      op: ChkEnd,
      port: TapPortRead,
      halves: 2'b00,
      dst: '0,
      a: '0,
      b: '0
  };

  logic chk_valid_q;
  chk_cmd_t chk_cmd_q;
  logic chk_accept_q;

  // CHECKER SET
  // The set and constants are valid from the accept cycle. The checker
  // takes p, -p^-1 and log2 n of the set.
  logic chk_set;
  logic chk_set_q;
  logic start_now;
  /* verilator lint_off UNUSEDSIGNAL */
  param_const_t chk_const;
  /* verilator lint_on UNUSEDSIGNAL */

  assign chk_set         = start_now ? job_set_i : chk_set_q;
  assign chk_const       = tw_const_i[chk_set];
  assign chk_set_o       = chk_set;
  assign chk_p_o         = chk_const.p;
  assign chk_p_inv_neg_o = chk_const.p_inv_neg;
  assign chk_log_n_o     = chk_const.log_n;

  // JOB END
  // ChkEnd queues behind the last command's compare, so the checker's idle
  // covers both
  logic end_sent_q;
  logic send_end;

  assign send_end = end_ready_i && !param_job_i && !end_sent_q && !chk_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_sent_q <= 1'b0;
    end else if (accept_i) begin
      end_sent_q <= 1'b0;
    end else if (send_end) begin
      end_sent_q <= 1'b1;
    end
  end

  assign end_sent_o = end_sent_q;

  // PREPARATION
  // After each result the checker is started again for the set of the job
  // that ended, so that a following job on the same set finds it idle with
  // a fresh secret. Any other job drops the preparation: the checker is
  // cleared in the cycle after its accept and only then moved to the new
  // set, because a table read of the old set must not be checked against
  // the new modulus. A held detection is never cleared there.
  logic prepare_pending_q;
  logic prepared_q;
  logic prepare_now;
  logic prepare_void;
  logic prepared_match;
  logic switch_q;
  logic restart_q;

  assign prepare_now = prepare_pending_q && job_idle_i && !accept_i && tw_set_valid_i[set_i];
  assign prepared_match = prepared_q && start_checker_i && (job_set_i == chk_set_q);
  assign prepare_void = accept_i && prepared_q && !prepared_match;
  assign start_now = accept_i && start_checker_i && !prepared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prepare_pending_q <= 1'b0;
      prepared_q        <= 1'b0;
      switch_q          <= 1'b0;
      restart_q         <= 1'b0;
      chk_set_q         <= 1'b0;
    end else begin
      prepare_pending_q <= result_i && !param_job_i;
      switch_q          <= prepare_void;
      restart_q         <= prepare_void && start_checker_i;
      if (accept_i || result_i) begin
        prepared_q <= 1'b0;
      end else if (prepare_now) begin
        prepared_q <= 1'b1;
      end
      if (start_now) begin
        chk_set_q <= job_set_i;
      end else if (prepare_now || switch_q) begin
        chk_set_q <= set_i;
      end
    end
  end

  // COMMAND REGISTER
  // ChkStart is offered in the accept cycle itself, ahead of the descriptor
  // checks, and held in the register only if the checker does not take it at
  // once. A job that then fails its checks only clears the checker. A command
  // already offered stays until it is taken, even in recovery, and is
  // withdrawn only with a clear.
  logic void_clear;

  assign void_clear = switch_q && !chk_abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_valid_q  <= 1'b0;
      chk_cmd_q    <= '0;
      chk_accept_q <= 1'b0;
    end else begin
      chk_accept_q <= chk_cmd_valid_o && chk_cmd_ready_i;
      if (restart_q || prepare_now) begin
        chk_valid_q <= 1'b1;
        chk_cmd_q   <= ChkStartCmd;
      end else if (result_i || prepare_void) begin
        chk_valid_q <= 1'b0;
      end else if (start_now) begin
        chk_valid_q <= !chk_cmd_ready_i;
        chk_cmd_q   <= ChkStartCmd;
      end else if (send_end) begin
        chk_valid_q <= 1'b1;
        chk_cmd_q   <= ChkEndCmd;
      end else if (emit_i) begin
        chk_valid_q <= 1'b1;
        chk_cmd_q   <= emit_cmd_i;
      end else if (chk_cmd_ready_i) begin
        chk_valid_q <= 1'b0;
      end
    end
  end

  assign chk_cmd_valid_o = chk_valid_q || start_now;
  assign chk_cmd_o       = chk_valid_q ? chk_cmd_q : ChkStartCmd;
  assign chk_clear_o     = result_i || void_clear;
  assign cmd_free_o      = !chk_valid_q || chk_cmd_ready_i;
  assign idle_ok_o       = chk_idle_i && !chk_valid_q && !chk_accept_q;

  // ASSERTIONS
  `OND_ASSERT(
      CheckerHandshake,
      (chk_cmd_valid_o && !chk_cmd_ready_i && !chk_clear_o && !prepare_void) |=> (chk_cmd_valid_o && $stable
      (chk_cmd_o)))
  `OND_ASSERT(CheckerPreparedOnlyIdle, prepared_q |-> job_idle_i)
  `OND_ASSERT(CheckerEmitIntoFree, emit_i |-> cmd_free_o)
  `OND_ASSERT_KNOWN(CheckerCmdKnown, chk_cmd_valid_o, chk_cmd_o)

endmodule
