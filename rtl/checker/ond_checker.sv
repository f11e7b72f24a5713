// Fault checker: per-job root r, evaluation lanes, slot shadows, detectors
`include "ond_assert.svh"

module ond_checker
  import ond_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // entropy
    input  logic                            entropy_valid_i,
    output logic                            entropy_ready_o,
    output logic                            entropy_wait_o,      // a job start waits for a word
    // verilator lint_off UNUSEDSIGNAL
    // Only the low log2 n bits of a word form the secret.
    input  logic         [EntropyWidth-1:0] entropy_data_i,
    // verilator lint_on UNUSEDSIGNAL
    // commands from the sequencer, executed in order
    input  logic                            cmd_valid_i,
    output logic                            cmd_ready_o,
    input  chk_cmd_t                        cmd_i,
    output logic                            idle_o,              // every accepted command done
    // parameters of the job's set
    input  logic                            set_i,
    input  coef_t                           p_i,
    input  coef_t                           p_inv_neg_i,
    input  log_n_t                          log_n_i,
    // table reads for r
    output logic                            tw_rd_valid_o,
    input  logic                            tw_rd_ready_i,
    output logic                            tw_rd_set_o,
    output table_index_t                    tw_rd_index_o,
    input  logic                            tw_rd_data_valid_i,
    input  operand_t                        tw_rd_data_i,
    // taps: lane inputs x and y, lane outputs 0 and 1
    input  chk_tap_t                        tap_rd_i,
    input  operand_t     [    NumLanes-1:0] tap_rd_data0_i,
    input  operand_t     [    NumLanes-1:0] tap_rd_data1_i,
    input  chk_tap_t                        tap_wr_i,
    input  operand_t     [    NumLanes-1:0] tap_wr_data0_i,
    input  operand_t     [    NumLanes-1:0] tap_wr_data1_i,
    // detector inputs
    input  logic                            det_scratch_ecc_i,
    input  logic                            det_twiddle_ecc_i,
    input  logic                            det_residue_i,
    input  logic                            det_counter_i,
    input  logic                            det_parity_i,
    input  logic                            det_dma_i,
    // first detection of the job, held until clear_i
    output logic                            abort_o,
    output detector_e                       detector_o,
    input  logic                            clear_i,
    // charging
    input  logic                            job_active_i,        // accept to result
    output logic                            idle_fault_o         // detection outside a job
);

  localparam int unsigned RingDepth = 16;
  localparam int unsigned NumGroups = 2;
  localparam int unsigned NumStreams = 4;  // two per tap port
  localparam int unsigned RobDepth = 8;
  localparam int unsigned RobIdWidth = $clog2(RobDepth);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned NumMulCopies = NumGroups + 2;  // lane groups, combine, shadow
  localparam int unsigned CopyCombine = NumGroups;
  localparam int unsigned CopyShadow = NumGroups + 1;

  typedef logic [RobIdWidth-1:0] rob_id_t;

  typedef struct packed {
    chk_op_e    op;
    slot_id_t   dst;
    slot_id_t   a;
    slot_id_t   b;
    coef_t      value;
    logic [1:0] parts;  // lane groups feeding an evaluation
    logic [1:0] got;
    logic       done;
  } rob_entry_t;

  function automatic logic is_stream(chk_op_e op);
    return op == ChkEval || op == ChkCapture || op == ChkCompareEval || op == ChkCompareCapture
        || op == ChkStoreEval || op == ChkStoreCapture;
  endfunction

  function automatic logic is_capture(chk_op_e op);
    return op == ChkCapture || op == ChkCompareCapture || op == ChkStoreCapture;
  endfunction

  function automatic logic is_store(chk_op_e op);
    return op == ChkStoreEval || op == ChkStoreCapture;
  endfunction

  logic flush;
  logic active_q;

  assign flush = clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ENTROPY BUFFER
  logic entropy_valid_q;
  pos_t entropy_word_q;
  logic job_start;
  pos_t secret;

  assign entropy_ready_o = active_q && !entropy_valid_q;
  assign secret = entropy_word_q & ((pos_t'(1) << log_n_i) - pos_t'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entropy_valid_q <= 1'b0;
      entropy_word_q  <= '0;
    end else if (entropy_valid_i && entropy_ready_o) begin
      entropy_valid_q <= 1'b1;
      entropy_word_q  <= pos_t'(entropy_data_i);
    end else if (job_start) begin
      entropy_valid_q <= 1'b0;
    end
  end

  // JOB PARAMETERS
  // The sequencer selects p, -p^-1 and log2 n in its job-accept cycle, which
  // can come while streams of the previous job are still to start. So the
  // checker takes its own copies when ChkStart retires, one per multiplier
  // group for the modulus, and the first product of a job comes at least one
  // cycle after that.
  coef_t                     p_q;
  log_n_t                    log_n_q;
  coef_t  [NumMulCopies-1:0] mul_p_q;
  coef_t  [NumMulCopies-1:0] mul_p_inv_neg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_q     <= '0;
      log_n_q <= '0;
    end else if (job_start) begin
      p_q     <= p_i;
      log_n_q <= log_n_i;
    end
  end

  // The copies have no reset so that synthesis can pick a flop strong
  // enough for the partial products. No product is valid before a job.
  always_ff @(posedge clk_i) begin
    if (job_start) begin
      mul_p_q         <= {NumMulCopies{p_i}};
      mul_p_inv_neg_q <= {NumMulCopies{p_inv_neg_i}};
    end
  end

  // POWERS OF R
  logic                  setup_ready;
  logic                  setup_busy;
  logic                  setup_poison;
  coef_t                 step;
  coef_t                 one;
  coef_t [RingDepth-1:0] chain_factor;
  coef_t [ NumLanes-1:0] lane_factor;
  coef_t [ NumLanes-1:0] layer_factor;
  pos_t                  capture_pos_q;

  ond_chk_setup #(
      .RingDepth(RingDepth)
  ) u_setup (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .start_i           (job_start),
      .secret_i          (secret),
      .set_i             (set_i),
      .log_n_i           (log_n_i),
      .p_i               (p_q),
      .tw_rd_valid_o     (tw_rd_valid_o),
      .tw_rd_ready_i     (tw_rd_ready_i),
      .tw_rd_set_o       (tw_rd_set_o),
      .tw_rd_index_o     (tw_rd_index_o),
      .tw_rd_data_valid_i(tw_rd_data_valid_i),
      .tw_rd_data_i      (tw_rd_data_i),
      .ready_o           (setup_ready),
      .busy_o            (setup_busy),
      .poison_o          (setup_poison),
      .step_o            (step),
      .one_o             (one),
      .chain_factor_o    (chain_factor),
      .lane_factor_o     (lane_factor),
      .layer_factor_o    (layer_factor)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_pos_q <= '0;
    end else if (job_start) begin
      capture_pos_q <= bit_reverse(secret, log_n_i);
    end
  end

  // COMMAND ACCEPT
  rob_entry_t [RobDepth-1:0] rob_q;
  rob_entry_t [RobDepth-1:0] rob_d;
  rob_id_t                   rob_head_q;
  rob_id_t                   rob_tail_q;
  logic       [RobIdWidth:0] rob_fill_q;
  logic                      accept;
  logic                      retire;
  logic                      queue_full;

  assign cmd_ready_o = active_q && (rob_fill_q != (RobIdWidth + 1)'(RobDepth)) && !queue_full;
  assign accept = cmd_valid_i && cmd_ready_o;

  // STREAM BINDING
  logic    [ NumGroups-1:0]               group_in_valid;
  logic    [ NumGroups-1:0]               group_in_first;
  coef_t   [ NumGroups-1:0][NumLanes-1:0] group_in_data;
  rob_id_t [ NumGroups-1:0]               group_in_id;
  logic    [ NumGroups-1:0]               group_in_layer_low;
  log_n_t  [ NumGroups-1:0]               group_in_log;
  logic    [ NumGroups-1:0]               group_in_last;
  logic    [ NumGroups-1:0]               group_busy;
  logic    [NumStreams-1:0]               eval_start;
  rob_id_t [NumStreams-1:0]               eval_id;
  logic    [NumStreams-1:0][         1:0] eval_parts;
  logic    [NumStreams-1:0]               capture_valid;
  rob_id_t [NumStreams-1:0]               capture_id;
  coef_t   [NumStreams-1:0]               capture_value;
  logic                                   tap_poison;
  logic                                   stream_may_start;
  logic                                   tap_poison_pending;

  ond_chk_bind #(
      .NumGroups (NumGroups),
      .IdWidth   (RobIdWidth),
      .QueueDepth(QueueDepth)
  ) u_bind (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush),
      .log_n_i          (log_n_q),
      .capture_pos_i    (capture_pos_q),
      .push_i           (accept && is_stream(cmd_i.op)),
      .push_port_i      (cmd_i.port),
      .push_id_i        (flush ? rob_id_t'(0) : rob_tail_q),
      .push_capture_i   (is_capture(cmd_i.op)),
      .push_halves_i    (cmd_i.halves),
      .full_o           (queue_full),
      .may_start_o      (stream_may_start),
      .tap_rd_i         (tap_rd_i),
      .tap_rd_data0_i   (tap_rd_data0_i),
      .tap_rd_data1_i   (tap_rd_data1_i),
      .tap_wr_i         (tap_wr_i),
      .tap_wr_data0_i   (tap_wr_data0_i),
      .tap_wr_data1_i   (tap_wr_data1_i),
      .group_valid_o    (group_in_valid),
      .group_first_o    (group_in_first),
      .group_data_o     (group_in_data),
      .group_log_o      (group_in_log),
      .group_id_o       (group_in_id),
      .group_layer_low_o(group_in_layer_low),
      .group_last_i     (group_in_last),
      .eval_start_o     (eval_start),
      .eval_id_o        (eval_id),
      .eval_parts_o     (eval_parts),
      .capture_valid_o  (capture_valid),
      .capture_id_o     (capture_id),
      .capture_value_o  (capture_value),
      .poison_o         (tap_poison),
      .poison_pending_o (tap_poison_pending)
  );

  // LANE GROUPS AND COMBINE
  logic    [NumGroups-1:0]               snap_valid;
  logic    [NumGroups-1:0]               snap_ready;
  coef_t   [NumGroups-1:0][NumLanes-1:0] snap_sum;
  rob_id_t [NumGroups-1:0]               snap_id;
  logic    [NumGroups-1:0]               snap_layer_low;
  logic                                  part_valid;
  rob_id_t                               part_id;
  coef_t                                 part_value;
  logic                                  combine_busy;

  for (genvar group = 0; group < NumGroups; group++) begin : gen_group
    ond_chk_group #(
        .RingDepth(RingDepth),
        .FifoDepth(RingDepth),
        .IdWidth  (RobIdWidth)
    ) u_group (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .flush_i         (flush),
        .p_i             (mul_p_q[group]),
        .p_inv_neg_i     (mul_p_inv_neg_q[group]),
        .step_i          (step),
        .one_i           (one),
        .chain_factor_i  (chain_factor),
        .in_valid_i      (group_in_valid[group]),
        .in_first_i      (group_in_first[group]),
        .in_data_i       (group_in_data[group]),
        .in_log_groups_i (group_in_log[group]),
        .in_id_i         (group_in_id[group]),
        .in_layer_low_i  (group_in_layer_low[group]),
        .in_last_o       (group_in_last[group]),
        .snap_valid_o    (snap_valid[group]),
        .snap_ready_i    (snap_ready[group]),
        .snap_sum_o      (snap_sum[group]),
        .snap_id_o       (snap_id[group]),
        .snap_layer_low_o(snap_layer_low[group]),
        .busy_o          (group_busy[group])
    );
  end

  ond_chk_combine #(
      .NumGroups(NumGroups),
      .IdWidth  (RobIdWidth)
  ) u_combine (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush),
      .p_i             (mul_p_q[CopyCombine]),
      .p_inv_neg_i     (mul_p_inv_neg_q[CopyCombine]),
      .lane_factor_i   (lane_factor),
      .layer_factor_i  (layer_factor),
      .snap_valid_i    (snap_valid),
      .snap_ready_o    (snap_ready),
      .snap_sum_i      (snap_sum),
      .snap_id_i       (snap_id),
      .snap_layer_low_i(snap_layer_low),
      .part_valid_o    (part_valid),
      .part_id_o       (part_id),
      .part_value_o    (part_value),
      .busy_o          (combine_busy)
  );

  // COMMAND RECORDS
  coef_t part_sum;
  logic  unused_part_wrapped;

  ond_mod_add #(
      .Subtract(1'b0)
  ) u_part_add (
      .a_i      (rob_q[part_id].value),
      .b_i      (part_value),
      .p_i      (p_q),
      .value_o  (part_sum),
      .wrapped_o(unused_part_wrapped)
  );

  always_comb begin
    rob_d = rob_q;

    // lane groups that feed each starting evaluation, finished captures
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      // An evaluation that found no free lanes retires at once with its
      // detection already raised, so a sequencer fault cannot hang the job.
      if (eval_start[stream]) begin
        rob_d[eval_id[stream]].parts = eval_parts[stream];
        rob_d[eval_id[stream]].done  = eval_parts[stream] == 2'd0;
      end
      if (capture_valid[stream]) begin
        rob_d[capture_id[stream]].value = capture_value[stream];
        rob_d[capture_id[stream]].done  = 1'b1;
      end
    end

    // weighted sums, one lane group at a time
    if (part_valid) begin
      rob_d[part_id].value = (rob_q[part_id].got == 2'd0) ? part_value : part_sum;
      rob_d[part_id].got = rob_q[part_id].got + 2'd1;
      rob_d[part_id].done = (rob_q[part_id].got + 2'd1) == rob_q[part_id].parts;
    end

    if (accept) begin
      rob_d[rob_tail_q]     = '0;
      rob_d[rob_tail_q].op  = cmd_i.op;
      rob_d[rob_tail_q].dst = cmd_i.dst;
      rob_d[rob_tail_q].a   = cmd_i.a;
      rob_d[rob_tail_q].b   = cmd_i.b;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_q      <= '0;
      rob_head_q <= '0;
      rob_tail_q <= '0;
      rob_fill_q <= '0;
    end else if (flush) begin
      // A command taken in the cycle of the clear belongs to the next job
      rob_head_q <= '0;
      rob_tail_q <= rob_id_t'(accept);
      rob_fill_q <= (RobIdWidth + 1)'(accept);
      if (accept) begin
        rob_q[0]     <= '0;
        rob_q[0].op  <= cmd_i.op;
        rob_q[0].dst <= cmd_i.dst;
        rob_q[0].a   <= cmd_i.a;
        rob_q[0].b   <= cmd_i.b;
      end
    end else begin
      rob_q      <= rob_d;
      rob_head_q <= rob_head_q + rob_id_t'(retire);
      rob_tail_q <= rob_tail_q + rob_id_t'(accept);
      rob_fill_q <= rob_fill_q + (RobIdWidth + 1)'(accept) - (RobIdWidth + 1)'(retire);
    end
  end

  // RETIRE AND SHADOWS
  chk_op_e  head_op;
  slot_id_t head_dst;
  slot_id_t head_a;
  slot_id_t head_b;
  coef_t    head_value;
  logic     head_done;
  logic     head_valid;
  logic     shadow_busy;
  logic     mismatch;

  assign head_op = rob_q[rob_head_q].op;
  assign head_dst = rob_q[rob_head_q].dst;
  assign head_a = rob_q[rob_head_q].a;
  assign head_b = rob_q[rob_head_q].b;
  assign head_value = rob_q[rob_head_q].value;
  assign head_done = rob_q[rob_head_q].done;
  assign head_valid = (rob_fill_q != '0) && (!is_stream(head_op) || head_done);

  ond_chk_shadow u_shadow (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .p_i         (mul_p_q[CopyShadow]),
      .p_inv_neg_i (mul_p_inv_neg_q[CopyShadow]),
      .op_present_i(rob_fill_q != '0),
      .op_valid_i  (head_valid),
      .op_i        (head_op),
      .dst_i       (head_dst),
      .a_i         (head_a),
      .b_i         (head_b),
      .value_i     (head_value),
      .start_ok_i  (entropy_valid_q && !setup_busy),
      .op_done_o   (retire),
      .start_o     (job_start),
      .mismatch_o  (mismatch),
      .busy_o      (shadow_busy)
  );

  // A job start with no word held and none offered
  assign entropy_wait_o = (rob_fill_q != '0) && (head_op == ChkStart) && !entropy_valid_q
                          && !entropy_valid_i;

  // DETECTORS
  // A bad table word can arrive before the job is accepted, because ChkStart
  // may retire while the sequencer is still idle. It is held until the clear
  // and charged to the job that runs on those powers of r.
  logic       setup_fault_q;
  logic       check_fired;
  logic [7:1] fired;
  logic [7:1] fired_q;
  logic [7:1] job_fired;
  logic       charge_job;
  logic       early_stream;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_fault_q <= 1'b0;
    end else if (flush) begin
      setup_fault_q <= 1'b0;
    end else if (setup_poison) begin
      setup_fault_q <= 1'b1;
    end
  end

  assign early_stream = (group_in_first != '0) && !setup_ready;
  assign check_fired = mismatch || tap_poison || early_stream;
  assign fired = {
    check_fired,
    det_dma_i,
    det_parity_i,
    det_counter_i,
    det_residue_i,
    det_twiddle_ecc_i,
    det_scratch_ecc_i
  };
  assign job_fired = fired | {setup_poison || setup_fault_q, 6'b0};

  // A detection in the cycle of the clear comes after the job's result was
  // decided, so it is counted like one outside a job rather than carried
  // into the next job.
  assign charge_job = job_active_i && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_o    <= 1'b0;
      detector_o <= DetNone;
    end else if (clear_i) begin
      abort_o    <= 1'b0;
      detector_o <= DetNone;
    end else if (charge_job && !abort_o && (job_fired != '0)) begin
      abort_o <= 1'b1;
      for (int code = 7; code >= 1; code--) begin
        if (job_fired[code]) begin
          detector_o <= detector_e'(code);
        end
      end
    end
  end

  // One count per detector that goes high, so a level held for several
  // cycles is one event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired_q      <= '0;
      idle_fault_o <= 1'b0;
    end else begin
      fired_q      <= fired;
      idle_fault_o <= !charge_job && ((fired & ~fired_q) != '0);
    end
  end

  // IDLE
  // Idle also waits for a detection still on its way to abort_o, so that a
  // job is never seen finished and clean one cycle before its abort rises.
  // An early stream is taken here through a wider bound, a tap that meets
  // a queued stream before the powers are ready, because the start itself
  // comes from the stream queues and made too long a path to the sequencer.
  logic check_pending;
  logic early_stream_bound;

  assign early_stream_bound = stream_may_start && !setup_ready;
  assign check_pending = tap_poison_pending
      || ((mismatch || tap_poison || early_stream_bound
           || (job_active_i && (setup_poison || setup_fault_q))) && !abort_o);
  assign idle_o = active_q && (rob_fill_q == '0) && !setup_busy && !shadow_busy && !check_pending;

  // ASSERTIONS
  `OND_ASSERT(CheckerPowersReady, (group_in_first != '0) |-> setup_ready)
  `OND_ASSERT(CheckerEarlyStreamBound, early_stream |-> early_stream_bound)
  `OND_ASSERT(CheckerNoStartWhileBusy, job_start |-> (group_busy == '0) && !combine_busy)
  `OND_ASSERT(CheckerRecordsBounded, rob_fill_q <= (RobIdWidth + 1)'(RobDepth))
  `OND_ASSERT_HANDSHAKE(CheckerEntropyHandshake, entropy_valid_i, entropy_ready_o, entropy_data_i)
  `OND_ASSERT(CheckerStoreOnWritePort,
              (accept && is_store(cmd_i.op
              )) |-> (cmd_i.port == TapPortWrite) && (cmd_i.halves == 2'b01))
  `OND_ASSERT(CheckerNoAbortOutsideJob, !job_active_i |=> !$rose(abort_o))
  `OND_ASSERT(CheckerClearWins, clear_i |=> !abort_o)
  `OND_ASSERT(CheckerIdleFaultNoAbort, idle_fault_o |-> !$rose(abort_o))
  `OND_ASSERT(CheckerEntropyWait, entropy_wait_o |-> !entropy_valid_i && !idle_o)
  `OND_ASSERT_KNOWN(CheckerAbortKnown, 1'b1, {abort_o, detector_o, idle_o, cmd_ready_o,
                                              idle_fault_o, entropy_wait_o})
  `OND_ASSERT_KNOWN(CheckerCmdKnown, cmd_valid_i, cmd_i)

endmodule
