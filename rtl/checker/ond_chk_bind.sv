// Binds stream commands to the taps of their port and feeds the lane groups and captures
`include "ond_assert.svh"

module ond_chk_bind
  import ond_pkg::*;
#(
    parameter int unsigned NumGroups = 2,
    parameter int unsigned IdWidth = 3,
    parameter int unsigned QueueDepth = 4,
    localparam int unsigned NumStreams = 4
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     flush_i,
    input  log_n_t                                   log_n_i,
    input  pos_t                                     capture_pos_i,      // brv(t)
    // stream commands in order
    input  logic                                     push_i,
    input  tap_port_e                                push_port_i,
    input  logic      [   IdWidth-1:0]               push_id_i,
    input  logic                                     push_capture_i,
    input  logic      [           1:0]               push_halves_i,
    output logic                                     full_o,
    output logic                                     may_start_o,        // a tap meets a queued stream
    // taps
    input  chk_tap_t                                 tap_rd_i,
    input  operand_t  [  NumLanes-1:0]               tap_rd_data0_i,
    input  operand_t  [  NumLanes-1:0]               tap_rd_data1_i,
    input  chk_tap_t                                 tap_wr_i,
    input  operand_t  [  NumLanes-1:0]               tap_wr_data0_i,
    input  operand_t  [  NumLanes-1:0]               tap_wr_data1_i,
    // lane group inputs
    output logic      [ NumGroups-1:0]               group_valid_o,
    output logic      [ NumGroups-1:0]               group_first_o,
    output coef_t     [ NumGroups-1:0][NumLanes-1:0] group_data_o,
    output log_n_t    [ NumGroups-1:0]               group_log_o,
    output logic      [ NumGroups-1:0][ IdWidth-1:0] group_id_o,
    output logic      [ NumGroups-1:0]               group_layer_low_o,
    input  logic      [ NumGroups-1:0]               group_last_i,
    // evaluations started, with the lane groups that feed them
    output logic      [NumStreams-1:0]               eval_start_o,
    output logic      [NumStreams-1:0][ IdWidth-1:0] eval_id_o,
    output logic      [NumStreams-1:0][         1:0] eval_parts_o,
    // finished captures
    output logic      [NumStreams-1:0]               capture_valid_o,
    output logic      [NumStreams-1:0][ IdWidth-1:0] capture_id_o,
    output coef_t     [NumStreams-1:0]               capture_value_o,
    output logic                                     poison_o,
    output logic                                     poison_pending_o    // poison_o next cycle
);

  localparam int unsigned NumPorts = 2;
  localparam int unsigned QueuePtrWidth = $clog2(QueueDepth);

  typedef logic [IdWidth-1:0] rob_id_t;
  typedef logic [NumGroups-1:0] group_mask_t;

  typedef struct packed {
    rob_id_t    id;
    logic       capture;
    logic [1:0] halves;
  } stream_t;

  // PORT QUEUES
  stream_t [NumPorts-1:0][   QueueDepth-1:0] queue_q;
  logic    [NumPorts-1:0][QueuePtrWidth-1:0] queue_head_q;
  logic    [NumPorts-1:0][QueuePtrWidth-1:0] queue_tail_q;
  logic    [NumPorts-1:0][  QueuePtrWidth:0] queue_fill_q;
  logic    [NumPorts-1:0]                    queue_push;

  assign full_o = (queue_fill_q[0] == (QueuePtrWidth + 1)'(QueueDepth))
                  || (queue_fill_q[1] == (QueuePtrWidth + 1)'(QueueDepth));

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      queue_push[port] = push_i && (push_port_i == tap_port_e'(port));
    end
  end

  // TAP REGISTERS
  chk_tap_t [NumPorts-1:0]               tap_q;
  operand_t [NumPorts-1:0][NumLanes-1:0] data0_q;
  operand_t [NumPorts-1:0][NumLanes-1:0] data1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_q   <= '0;
      data0_q <= '0;
      data1_q <= '0;
    end else begin
      tap_q[TapPortRead]    <= tap_rd_i;
      tap_q[TapPortWrite]   <= tap_wr_i;
      data0_q[TapPortRead]  <= tap_rd_data0_i;
      data1_q[TapPortRead]  <= tap_rd_data1_i;
      data0_q[TapPortWrite] <= tap_wr_data0_i;
      data1_q[TapPortWrite] <= tap_wr_data1_i;
    end
  end

  // STREAM BINDING
  // A tap cycle on a port with no running stream starts the oldest stream
  // bound to that port, together with the next one when their halves do
  // not overlap (two sources read in the same cycles). The pair must also
  // be adjacent in command order, because the sequencer can queue the
  // streams of the next command before this pass starts, and those belong
  // to a later pass.
  logic        [ NumPorts-1:0][1:0] active_valid_q;
  stream_t     [ NumPorts-1:0][1:0] active_stream_q;
  group_mask_t [ NumPorts-1:0][1:0] active_groups_q;
  logic        [ NumPorts-1:0][1:0] capture_found_q;
  coef_t       [ NumPorts-1:0][1:0] capture_value_q;

  logic        [ NumPorts-1:0]      tap_on;
  logic        [ NumPorts-1:0]      tap_end;
  logic        [ NumPorts-1:0][1:0] starting;
  logic        [ NumPorts-1:0][1:0] now_valid;
  stream_t     [ NumPorts-1:0][1:0] now_stream;
  group_mask_t [ NumPorts-1:0][1:0] now_groups;
  logic        [ NumPorts-1:0][1:0] now_found;
  coef_t       [ NumPorts-1:0][1:0] now_value;
  logic        [ NumPorts-1:0][1:0] alloc_failed;

  logic        [NumGroups-1:0]      group_bound_q;
  logic        [NumGroups-1:0]      group_port_q;
  logic        [NumGroups-1:0]      group_half_q;
  rob_id_t     [NumGroups-1:0]      group_id_q;
  logic        [NumGroups-1:0]      group_layer_low_q;
  log_n_t      [NumGroups-1:0]      group_log_q;

  group_mask_t                      alloc;
  logic        [NumGroups-1:0]      alloc_port;
  logic        [NumGroups-1:0]      alloc_half;
  rob_id_t     [NumGroups-1:0]      alloc_id;
  logic        [NumGroups-1:0]      alloc_layer_low;
  log_n_t      [NumGroups-1:0]      alloc_log;

  logic                             poison_hit;
  logic        [ NumPorts-1:0][1:0] capture_missing;
  logic        [ NumPorts-1:0][1:0] bad_eval_start;
  logic        [NumGroups-1:0]      group_last_mismatch;
  logic        [ NumPorts-1:0]      orphan_tap;
  logic                             protocol_error;

  always_comb begin
    group_mask_t free;
    pos_t        pos_high;

    free            = ~group_bound_q;
    pos_high        = '0;
    alloc           = '0;
    alloc_port      = '0;
    alloc_half      = '0;
    alloc_id        = '0;
    alloc_layer_low = '0;
    alloc_log       = '0;
    poison_hit      = 1'b0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      logic    any_active;
      stream_t front;
      stream_t second;

      any_active = |active_valid_q[port];
      front = queue_q[port][queue_head_q[port]];
      second = queue_q[port][QueuePtrWidth'(queue_head_q[port]+QueuePtrWidth'(1))];
      tap_on[port] = tap_q[port].kind != TapNone;
      tap_end[port] = tap_on[port] && tap_q[port].last;

      starting[port][0] = tap_on[port] && !any_active && (queue_fill_q[port] != '0);
      starting[port][1] = starting[port][0] && (queue_fill_q[port] > (QueuePtrWidth + 1)'(1))
                          && ((front.halves & second.halves) == 2'b00)
                          && (second.id == rob_id_t'(front.id + rob_id_t'(1)));

      for (int unsigned index = 0; index < 2; index++) begin
        logic [1:0] halves;

        now_valid[port][index] = active_valid_q[port][index] || starting[port][index];
        now_stream[port][index]   = active_valid_q[port][index] ? active_stream_q[port][index]
                                    : ((index == 0) ? front : second);
        now_groups[port][index] = active_groups_q[port][index];
        now_found[port][index] = starting[port][index] ? 1'b0 : capture_found_q[port][index];
        now_value[port][index] = capture_value_q[port][index];
        alloc_failed[port][index] = 1'b0;
        halves = now_stream[port][index].halves;

        // Lane groups for a starting evaluation
        if (starting[port][index] && !now_stream[port][index].capture) begin
          now_groups[port][index] = '0;
          if (tap_q[port].kind == TapLayer) begin
            if (free == 2'b11) begin
              for (int unsigned group = 0; group < NumGroups; group++) begin
                alloc[group]           = 1'b1;
                alloc_port[group]      = 1'(port);
                alloc_half[group]      = 1'(group);
                alloc_id[group]        = now_stream[port][index].id;
                alloc_layer_low[group] = (group == 0);
                alloc_log[group]       = log_n_i - log_n_t'(LogNumLanes + 1);
              end
              now_groups[port][index] = 2'b11;
              free = '0;
            end else begin
              alloc_failed[port][index] = 1'b1;
            end
          end else begin
            alloc_failed[port][index] = (free == '0);
            for (int group = NumGroups - 1; group >= 0; group--) begin
              if (free[group]) begin
                now_groups[port][index] = '0;
                now_groups[port][index][group] = 1'b1;
              end
            end
            for (int unsigned group = 0; group < NumGroups; group++) begin
              if (now_groups[port][index][group]) begin
                alloc[group]           = 1'b1;
                alloc_port[group]      = 1'(port);
                alloc_half[group]      = halves[1];
                alloc_id[group]        = now_stream[port][index].id;
                alloc_layer_low[group] = 1'b0;
                alloc_log[group]       = log_n_i - log_n_t'(LogNumLanes);
              end
            end
            free = free & ~now_groups[port][index];
          end
        end

        // Poison, and capture of position brv(t)
        if (now_valid[port][index] && tap_on[port]) begin
          for (int unsigned lane = 0; lane < NumLanes; lane++) begin
            pos_high = (tap_q[port].kind == TapNatural) ? tap_q[port].pos0[lane]
                                                         : tap_q[port].pos1[lane];
            if (tap_q[port].lane_en[lane]) begin
              if (halves[0] && data0_q[port][lane].poison) begin
                poison_hit = 1'b1;
              end
              if (halves[1] && data1_q[port][lane].poison) begin
                poison_hit = 1'b1;
              end
              if (now_stream[port][index].capture) begin
                if (halves[0] && tap_q[port].pos0[lane] == capture_pos_i) begin
                  now_found[port][index] = 1'b1;
                  now_value[port][index] = data0_q[port][lane].value;
                end
                if (halves[1] && pos_high == capture_pos_i) begin
                  now_found[port][index] = 1'b1;
                  now_value[port][index] = data1_q[port][lane].value;
                end
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q      <= '0;
      queue_head_q <= '0;
      queue_tail_q <= '0;
      queue_fill_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        logic [  QueuePtrWidth:0] pops;
        logic [QueuePtrWidth-1:0] tail;

        pops = (QueuePtrWidth + 1)'(starting[port][0]) + (QueuePtrWidth + 1)'(starting[port][1]);
        tail = flush_i ? '0 : queue_tail_q[port];
        if (flush_i) begin
          // A command taken in the cycle of the clear belongs to the next job
          queue_head_q[port] <= '0;
          queue_fill_q[port] <= (QueuePtrWidth + 1)'(queue_push[port]);
        end else begin
          queue_head_q[port] <= queue_head_q[port] + QueuePtrWidth'(pops);
          queue_fill_q[port] <= queue_fill_q[port] + (QueuePtrWidth + 1)'(queue_push[port]) - pops;
        end
        queue_tail_q[port] <= tail + QueuePtrWidth'(queue_push[port]);
        if (queue_push[port]) begin
          queue_q[port][tail].id      <= push_id_i;
          queue_q[port][tail].capture <= push_capture_i;
          queue_q[port][tail].halves  <= push_halves_i;
        end
      end
    end
  end

  // LANE GROUP INPUTS
  logic    [NumGroups-1:0]               group_in_valid;
  coef_t   [NumGroups-1:0][NumLanes-1:0] group_in_data;
  logic    [NumGroups-1:0]               group_in_port;
  rob_id_t [NumGroups-1:0]               group_in_id;
  logic    [NumGroups-1:0]               group_in_layer_low;
  log_n_t  [NumGroups-1:0]               group_in_log;

  always_comb begin
    for (int unsigned group = 0; group < NumGroups; group++) begin
      logic half;

      group_in_port[group] = alloc[group] ? alloc_port[group] : group_port_q[group];
      half = alloc[group] ? alloc_half[group] : group_half_q[group];
      group_in_id[group] = alloc[group] ? alloc_id[group] : group_id_q[group];
      group_in_layer_low[group] = alloc[group] ? alloc_layer_low[group] : group_layer_low_q[group];
      group_in_log[group] = alloc[group] ? alloc_log[group] : group_log_q[group];
      group_in_valid[group]     = (alloc[group] || group_bound_q[group])
                                  && tap_on[group_in_port[group]];
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        group_in_data[group][lane] = half ? data1_q[group_in_port[group]][lane].value
                                          : data0_q[group_in_port[group]][lane].value;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_bound_q     <= '0;
      group_port_q      <= '0;
      group_half_q      <= '0;
      group_id_q        <= '0;
      group_layer_low_q <= '0;
      group_log_q       <= '0;
    end else if (flush_i) begin
      group_bound_q <= '0;
    end else begin
      for (int unsigned group = 0; group < NumGroups; group++) begin
        if (alloc[group]) begin
          group_port_q[group]      <= alloc_port[group];
          group_half_q[group]      <= alloc_half[group];
          group_id_q[group]        <= alloc_id[group];
          group_layer_low_q[group] <= alloc_layer_low[group];
          group_log_q[group]       <= alloc_log[group];
        end
        if (group_in_valid[group] && tap_end[group_in_port[group]]) begin
          group_bound_q[group] <= 1'b0;
        end else if (alloc[group]) begin
          group_bound_q[group] <= 1'b1;
        end
      end
    end
  end

  // ACTIVE STREAMS AND CAPTURE RESULTS
  logic    [NumPorts-1:0][1:0] capture_write_q;
  rob_id_t [NumPorts-1:0][1:0] capture_write_id_q;
  coef_t   [NumPorts-1:0][1:0] capture_write_value_q;
  logic    [         1:0]      poison_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_valid_q        <= '0;
      active_stream_q       <= '0;
      active_groups_q       <= '0;
      capture_found_q       <= '0;
      capture_value_q       <= '0;
      capture_write_q       <= '0;
      capture_write_id_q    <= '0;
      capture_write_value_q <= '0;
      poison_line_q         <= '0;
    end else if (flush_i) begin
      active_valid_q  <= '0;
      capture_write_q <= '0;
      poison_line_q   <= '0;
    end else begin
      poison_line_q <= {poison_line_q[0], poison_hit || protocol_error};
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned index = 0; index < 2; index++) begin
          capture_write_q[port][index] <= tap_end[port] && now_valid[port][index]
                                          && now_stream[port][index].capture;
          capture_write_id_q[port][index] <= now_stream[port][index].id;
          capture_write_value_q[port][index] <= now_value[port][index];
          if (tap_end[port]) begin
            active_valid_q[port][index] <= 1'b0;
          end else if (starting[port][index]) begin
            active_valid_q[port][index] <= 1'b1;
          end
          if (starting[port][index]) begin
            active_stream_q[port][index] <= now_stream[port][index];
            active_groups_q[port][index] <= now_groups[port][index];
          end
          if (tap_on[port]) begin
            capture_found_q[port][index] <= now_found[port][index];
            capture_value_q[port][index] <= now_value[port][index];
          end
        end
      end
    end
  end

  // OUTPUTS
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned index = 0; index < 2; index++) begin
        eval_start_o[2*port+index] = starting[port][index] && !now_stream[port][index].capture;
        eval_id_o[2*port+index] = now_stream[port][index].id;
        eval_parts_o[2*port+index]    = {1'b0, now_groups[port][index][0]}
                                        + {1'b0, now_groups[port][index][1]};
        capture_valid_o[2*port+index] = capture_write_q[port][index];
        capture_id_o[2*port+index] = capture_write_id_q[port][index];
        capture_value_o[2*port+index] = capture_write_value_q[port][index];
      end
    end
  end

  assign group_valid_o     = group_in_valid;
  assign group_first_o     = alloc;
  assign group_data_o      = group_in_data;
  assign group_log_o       = group_in_log;
  assign group_id_o        = group_in_id;
  assign group_layer_low_o = group_in_layer_low;
  assign may_start_o       = ((tap_on[0] && (queue_fill_q[0] != '0))
                              || (tap_on[1] && (queue_fill_q[1] != '0)));
  assign poison_o          = poison_line_q[1];
  assign poison_pending_o  = poison_line_q[0];

  // PROTOCOL CHECKS
  // A tap that no stream expects, a stream of the wrong length or kind, a
  // missing capture or no free lanes cannot occur in a correct sequence, so
  // each raises a detection as well as an assertion.
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      orphan_tap[port] = tap_on[port] && (now_valid[port] == '0);
      for (int unsigned index = 0; index < 2; index++) begin
        capture_missing[port][index] = tap_end[port] && now_valid[port][index]
            && now_stream[port][index].capture && !now_found[port][index];
        bad_eval_start[port][index] = starting[port][index] && !now_stream[port][index].capture
            && ((tap_q[port].kind == TapCapture)
                || ((tap_q[port].kind == TapLayer) && (now_stream[port][index].halves != 2'b11))
                || ((tap_q[port].kind == TapNatural)
                    && (now_stream[port][index].halves != 2'b01)
                    && (now_stream[port][index].halves != 2'b10)));
      end
    end
    for (int unsigned group = 0; group < NumGroups; group++) begin
      group_last_mismatch[group] = group_in_valid[group]
          && (group_last_i[group] != tap_q[group_in_port[group]].last);
    end
    protocol_error = (orphan_tap != '0) || (capture_missing != '0) || (bad_eval_start != '0)
        || (group_last_mismatch != '0) || (alloc_failed != '0);
  end

  // ASSERTIONS

  `OND_ASSERT(BindTapHasStream, orphan_tap == '0)
  `OND_ASSERT(BindGroupsFree, alloc_failed == '0)
  `OND_ASSERT(BindStreamLength, group_last_mismatch == '0)
  `OND_ASSERT(BindCaptureFound, capture_missing == '0)
  `OND_ASSERT(BindEvalKind, bad_eval_start == '0)
  `OND_ASSERT(BindQueueNoOverflow, !(push_i && full_o))
  `OND_ASSERT(BindStartBound, (starting != '0) |-> may_start_o)
  `OND_ASSERT_KNOWN(BindTapKnown, 1'b1, {tap_rd_i.kind, tap_wr_i.kind})

endmodule
