// Job and command control: validation, command launch, slot tags and the commit
module ond_seq_ctrl
  import ond_pkg::*;
  import ond_seq_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // jobs and results
    input  logic                           job_valid_i,
    output logic                           job_ready_o,
    input  job_t                           job_i,
    input  job_parity_t                    job_parity_i,
    input  logic                           job_fault_i,
    output logic                           result_valid_o,
    output job_result_t                    result_o,
    output logic                           idle_o,
    // DMA
    output logic                           xfer_req_valid_o,
    input  logic                           xfer_req_ready_i,
    output xfer_req_t                      xfer_req_o,
    input  logic                           xfer_done_i,
    input  xfer_status_e                   xfer_status_i,
    input  logic                           ld_valid_i,
    output logic                           param_ld_ready_o,
    input  raw_t         [   NumLanes-1:0] ld_data_i,
    output logic                           dma_abort_o,
    input  logic                           dma_idle_i,
    // staging and commit
    output logic                           stage_clear_o,
    output logic                           commit_o,
    input  logic                           commit_busy_i,
    input  logic                           commit_started_i,     // first AW of the commit issued
    input  logic                           commit_done_i,
    input  xfer_status_e                   commit_status_i,
    input  logic                           commit_partial_i,
    input  logic         [            2:0] commit_command_i,
    // progress watchdog
    output logic                           job_active_o,
    output logic                           watch_o,              // cycles the watchdog counts
    input  logic                           err_progress_i,
    // scratchpad
    output logic                           sp_block_writes_o,
    output logic                           sp_scrub_valid_o,
    output logic         [            7:0] sp_scrub_slots_o,
    input  logic                           sp_scrub_busy_i,
    input  logic         [            7:0] sp_ecc_slots_i,
    input  logic         [LogNumLanes+2:0] sp_ecc_corrected_i,
    // twiddle store
    output logic         [    NumSets-1:0] tw_set_invalidate_o,
    input  param_const_t [    NumSets-1:0] tw_const_i,
    input  logic         [    NumSets-1:0] tw_set_valid_i,
    input  logic         [    NumSets-1:0] tw_ecc_sets_i,
    input  logic         [LogNumLanes+1:0] tw_ecc_corrected_i,
    // address generators
    output logic                           agen_start_o,
    output pass_t                          agen_pass_o,
    output logic                           agen_hold_o,
    output logic                           agen_flush_o,         // clears both copies
    input  logic                           agen_ready_i,
    input  logic                           issue_fire_i,
    input  logic                           issue_last_i,
    // issue pipeline
    output logic                           load_pass_o,
    output logic                           verify_pass_o,
    output logic                           store_enable_o,
    output logic                           credit_reset_o,
    output logic                           const_load_o,
    output coef_t                          job_p_o,
    output coef_t                          job_p_inv_neg_o,
    output coef_t                          job_r2_o,
    // parameter generator
    output logic                           pg_abort_o,
    output logic                           pg_start_o,
    output logic                           pg_set_o,
    output param_block_t                   pg_block_o,
    input  logic                           pg_busy_i,
    input  logic                           pg_done_i,
    input  logic                           pg_ok_i,
    // fault checker
    output logic                           chk_cmd_valid_o,
    input  logic                           chk_cmd_ready_i,
    output chk_cmd_t                       chk_cmd_o,
    input  logic                           chk_idle_i,
    output logic                           chk_set_o,
    output coef_t                          chk_p_o,
    output coef_t                          chk_p_inv_neg_o,
    output log_n_t                         chk_log_n_o,
    input  logic                           chk_abort_i,
    input  detector_e                      chk_detector_i,
    output logic                           chk_clear_o,
    output logic                           err_parity_o
);

  `include "ond_assert.svh"

  localparam int unsigned SlotCount = 1 << SlotIdWidth;
  localparam int unsigned MaxChkCmds = 5;
  localparam int unsigned ChkPtrWidth = 3;
  localparam int unsigned DrainWidth = $clog2(IssueToCommit + 1);

  typedef logic [SlotCount-1:0] slot_mask_t;

  // JOB AND PREPARATION STATE
  logic job_accept;
  logic recovering;
  logic job_active;
  logic finish;
  logic job_idle;
  logic job_load;
  logic job_check;
  logic job_scan;
  logic job_run;
  logic result_stage;
  logic error_window;
  logic prep_check;
  logic prep_wait;
  logic prep_done;
  logic err_event;
  logic end_sent;
  logic param_idle;
  logic param_fail;
  logic recover_drained;
  logic committed_q;
  logic commit_wait_q;

  assign job_ready_o = job_idle && !sp_scrub_busy_i;
  assign job_accept  = job_valid_i && job_ready_o;
  assign idle_o      = job_idle;

  // JOB WORDS AND DESCRIPTOR CHECKS
  logic         [2:0] count_q;
  logic               set_q;
  // n^-1 is folded into the P segment, so the lanes never take it from here
  /* verilator lint_off UNUSEDSIGNAL */
  param_const_t       const_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               start_checker;
  logic               err_parity;
  logic               job_err_parity;
  error_e             check_error;
  logic         [2:0] check_index;
  logic               param_only;
  logic               param_job_q;
  slot_mask_t         dst_mask_q;
  logic         [2:0] prep_index_q;
  logic               prep_advance;
  opcode_e            cmd_opcode;
  slot_id_t           cmd_dst;
  slot_id_t           cmd_src_a;
  slot_id_t           cmd_src_b;
  logic         [5:0] cmd_width;
  domain_e            cmd_domain;
  order_e             cmd_order;
  logic               cmd_set;
  addr_t              cmd_addr;
  logic               transfers;
  logic         [2:0] scan_select;
  opcode_e            scan_opcode;
  addr_t              scan_addr;
  logic         [5:0] scan_width;

  ond_seq_job u_job (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accept_i       (job_accept),
      .job_i          (job_i),
      .job_parity_i   (job_parity_i),
      .load_stage_i   (job_load),
      .check_stage_i  (job_check),
      .parity_en_i    (job_active),
      .tw_const_i     (tw_const_i),
      .tw_set_valid_i (tw_set_valid_i),
      .count_o        (count_q),
      .set_o          (set_q),
      .const_o        (const_q),
      .start_checker_o(start_checker),
      .check_error_o  (check_error),
      .check_index_o  (check_index),
      .param_only_o   (param_only),
      .param_job_o    (param_job_q),
      .dst_mask_o     (dst_mask_q),
      .err_parity_o   (job_err_parity),
      .select_i       (prep_index_q),
      .select_step_i  (prep_advance),
      .opcode_o       (cmd_opcode),
      .dst_o          (cmd_dst),
      .src_a_o        (cmd_src_a),
      .src_b_o        (cmd_src_b),
      .width_o        (cmd_width),
      .domain_o       (cmd_domain),
      .order_o        (cmd_order),
      .cmd_set_o      (cmd_set),
      .addr_o         (cmd_addr),
      .transfers_o    (transfers),
      .scan_select_i  (scan_select),
      .scan_opcode_o  (scan_opcode),
      .scan_addr_o    (scan_addr),
      .scan_width_o   (scan_width)
  );

  // STAGING RANGES
  // Only a job with a LOAD or STORE spends the scan cycles, so jobs on
  // resident slots keep their cycle counts
  logic scan_done;
  logic scan_fail;
  logic [2:0] scan_index;
  logic scan_pass;

  ond_seq_ranges u_ranges (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .accept_i(job_accept),
      .active_i(job_scan),
      .count_i (count_q),
      .log_n_i (const_q.log_n),
      .select_o(scan_select),
      .opcode_i(scan_opcode),
      .addr_i  (scan_addr),
      .width_i (scan_width),
      .done_o  (scan_done),
      .fail_o  (scan_fail),
      .index_o (scan_index)
  );

  assign scan_pass       = job_scan && scan_done && !scan_fail;

  // A fault in the ring manager's copy of the record fields ends the job like
  // a parity error in the sequencer's own copy of the descriptor
  assign err_parity      = job_err_parity || job_fault_i;
  assign err_parity_o    = err_parity;
  assign job_p_o         = const_q.p;
  assign job_p_inv_neg_o = const_q.p_inv_neg;
  assign job_r2_o        = const_q.r2;
  assign const_load_o    = job_check;

  // SLOT TAGS AND SHADOWS
  slot_mask_t                   tag_valid_q;
  slot_mask_t                   tag_domain_q;  // 1 for NTT
  slot_mask_t                   tag_set_q;
  slot_mask_t                   known_q;  // shadow held by the checker for this job
  logic       [    NumSets-1:0] param_sets_q;

  // COMMAND PLAN
  error_e                       tag_error;
  pass_t                        main_pass;
  pass_t                        verify_pass;
  logic                         needs_verify;
  chk_cmd_t   [ MaxChkCmds-1:0] chk_list;
  logic       [ChkPtrWidth-1:0] chk_count;
  logic                         writes_slot;
  domain_e                      dst_domain;
  slot_mask_t                   known_next;
  logic                         need_drain;
  logic                         writer_valid_q;
  slot_id_t                     writer_slot_q;
  opcode_e                      writer_op_q;

  ond_seq_plan u_plan (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (prep_check),
      .opcode_i      (cmd_opcode),
      .dst_i         (cmd_dst),
      .src_a_i       (cmd_src_a),
      .src_b_i       (cmd_src_b),
      .domain_i      (cmd_domain),
      .order_i       (cmd_order),
      .set_i         (set_q),
      .log_n_i       (const_q.log_n),
      .tag_valid_i   (tag_valid_q),
      .tag_domain_i  (tag_domain_q),
      .tag_set_i     (tag_set_q),
      .known_i       (known_q),
      .writer_valid_i(writer_valid_q),
      .writer_slot_i (writer_slot_q),
      .writer_op_i   (writer_op_q),
      .tag_error_o   (tag_error),
      .main_pass_o   (main_pass),
      .verify_pass_o (verify_pass),
      .needs_verify_o(needs_verify),
      .chk_list_o    (chk_list),
      .chk_count_o   (chk_count),
      .writes_slot_o (writes_slot),
      .dst_domain_o  (dst_domain),
      .known_next_o  (known_next),
      .need_drain_o  (need_drain)
  );

  // Registered plan of the prepared command
  pass_t                       main_pass_q;
  pass_t                       verify_pass_q;
  logic                        has_verify_q;
  logic                        verify_done_q;
  chk_cmd_t                    emit_cmd;
  logic      [ChkPtrWidth-1:0] chk_count_q;
  logic      [ChkPtrWidth-1:0] chk_ptr_q;
  logic                        need_drain_q;
  logic                        writes_q;
  opcode_e                     prep_op_q;
  logic                        has_xfer_q;
  logic                        xfer_sent_q;
  xfer_req_t                   xfer_plan_q;

  // EXECUTION TRACKING
  logic      [            1:0] passes_pending_q;
  logic                        cur_writes_q;
  logic                        load_pass_q;
  logic                        verify_active_q;
  logic      [ DrainWidth-1:0] drain_q;
  logic                        drain_done;
  logic                        xfer_valid_q;
  xfer_req_t                   xfer_req_q;
  logic                        xfer_pending_q;
  logic      [            2:0] xfer_index_q;
  logic      [            2:0] exec_index_q;
  logic                        chk_sent;
  logic                        emit;
  logic                        chk_idle_ok;
  logic                        exec_idle;

  assign drain_done = (drain_q == '0) && !((passes_pending_q != '0) && cur_writes_q);
  assign exec_idle  = (passes_pending_q == '0) && !xfer_pending_q && !xfer_valid_q && param_idle;

  // LAUNCH
  logic is_store;
  logic is_param;
  logic xfer_allowed;
  logic launch_verify;
  logic launch_main;
  logic launch_pass;
  logic xfer_fire;
  logic last_command;

  assign is_store     = (prep_op_q == OpStore);
  assign is_param     = (prep_op_q == OpParam);
  assign xfer_allowed = !is_store || drain_done;
  assign xfer_fire    = xfer_valid_q && xfer_req_ready_i;
  assign last_command = ((prep_index_q + 3'd1) == count_q);

  always_comb begin
    launch_verify = 1'b0;
    launch_main   = 1'b0;
    if (job_run && prep_wait) begin
      if (has_verify_q && !verify_done_q) begin
        launch_verify = agen_ready_i && chk_sent;
      end else if (is_param) begin
        launch_main = xfer_sent_q;
      end else begin
        launch_main = agen_ready_i && chk_sent && (!need_drain_q || drain_done)
            && (chk_ptr_q == chk_count_q) && (!has_xfer_q || xfer_sent_q);
      end
    end
  end

  assign launch_pass  = launch_verify || (launch_main && !is_param);
  assign agen_start_o = launch_pass;
  assign agen_pass_o  = launch_verify ? verify_pass_q : main_pass_q;

  // JOB FLOW
  ond_seq_flow #(
      .MaxChkCmds (MaxChkCmds),
      .ChkPtrWidth(ChkPtrWidth)
  ) u_flow (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .accept_i         (job_accept),
      .param_only_i     (param_only),
      .transfers_i      (transfers),
      .check_error_i    (check_error),
      .scan_pass_i      (scan_pass),
      .err_event_i      (err_event),
      .chk_idle_ok_i    (chk_idle_ok),
      .exec_idle_i      (exec_idle),
      .drain_done_i     (drain_done),
      .param_job_i      (param_job_q),
      .end_sent_i       (end_sent),
      .dma_idle_i       (dma_idle_i),
      .pg_busy_i        (pg_busy_i),
      .recover_drained_i(recover_drained),
      .count_i          (count_q),
      .idle_o           (job_idle),
      .active_o         (job_active),
      .load_o           (job_load),
      .check_o          (job_check),
      .scan_o           (job_scan),
      .run_o            (job_run),
      .result_stage_o   (result_stage),
      .recovering_o     (recovering),
      .finish_o         (finish),
      .error_window_o   (error_window),
      .job_active_o     (job_active_o),
      .watch_o          (watch_o),
      .xfer_fire_i      (xfer_fire),
      .is_store_i       (is_store),
      .commit_started_i (commit_started_i),
      .commit_done_i    (commit_done_i),
      .commit_status_i  (commit_status_i),
      .stage_clear_o    (stage_clear_o),
      .commit_o         (commit_o),
      .committed_o      (committed_q),
      .commit_wait_o    (commit_wait_q),
      .launch_main_i    (launch_main),
      .launch_pass_i    (launch_pass),
      .issue_fire_i     (issue_fire_i),
      .chk_sent_i       (chk_sent),
      .passes_idle_i    (passes_pending_q == '0),
      .emit_o           (emit),
      .launch_verify_i  (launch_verify),
      .last_command_i   (last_command),
      .prep_check_o     (prep_check),
      .prep_wait_o      (prep_wait),
      .prep_done_o      (prep_done),
      .prep_index_o     (prep_index_q),
      .prep_advance_o   (prep_advance),
      .main_pass_i      (main_pass),
      .verify_pass_i    (verify_pass),
      .needs_verify_i   (needs_verify),
      .chk_list_i       (chk_list),
      .chk_count_i      (chk_count),
      .need_drain_i     (need_drain),
      .writes_slot_i    (writes_slot),
      .opcode_i         (cmd_opcode),
      .dst_i            (cmd_dst),
      .addr_i           (cmd_addr),
      .width_i          (cmd_width),
      .log_n_i          (const_q.log_n),
      .p_i              (const_q.p),
      .main_pass_o      (main_pass_q),
      .verify_pass_o    (verify_pass_q),
      .has_verify_o     (has_verify_q),
      .verify_done_o    (verify_done_q),
      .emit_cmd_o       (emit_cmd),
      .chk_count_o      (chk_count_q),
      .chk_ptr_o        (chk_ptr_q),
      .need_drain_o     (need_drain_q),
      .writes_o         (writes_q),
      .prep_op_o        (prep_op_q),
      .has_xfer_o       (has_xfer_q),
      .xfer_sent_o      (xfer_sent_q),
      .xfer_plan_o      (xfer_plan_q),
      .writer_valid_o   (writer_valid_q),
      .writer_slot_o    (writer_slot_q),
      .writer_op_o      (writer_op_q)
  );

  // CHECKER COMMANDS
  ond_seq_checker u_checker (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accept_i       (job_accept),
      .job_set_i      (job_i.descriptor.header.set),
      .start_checker_i(start_checker),
      .job_idle_i     (job_idle),
      .result_i       (result_stage),
      .param_job_i    (param_job_q),
      .set_i          (set_q),
      .end_ready_i    (job_run && prep_done && !err_event),
      .emit_i         (emit),
      .emit_cmd_i     (emit_cmd),
      .end_sent_o     (end_sent),
      .cmd_free_o     (chk_sent),
      .idle_ok_o      (chk_idle_ok),
      .tw_const_i     (tw_const_i),
      .tw_set_valid_i (tw_set_valid_i),
      .chk_cmd_valid_o(chk_cmd_valid_o),
      .chk_cmd_ready_i(chk_cmd_ready_i),
      .chk_cmd_o      (chk_cmd_o),
      .chk_idle_i     (chk_idle_i),
      .chk_set_o      (chk_set_o),
      .chk_p_o        (chk_p_o),
      .chk_p_inv_neg_o(chk_p_inv_neg_o),
      .chk_log_n_o    (chk_log_n_o),
      .chk_abort_i    (chk_abort_i),
      .chk_clear_o    (chk_clear_o)
  );

  // PASSES IN FLIGHT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passes_pending_q <= '0;
      cur_writes_q     <= 1'b0;
      load_pass_q      <= 1'b0;
      verify_active_q  <= 1'b0;
      drain_q          <= '0;
      exec_index_q     <= '0;
    end else begin
      if (recovering) begin
        passes_pending_q <= '0;
      end else begin
        passes_pending_q <= passes_pending_q + 2'(launch_pass) - 2'(issue_fire_i && issue_last_i);
      end

      if (launch_pass) begin
        cur_writes_q <= launch_main && writes_q;
        load_pass_q <= launch_main && (prep_op_q == OpLoad);
        verify_active_q <= launch_verify;
      end else if (recovering) begin
        cur_writes_q <= 1'b0;
        load_pass_q <= 1'b0;
        verify_active_q <= 1'b0;
      end

      if (issue_fire_i && issue_last_i && cur_writes_q) begin
        drain_q <= DrainWidth'(IssueToCommit);
      end else if (drain_q != '0) begin
        drain_q <= drain_q - DrainWidth'(1);
      end

      if (job_accept) begin
        exec_index_q <= '0;
      end else if (launch_main) begin
        exec_index_q <= prep_index_q;
      end
    end
  end

  assign load_pass_o   = load_pass_q;
  assign verify_pass_o = verify_active_q;

  // TRANSFERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xfer_valid_q   <= 1'b0;
      xfer_req_q     <= '0;
      xfer_pending_q <= 1'b0;
      xfer_index_q   <= '0;
    end else begin
      if (err_event || recovering) begin
        xfer_valid_q <= 1'b0;
      end else if (xfer_fire) begin
        xfer_valid_q <= 1'b0;
      end else if (job_run && prep_wait && has_xfer_q
                   && !xfer_sent_q && !xfer_valid_q && xfer_allowed
                   && (!has_verify_q || verify_done_q)) begin
        xfer_valid_q <= 1'b1;
        xfer_req_q   <= xfer_plan_q;
      end

      if (xfer_fire && !err_event && !recovering) begin
        xfer_pending_q <= 1'b1;
        xfer_index_q   <= prep_index_q;
      end else if (xfer_done_i || result_stage) begin
        xfer_pending_q <= 1'b0;
      end
    end
  end

  assign xfer_req_valid_o = xfer_valid_q;
  assign xfer_req_o       = xfer_req_q;

  // PARAMETER COMMAND

  ond_seq_param u_param (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (launch_main && is_param),
      .set_i      (cmd_set),
      .flush_i    (err_event || recovering),
      .ld_valid_i (ld_valid_i),
      .ld_ready_o (param_ld_ready_o),
      .ld_data_i  (ld_data_i),
      .xfer_done_i(xfer_done_i),
      .xfer_ok_i  (xfer_status_i == XferOk),
      .pg_start_o (pg_start_o),
      .pg_set_o   (pg_set_o),
      .pg_block_o (pg_block_o),
      .pg_done_i  (pg_done_i),
      .pg_ok_i    (pg_ok_i),
      .idle_o     (param_idle),
      .fail_o     (param_fail)
  );

  // ERRORS, RECOVERY AND ACCOUNTING
  job_result_t               job_result;
  logic                      stop_event;
  logic                      flush;
  slot_mask_t                ecc_slots;
  logic        [NumSets-1:0] ecc_sets;

  ond_seq_account u_account (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .accept_i          (job_accept),
      .active_i          (job_active),
      .check_stage_i     (job_check),
      .error_window_i    (error_window),
      .recovering_i      (recovering),
      .result_i          (result_stage),
      .finish_i          (finish),
      .check_error_i     (check_error),
      .check_index_i     (check_index),
      .chk_abort_i       (chk_abort_i),
      .chk_detector_i    (chk_detector_i),
      .xfer_done_i       (xfer_done_i),
      .xfer_status_i     (xfer_status_i),
      .xfer_pending_i    (xfer_pending_q),
      .xfer_index_i      (xfer_index_q),
      .exec_index_i      (exec_index_q),
      .err_parity_i      (err_parity),
      .param_fail_i      (param_fail),
      .tag_check_i       (prep_check),
      .tag_error_i       (tag_error),
      .prep_index_i      (prep_index_q),
      .err_event_o       (err_event),
      .stop_o            (stop_event),
      .scan_fail_i       (job_scan && scan_done && scan_fail),
      .scan_index_i      (scan_index),
      .commit_done_i     (commit_done_i && commit_wait_q),
      .commit_status_i   (commit_status_i),
      .commit_partial_i  (commit_partial_i),
      .commit_command_i  (commit_command_i),
      .committed_i       (committed_q),
      .err_progress_i    (err_progress_i),
      .dst_mask_i        (dst_mask_q),
      .param_sets_i      (param_sets_q),
      .sp_ecc_slots_i    (sp_ecc_slots_i),
      .tw_ecc_sets_i     (tw_ecc_sets_i),
      .sp_ecc_corrected_i(sp_ecc_corrected_i),
      .tw_ecc_corrected_i(tw_ecc_corrected_i),
      .ecc_slots_o       (ecc_slots),
      .ecc_sets_o        (ecc_sets),
      .result_o          (job_result),
      .sp_scrub_valid_o  (sp_scrub_valid_o),
      .sp_scrub_slots_o  (sp_scrub_slots_o),
      .flush_o           (flush),
      .block_writes_o    (sp_block_writes_o),
      .dma_abort_o       (dma_abort_o),
      .drained_o         (recover_drained)
  );

  assign agen_flush_o   = flush;
  assign pg_abort_o     = flush;
  // Descriptor, range and slot tag errors only need the hold from the next
  // cycle, so they are kept off this path
  assign agen_hold_o    = recovering || stop_event;
  assign store_enable_o = !sp_block_writes_o;
  assign credit_reset_o = (finish && recovering) || job_accept;

  // RESULT REGISTER
  // The result leaves one cycle after the decision, from flops, so that
  // the register file's counters do not see the decision logic. The register
  // follows the accounting until the result state holds it, so the late
  // finish decision does not reach its enable.
  job_result_t result_q;
  logic        result_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_q       <= '0;
    end else begin
      result_valid_q <= finish;
      if (!result_stage) begin
        result_q <= job_result;
      end
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_o       = result_q;

  // SLOT TAGS
  ond_seq_tags u_tags (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .accept_i        (job_accept),
      .plan_i          (prep_check && (tag_error == ErrNone) && !err_event),
      .writes_slot_i   (writes_slot),
      .dst_i           (cmd_dst),
      .dst_domain_i    (dst_domain),
      .set_i           (set_q),
      .known_next_i    (known_next),
      .param_i         (cmd_opcode == OpParam),
      .param_set_i     (cmd_set),
      .fail_i          (finish && recovering),
      .dst_mask_i      (dst_mask_q),
      .ecc_slots_i     (ecc_slots),
      .ecc_sets_i      (ecc_sets),
      .tag_valid_o     (tag_valid_q),
      .tag_domain_o    (tag_domain_q),
      .tag_set_o       (tag_set_q),
      .known_o         (known_q),
      .param_sets_o    (param_sets_q),
      .set_invalidate_o(tw_set_invalidate_o)
  );

  // ASSERTIONS
  `OND_ASSERT(CtrlStartWhenReady, agen_start_o |-> agen_ready_i)
  `OND_ASSERT(CtrlPassesBound, passes_pending_q <= 2'd2)
  `OND_ASSERT(CtrlResultPulse, result_valid_o |=> !result_valid_o)
  `OND_ASSERT(CtrlNoIssueInRecovery, recovering |-> !issue_fire_i)
  `OND_ASSERT(CtrlNoLaunchWithOffer, launch_pass |-> chk_sent)
  `OND_ASSERT(
      CtrlXferHandshake,
      (xfer_req_valid_o && !xfer_req_ready_i && !err_event && !recovering) |=> (xfer_req_valid_o && $stable
      (xfer_req_o)))
  `OND_ASSERT(CtrlVerifyAlone, launch_verify |-> (chk_ptr_q == ChkPtrWidth'(1)))
  `OND_ASSERT(CtrlVerifyOnlyInJob, verify_active_q |-> job_active)
  `OND_ASSERT(CtrlVerifyWritesNothing, verify_active_q |-> !cur_writes_q)
  `OND_ASSERT(CtrlMainAfterList, launch_main && !is_param |-> (chk_ptr_q == chk_count_q))
  `OND_ASSERT(CtrlSuccessNoAbort, (finish && !recovering) |-> !chk_abort_i)
  `OND_ASSERT(CtrlResultHeld, result_valid_q |-> result_stage)
  `OND_ASSERT(CtrlNoRetryAfterCommit, (result_valid_o && committed_q) |-> !result_o.retry_allowed)
  `OND_ASSERT(CtrlCommitBusyInJob, commit_busy_i |-> commit_wait_q)
  `OND_ASSERT_KNOWN(CtrlResultKnown, result_valid_o, result_o)
  `OND_ASSERT_KNOWN(CtrlXferKnown, xfer_req_valid_o, xfer_req_o)

endmodule
