// Job and preparation state machines, checker list release and the commit
module ond_seq_flow
  import ond_pkg::*;
  import ond_seq_pkg::*;
#(
    parameter int unsigned MaxChkCmds  = 5,
    parameter int unsigned ChkPtrWidth = 3
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // job state
    input  logic                           accept_i,
    input  logic                           param_only_i,
    input  logic                           transfers_i,
    input  error_e                         check_error_i,
    input  logic                           scan_pass_i,
    input  logic                           err_event_i,
    input  logic                           chk_idle_ok_i,
    input  logic                           exec_idle_i,
    input  logic                           drain_done_i,
    input  logic                           param_job_i,
    input  logic                           end_sent_i,
    input  logic                           dma_idle_i,
    input  logic                           pg_busy_i,
    input  logic                           recover_drained_i,
    input  logic         [            2:0] count_i,
    output logic                           idle_o,
    output logic                           active_o,
    output logic                           load_o,
    output logic                           check_o,
    output logic                           scan_o,
    output logic                           run_o,
    output logic                           result_stage_o,
    output logic                           recovering_o,
    output logic                           finish_o,
    output logic                           error_window_o,
    output logic                           job_active_o,
    output logic                           watch_o,
    // commit
    input  logic                           xfer_fire_i,
    input  logic                           is_store_i,
    input  logic                           commit_started_i,
    input  logic                           commit_done_i,
    input  xfer_status_e                   commit_status_i,
    output logic                           stage_clear_o,
    output logic                           commit_o,
    output logic                           committed_o,
    output logic                           commit_wait_o,
    // preparation
    input  logic                           launch_main_i,
    input  logic                           launch_pass_i,
    input  logic                           issue_fire_i,
    input  logic                           chk_sent_i,
    input  logic                           passes_idle_i,
    input  logic                           launch_verify_i,
    input  logic                           last_command_i,
    output logic                           emit_o,
    output logic                           prep_check_o,
    output logic                           prep_wait_o,
    output logic                           prep_done_o,
    output logic         [            2:0] prep_index_o,
    output logic                           prep_advance_o,  // prep_index_o steps this cycle
    // command plan
    input  pass_t                          main_pass_i,
    input  pass_t                          verify_pass_i,
    input  logic                           needs_verify_i,
    input  chk_cmd_t     [ MaxChkCmds-1:0] chk_list_i,
    input  logic         [ChkPtrWidth-1:0] chk_count_i,
    input  logic                           need_drain_i,
    input  logic                           writes_slot_i,
    input  opcode_e                        opcode_i,
    input  slot_id_t                       dst_i,
    input  addr_t                          addr_i,
    input  logic         [            5:0] width_i,
    input  log_n_t                         log_n_i,
    input  coef_t                          p_i,
    output pass_t                          main_pass_o,
    output pass_t                          verify_pass_o,
    output logic                           has_verify_o,
    output logic                           verify_done_o,
    output chk_cmd_t                       emit_cmd_o,
    output logic         [ChkPtrWidth-1:0] chk_count_o,
    output logic         [ChkPtrWidth-1:0] chk_ptr_o,
    output logic                           need_drain_o,
    output logic                           writes_o,
    output opcode_e                        prep_op_o,
    output logic                           has_xfer_o,
    output logic                           xfer_sent_o,
    output xfer_req_t                      xfer_plan_o,
    output logic                           writer_valid_o,
    output slot_id_t                       writer_slot_o,
    output opcode_e                        writer_op_o
);

  `include "ond_assert.svh"

  localparam int unsigned ParamWords = 4;
  localparam int unsigned ChkPtrLimit = 1 << ChkPtrWidth;

  typedef enum logic [3:0] {
    JobIdle    = 4'd0,
    JobLoad    = 4'd1,
    JobCheck   = 4'd2,
    JobWaitChk = 4'd3,
    JobRun     = 4'd4,
    JobFinish  = 4'd5,
    JobRecover = 4'd6,
    JobResult  = 4'd7,
    JobScan    = 4'd8,
    JobCommit  = 4'd9
  } job_state_e;

  typedef enum logic [2:0] {
    PrepIdle  = 3'd0,
    PrepCheck = 3'd1,
    PrepEmit  = 3'd2,
    PrepWait  = 3'd3,
    PrepHold  = 3'd4,
    PrepDone  = 3'd5
  } prep_state_e;

  // STATE
  job_state_e                    job_state_q;
  job_state_e                    job_state_d;
  prep_state_e                   prep_state_q;
  prep_state_e                   prep_state_d;
  logic                          recovering;
  logic                          emit;
  logic        [ChkPtrWidth-1:0] emit_limit;
  logic                          verify_over;
  logic                          list_clear;
  logic        [            1:0] list_groups;
  logic        [            1:0] list_tail;
  logic                          staged_q;  // a STORE of the job is in staging
  logic                          committed_q;
  logic                          commit_wait_q;

  logic        [            2:0] prep_index_q;
  logic                          prep_advance;
  pass_t                         main_pass_q;
  pass_t                         verify_pass_q;
  logic                          has_verify_q;
  logic                          verify_done_q;
  chk_cmd_t    [ MaxChkCmds-1:0] chk_list_q;
  chk_cmd_t    [ChkPtrLimit-1:0] chk_list_read;  // pointers past the list read zero
  logic        [ChkPtrWidth-1:0] chk_count_q;
  logic        [ChkPtrWidth-1:0] chk_ptr_q;
  logic                          need_drain_q;
  logic        [            1:0] groups_q;
  logic        [            1:0] main_tail_q;
  logic                          writes_q;
  opcode_e                       prep_op_q;
  logic                          has_xfer_q;
  logic                          xfer_sent_q;
  xfer_req_t                     xfer_plan_q;
  logic                          writer_valid_q;
  slot_id_t                      writer_slot_q;
  opcode_e                       writer_op_q;

  assign recovering = (job_state_q == JobRecover);
  assign idle_o = (job_state_q == JobIdle);
  assign active_o = (job_state_q != JobIdle);
  assign load_o = (job_state_q == JobLoad);
  assign check_o = (job_state_q == JobCheck);
  assign scan_o = (job_state_q == JobScan);
  assign run_o = (job_state_q == JobRun);
  assign result_stage_o = (job_state_q == JobResult);
  assign recovering_o = recovering;
  assign finish_o = (job_state_q != JobResult) && (job_state_d == JobResult);
  assign error_window_o = job_state_q inside {JobCheck, JobScan, JobWaitChk, JobRun, JobFinish,
                                              JobCommit};

  assign prep_check_o = (prep_state_q == PrepCheck);
  assign prep_wait_o = (prep_state_q == PrepWait);
  assign prep_done_o = (prep_state_q == PrepDone);

  // LANE GROUPS
  // Every evaluation holds one group, a layer evaluation holds both during
  // the first layer, and the rest hold theirs to the end of the pass or past it
  always_comb begin
    list_groups = '0;
    list_tail   = '0;
    for (int unsigned index = 0; index < MaxChkCmds; index++) begin
      if ((ChkPtrWidth'(index) < chk_count_i)
          && (chk_list_i[index].op inside {ChkEval, ChkCompareEval, ChkStoreEval})) begin
        if ((chk_list_i[index].port == TapPortRead) && (chk_list_i[index].halves == 2'b11)) begin
          list_groups = list_groups + 2'd2;
        end else begin
          list_groups = list_groups + 2'd1;
          list_tail   = list_tail + 2'd1;
        end
      end
    end
  end

  // CHECKER LIST EMISSION
  // A command with a verify pass sends only its first checker command ahead
  // of it. The rest waits until the verify pass has issued its last group
  // and the checker is idle, because the checker would otherwise bind a
  // second stream to the verify pass or run out of lane groups.
  assign emit_limit = (has_verify_q && !verify_done_q) ? ChkPtrWidth'(1) : chk_count_q;
  assign verify_over = has_verify_q && verify_done_q && passes_idle_i && chk_idle_ok_i
      && (chk_ptr_q != chk_count_q);
  // Command 0 is prepared while ChkStart runs; its list leaves once the
  // checker is idle again
  assign emit = (prep_state_q == PrepEmit) && chk_sent_i && !err_event_i && list_clear
      && ((job_state_q == JobRun) || ((job_state_q == JobWaitChk) && chk_idle_ok_i));
  assign emit_o = emit;

  // LIST RELEASE
  // The first command of a list waits until the running pass has sent its
  // first taps, because the checker starts a queued stream together with
  // the running one when their halves differ. It also waits for an idle
  // checker when the lane groups still held by the previous command and
  // those of this list would exceed the two the checker has.
  localparam int unsigned TapGuard = WriteDelay + 2;
  localparam int unsigned GuardWidth = $clog2(TapGuard + 1);

  logic                  first_issue_q;
  logic [GuardWidth-1:0] tap_guard_q;
  logic [           1:0] tail_q;

  assign list_clear = (chk_ptr_q != '0) || (!first_issue_q && (tap_guard_q == '0)
      && (chk_idle_ok_i || ({1'b0, tail_q} + {1'b0, groups_q} <= 3'd2)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_issue_q <= 1'b0;
      tap_guard_q   <= '0;
      tail_q        <= '0;
    end else begin
      if (launch_pass_i) begin
        first_issue_q <= 1'b1;
      end else if (issue_fire_i || recovering) begin
        first_issue_q <= 1'b0;
      end

      if (first_issue_q && issue_fire_i) begin
        tap_guard_q <= GuardWidth'(TapGuard);
      end else if (tap_guard_q != '0) begin
        tap_guard_q <= tap_guard_q - GuardWidth'(1);
      end

      if (launch_verify_i) begin
        tail_q <= 2'd1;
      end else if (launch_main_i) begin
        tail_q <= main_tail_q;
      end else if (chk_idle_ok_i || (job_state_q == JobIdle)) begin
        tail_q <= '0;
      end
    end
  end

  // JOB STATE MACHINE
  always_comb begin
    job_state_d = job_state_q;
    unique case (job_state_q)
      JobIdle: begin
        if (accept_i) begin
          job_state_d = JobLoad;
        end
      end
      JobLoad:   job_state_d = JobCheck;
      JobCheck: begin
        if (param_only_i) begin
          job_state_d = JobRun;
        end else if (transfers_i) begin
          job_state_d = JobScan;
        end else begin
          job_state_d = JobWaitChk;
        end
      end
      JobScan: begin
        if (scan_pass_i) begin
          job_state_d = JobWaitChk;
        end
      end
      JobWaitChk: begin
        if (chk_idle_ok_i) begin
          job_state_d = JobRun;
        end
      end
      JobRun: begin
        if ((prep_state_q == PrepDone) && exec_idle_i) begin
          job_state_d = JobFinish;
        end
      end
      JobFinish: begin
        if (drain_done_i && (param_job_i || (end_sent_i && chk_idle_ok_i))) begin
          job_state_d = staged_q ? JobCommit : JobResult;
        end
      end
      JobCommit: begin
        if (commit_done_i && (commit_status_i == XferOk)) begin
          job_state_d = JobResult;
        end
      end
      JobRecover: begin
        // The result may go out while the scrub still runs, because no job is
        // taken until it ends; the record write then overlaps the scrub.
        if (dma_idle_i && !pg_busy_i && recover_drained_i && !commit_wait_q) begin
          job_state_d = JobResult;
        end
      end
      JobResult: job_state_d = JobIdle;
      default:   job_state_d = JobIdle;
    endcase
    if (err_event_i) begin
      job_state_d = JobRecover;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_state_q <= JobIdle;
    end else begin
      job_state_q <= job_state_d;
    end
  end

  // COMMIT
  // The staged STOREs are written once every command has finished, every
  // compare has passed and the checker is idle. A job that staged nothing
  // gives its result without the commit.
  assign commit_o      = (job_state_q == JobFinish) && (job_state_d == JobCommit);
  assign stage_clear_o = accept_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q      <= 1'b0;
      committed_q   <= 1'b0;
      commit_wait_q <= 1'b0;
    end else begin
      if (accept_i) begin
        staged_q    <= 1'b0;
        committed_q <= 1'b0;
      end else begin
        if (xfer_fire_i && is_store_i) begin
          staged_q <= 1'b1;
        end
        if (commit_started_i) begin
          committed_q <= 1'b1;
        end
      end
      if (commit_o) begin
        commit_wait_q <= 1'b1;
      end else if (commit_done_i) begin
        commit_wait_q <= 1'b0;
      end
    end
  end

  assign committed_o = committed_q;
  assign commit_wait_o = commit_wait_q;
  assign job_active_o = active_o && (job_state_q != JobResult);
  assign watch_o = job_state_q inside {JobLoad, JobCheck, JobScan, JobWaitChk, JobRun, JobFinish,
                                       JobCommit};

  // PREPARATION STATE MACHINE
  always_comb begin
    prep_state_d = prep_state_q;
    unique case (prep_state_q)
      PrepIdle: begin
        if (((job_state_q == JobCheck) && (check_error_i == ErrNone)
             && (param_only_i || !transfers_i)) || scan_pass_i) begin
          prep_state_d = PrepCheck;
        end
      end
      PrepCheck: prep_state_d = (chk_count_i == '0) ? PrepWait : PrepEmit;
      PrepEmit: begin
        if (emit && ((chk_ptr_q + 3'd1) == emit_limit)) begin
          prep_state_d = PrepWait;
        end
      end
      PrepWait: begin
        if (verify_over) begin
          prep_state_d = PrepEmit;
        end else if (launch_main_i) begin
          if (last_command_i) begin
            prep_state_d = PrepDone;
          end else if (has_xfer_q) begin
            prep_state_d = PrepHold;
          end else begin
            prep_state_d = PrepCheck;
          end
        end
      end
      PrepHold: begin
        if (exec_idle_i) begin
          prep_state_d = PrepCheck;
        end
      end
      PrepDone:  ;
      default:   prep_state_d = PrepIdle;
    endcase
    if (err_event_i || recovering || (job_state_q == JobResult)) begin
      prep_state_d = PrepIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_state_q   <= PrepIdle;
      prep_index_q   <= '0;
      main_pass_q    <= '0;
      verify_pass_q  <= '0;
      has_verify_q   <= 1'b0;
      verify_done_q  <= 1'b0;
      chk_list_q     <= '0;
      chk_count_q    <= '0;
      chk_ptr_q      <= '0;
      need_drain_q   <= 1'b0;
      groups_q       <= '0;
      main_tail_q    <= '0;
      writes_q       <= 1'b0;
      prep_op_q      <= OpInvalid;
      has_xfer_q     <= 1'b0;
      xfer_sent_q    <= 1'b0;
      xfer_plan_q    <= '0;
      writer_valid_q <= 1'b0;
      writer_slot_q  <= '0;
      writer_op_q    <= OpInvalid;
    end else begin
      prep_state_q <= prep_state_d;

      if (accept_i) begin
        prep_index_q   <= '0;
        writer_valid_q <= 1'b0;
      end

      if (prep_state_q == PrepCheck) begin
        main_pass_q         <= main_pass_i;
        verify_pass_q       <= verify_pass_i;
        has_verify_q        <= needs_verify_i;
        verify_done_q       <= 1'b0;
        chk_list_q          <= chk_list_i;
        chk_count_q         <= chk_count_i;
        chk_ptr_q           <= '0;
        need_drain_q        <= need_drain_i;
        groups_q            <= list_groups;
        main_tail_q         <= list_tail;
        writes_q            <= writes_slot_i;
        prep_op_q           <= opcode_i;
        has_xfer_q          <= opcode_i inside {OpLoad, OpStore, OpParam};
        xfer_sent_q         <= 1'b0;

        xfer_plan_q.addr    <= addr_i;
        xfer_plan_q.command <= prep_index_q;
        xfer_plan_q.width   <= width_i;
        xfer_plan_q.count   <= (PosWidth + 1)'(1) << log_n_i;
        xfer_plan_q.p       <= p_i;
        unique case (opcode_i)
          OpStore: xfer_plan_q.kind <= XferStore;
          OpParam: begin
            xfer_plan_q.kind  <= XferParam;
            xfer_plan_q.width <= 6'd32;
            xfer_plan_q.count <= (PosWidth + 1)'(ParamWords);
            xfer_plan_q.p     <= '1;
          end
          default: xfer_plan_q.kind <= XferLoad;
        endcase

        if (writes_slot_i) begin
          writer_valid_q <= 1'b1;
          writer_slot_q  <= dst_i;
          writer_op_q    <= opcode_i;
        end
      end

      if (emit) begin
        chk_ptr_q <= chk_ptr_q + 3'd1;
      end

      if (launch_verify_i) begin
        verify_done_q <= 1'b1;
      end

      if (xfer_fire_i) begin
        xfer_sent_q <= 1'b1;
      end

      if (prep_advance) begin
        prep_index_q <= prep_index_q + 3'd1;
      end
    end
  end

  assign prep_advance = (prep_state_q != PrepCheck) && (prep_state_d == PrepCheck)
      && (job_state_q == JobRun);
  assign prep_index_o   = prep_index_q;
  assign prep_advance_o = prep_advance;
  assign main_pass_o    = main_pass_q;
  assign verify_pass_o  = verify_pass_q;
  assign has_verify_o   = has_verify_q;
  assign verify_done_o  = verify_done_q;
  assign chk_list_read[MaxChkCmds-1:0] = chk_list_q;
  assign chk_list_read[ChkPtrLimit-1:MaxChkCmds] = '0;
  assign emit_cmd_o     = chk_list_read[chk_ptr_q];
  assign chk_count_o    = chk_count_q;
  assign chk_ptr_o      = chk_ptr_q;
  assign need_drain_o   = need_drain_q;
  assign writes_o       = writes_q;
  assign prep_op_o      = prep_op_q;
  assign has_xfer_o     = has_xfer_q;
  assign xfer_sent_o    = xfer_sent_q;
  assign xfer_plan_o    = xfer_plan_q;
  assign writer_valid_o = writer_valid_q;
  assign writer_slot_o  = writer_slot_q;
  assign writer_op_o    = writer_op_q;

  // ASSERTIONS
  `OND_ASSERT(FlowAcceptWhenIdle, accept_i |-> (job_state_q == JobIdle))
  `OND_ASSERT(FlowPrepIndexInRange, (prep_state_q != PrepIdle) |-> (prep_index_q < count_i))
  `OND_ASSERT(
      FlowCommitWhenClean,
      commit_o |-> chk_idle_ok_i && drain_done_i && exec_idle_i && end_sent_i && !err_event_i)
  `OND_ASSERT(FlowCommitOnce, commit_o |-> !committed_q && !commit_wait_q)
  `OND_ASSERT(FlowResultAfterCommit, (finish_o && staged_q && !recovering) |-> commit_done_i)
  `OND_ASSERT_KNOWN(FlowStateKnown, 1'b1, job_state_q)

endmodule
