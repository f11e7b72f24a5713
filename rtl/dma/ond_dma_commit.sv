// Commit of the staged STOREs of a job: walks the staged list and reports the outcome
`include "ond_assert.svh"

module ond_dma_commit
  import ond_pkg::*;
#(
    localparam int unsigned BitCountWidth   = PosWidth + 1 + 6,
    localparam int unsigned BeatCountWidth  = BitCountWidth - 3 - LogBeatBytes + 1,
    localparam int unsigned EntryIndexWidth = $clog2(MaxCommands + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic commit_i,
    input logic abort_i,
    // staged list
    input logic [EntryIndexWidth-1:0] entries_i,
    input logic [EntryIndexWidth-1:0] entries_copy_i,
    output logic [2:0] entry_index_o,
    output logic [2:0] start_index_o,  // entry of the next burst start
    input xfer_req_t entry_i,
    input xfer_req_t entry_copy_i,
    input logic staged_bad_i,
    input logic read_done_i,
    input logic pointer_error_i,
    output logic read_start_o,
    output logic read_enable_o,
    input logic beat_valid_i,
    input logic beat_double_i,
    output logic beat_pop_o,  // read-back pass
    // burst generator copies
    output logic burst_start_o,
    input logic burst_valid_i,
    input logic burst_valid_copy_i,
    input logic burst_pending_i,
    input logic burst_pending_copy_i,
    input logic [BeatCountWidth-1:0] burst_beats_i,
    input logic [BeatCountWidth-1:0] burst_beats_copy_i,
    // write side
    input logic store_detect_i,
    input logic count_mismatch_i,
    input logic b_error_i,
    input logic [1:0] b_error_resp_i,
    input logic [2:0] b_error_command_i,
    input logic strobe_sent_i,
    input logic store_busy_i,
    input logic store_active_i,  // a STORE burst is open
    input logic [2:0] store_command_i,
    input logic store_aw_valid_i,
    // outcome
    output logic busy_o,
    output logic started_o,  // first AW issued
    output logic issue_o,  // bursts may be taken
    output logic stop_o,
    output logic detect_o,
    output logic done_o,
    output xfer_status_e status_o,
    output logic partial_o,
    output logic [2:0] command_o
);

  typedef enum logic [2:0] {
    CommitIdle,
    CommitCheck,
    CommitNext,
    CommitSetup,
    CommitIssue,
    CommitDrain
  } commit_state_e;

  // STATE
  commit_state_e       state_q;
  commit_state_e       state_d;
  logic          [2:0] index_q;
  logic          [2:0] index_d;
  logic                stopped_q;
  logic                written_q;
  logic                bus_error_q;
  xfer_status_e        status_q;
  logic          [2:0] command_q;
  logic                busy;
  logic                entry_disagree;
  logic                burst_disagree;
  logic                detect;
  logic                event_now;
  xfer_status_e        event_status;
  logic          [2:0] event_command;
  logic                list_end;
  logic                drained;
  logic                done_d;
  logic                state_error;
  logic                unexplained;
  logic                index_error;
  commit_state_e       state_copy_q;  // inverted
  commit_state_e       state_copy;
  logic          [2:0] index_copy_q;  // inverted
  logic                halt;
  logic                advance;
  logic                check_double_q;
  logic                checked;

  assign busy = (state_q != CommitIdle) || (state_copy != CommitIdle);
  assign list_end = ({1'b0, index_q} >= (EntryIndexWidth + 1)'(entries_i))
      || (index_q >= 3'(MaxCommands));
  assign entry_disagree = (entries_i != entries_copy_i)
      || ((state_q == CommitNext) && !list_end && (entry_i != entry_copy_i));
  assign burst_disagree = ((state_q == CommitSetup) || (state_q == CommitIssue))
      && ((burst_valid_i != burst_valid_copy_i) || (burst_pending_i != burst_pending_copy_i)
          || ((state_q == CommitIssue) && (burst_beats_i != burst_beats_copy_i)));
  assign drained = !store_busy_i;

  // A commit with a bad staged beat sends nothing. One that finishes
  // without reading every staged beat has lost count somewhere.
  assign detect = busy
      && (store_detect_i || count_mismatch_i || pointer_error_i || entry_disagree || state_error
          || index_error || burst_disagree
          || ((state_q == CommitNext) && (index_q == '0) && staged_bad_i) || check_double_q
          || ((state_q == CommitDrain) && drained && !stopped_q && !read_done_i));

  // FIRST EVENT
  // Every stop records a status other than XferOk in the same cycle, so a
  // stop without one can only come from a flip and counts as a detection.
  assign unexplained = busy && stopped_q && (status_q == XferOk);

  always_comb begin
    event_now     = 1'b0;
    event_status  = XferOk;
    event_command = store_active_i ? store_command_i : entry_i.command;
    if (unexplained) begin
      event_now    = 1'b1;
      event_status = XferMismatch;
    end else if (busy && !stopped_q) begin
      if (detect) begin
        event_now    = 1'b1;
        event_status = XferMismatch;
      end else if (b_error_i) begin
        event_now     = 1'b1;
        event_status  = (b_error_resp_i == AxiRespDecErr) ? XferDecErr : XferSlvErr;
        event_command = b_error_command_i;
      end else if (abort_i) begin
        event_now    = 1'b1;
        event_status = XferAborted;
      end
    end
  end

  // WALK
  // The state and the list index are held twice, the copies inverted and
  // stepped from their own values. A disagreement is a detection, and both
  // then go to the drain state so that the commit still ends.
  function automatic commit_state_e walk_next(commit_state_e state, logic start, logic stop,
                                              logic read_back, logic at_end, logic pending,
                                              logic quiet);
    unique case (state)
      CommitIdle:  return start ? CommitCheck : CommitIdle;
      CommitCheck: return stop ? CommitDrain : (read_back ? CommitNext : CommitCheck);
      CommitNext:  return (stop || at_end) ? CommitDrain : CommitSetup;
      CommitSetup: return stop ? CommitDrain : CommitIssue;
      CommitIssue: return stop ? CommitDrain : (pending ? CommitIssue : CommitNext);
      CommitDrain: return quiet ? CommitIdle : CommitDrain;
      default:     return CommitDrain;
    endcase
  endfunction

  assign state_copy  = commit_state_e'(~state_copy_q);
  assign halt        = stopped_q || event_now;
  assign advance     = (state_q == CommitIssue) && !halt && !burst_pending_i;
  assign state_error = (state_q != state_copy);
  assign index_error = (index_q != ~index_copy_q);

  always_comb begin
    state_d       = walk_next(state_q, commit_i, halt, checked, list_end, burst_pending_i, drained);
    index_d       = index_q;
    done_d        = (state_q == CommitDrain) && (state_copy == CommitDrain) && drained;
    burst_start_o = (state_q == CommitNext) && !halt && !list_end && !state_error;
    if ((state_q == CommitIdle) && commit_i) begin
      index_d = '0;
    end else if (advance) begin
      index_d = index_q + 3'd1;
    end
    if (state_error) begin
      state_d = CommitDrain;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_copy_q <= commit_state_e'(~CommitIdle);
      index_copy_q <= '1;
    end else begin
      state_copy_q <= commit_state_e'(~(state_error ? CommitDrain : walk_next(
          state_copy, commit_i, halt, checked, list_end, burst_pending_i, drained
      )));
      if ((state_copy == CommitIdle) && commit_i) begin
        index_copy_q <= '1;
      end else if ((state_copy == CommitIssue) && !halt && !burst_pending_i) begin
        index_copy_q <= ~(~index_copy_q + 3'd1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= CommitIdle;
      index_q     <= '0;
      stopped_q   <= 1'b0;
      written_q   <= 1'b0;
      bus_error_q <= 1'b0;
      status_q    <= XferOk;
      command_q   <= '0;
    end else begin
      state_q <= state_d;
      index_q <= index_d;
      if (commit_i && !busy) begin
        stopped_q   <= 1'b0;
        written_q   <= 1'b0;
        bus_error_q <= 1'b0;
        status_q    <= XferOk;
        command_q   <= '0;
      end else begin
        if (event_now) begin
          stopped_q <= 1'b1;
          status_q  <= event_status;
          command_q <= event_command;
        end
        if (busy && b_error_i) begin
          bus_error_q <= 1'b1;
        end
        if (busy && strobe_sent_i) begin
          written_q <= 1'b1;
        end
      end
    end
  end

  // READ-BACK CHECK
  // Before the first AW every staged beat is read once and decoded, one beat
  // a cycle, and the reads then start again from the first beat for the
  // bursts. The double error flag is registered before it stops the commit
  // to keep the decoder off the stop path, so the pass ends one cycle after
  // its last beat.
  assign beat_pop_o = (state_q == CommitCheck) && !stopped_q && beat_valid_i;
  assign checked = (state_q == CommitCheck) && read_done_i && !check_double_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_double_q <= 1'b0;
    end else begin
      check_double_q <= beat_pop_o && beat_double_i;
    end
  end

  // COMMIT START
  // The flag is cleared whenever the commit is idle, so a state flip that
  // makes an idle commit look busy never reports a stale start and never
  // costs the running job its retry.
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= busy && (started_q || store_aw_valid_i);
    end
  end

  // OUTCOME
  logic               done_q;
  xfer_status_e       done_status_q;
  logic               done_partial_q;
  logic         [2:0] done_command_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q         <= 1'b0;
      done_status_q  <= XferOk;
      done_partial_q <= 1'b0;
      done_command_q <= '0;
    end else begin
      done_q <= done_d;
      if (done_d) begin
        done_status_q <= event_now ? event_status : status_q;
        done_partial_q <= bus_error_q || b_error_i
            || ((stopped_q || event_now) && (written_q || strobe_sent_i));
        done_command_q <= event_now ? event_command : command_q;
      end
    end
  end

  assign entry_index_o = index_q;
  assign start_index_o = (state_q == CommitIssue) ? index_q + 3'd1 : index_q;
  // The staging reads are held at their start while the commit is idle, so
  // commit_i, which arrives late from the checker, never reaches them.
  assign read_start_o  = !busy || (checked && !halt);
  assign read_enable_o = busy && !stopped_q;
  assign busy_o        = busy;
  assign started_o     = busy && (started_q || store_aw_valid_i);
  assign issue_o       = (state_q == CommitIssue) && !stopped_q;
  assign stop_o        = stopped_q;
  assign detect_o      = (detect && !stopped_q) || unexplained;
  assign done_o        = done_q;
  assign status_o      = done_status_q;
  assign partial_o     = done_partial_q;
  assign command_o     = done_command_q;

  // ASSERTIONS
  `OND_ASSERT(CommitOnlyWhenIdle, commit_i |-> !busy)
  `OND_ASSERT(CommitDoneAfterBusy, done_o |-> $past(busy))
  `OND_ASSERT(CommitNoStartWhenStopped, burst_start_o |-> !stopped_q)
  `OND_ASSERT(CommitNoAwBeforeCheck,
              store_aw_valid_i |-> !(state_q inside {CommitIdle, CommitCheck}))

endmodule
