// Lane group: evaluates one stream of B coefficients a cycle on B Horner lanes
`include "ond_assert.svh"

module ond_chk_group
  import ond_pkg::*;
#(
    parameter int unsigned RingDepth = 16,
    parameter int unsigned FifoDepth = 16,
    parameter int unsigned IdWidth   = 3
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   flush_i,
    input  coef_t                  p_i,
    input  coef_t                  p_inv_neg_i,
    // powers of r
    input  coef_t                  step_i,            // r^-16B
    input  coef_t                  one_i,             // Montgomery one
    input  coef_t  [RingDepth-1:0] chain_factor_i,    // -r^(Bj-16B)
    // stream
    input  logic                   in_valid_i,
    input  logic                   in_first_i,
    input  coef_t  [ NumLanes-1:0] in_data_i,
    input  log_n_t                 in_log_groups_i,   // log2 of the groups in the stream
    input  logic   [  IdWidth-1:0] in_id_i,
    input  logic                   in_layer_low_i,    // lower half of a first layer
    output logic                   in_last_o,         // group count says this is the last
    // finished lane sums
    output logic                   snap_valid_o,
    input  logic                   snap_ready_i,
    output coef_t  [ NumLanes-1:0] snap_sum_o,
    output logic   [  IdWidth-1:0] snap_id_o,
    output logic                   snap_layer_low_o,
    output logic                   busy_o
);

  localparam int unsigned ChainWidth = $clog2(RingDepth);
  localparam int unsigned FifoPtrWidth = $clog2(FifoDepth);
  localparam int unsigned CountWidth = PosWidth + 1;

  typedef logic [ChainWidth-1:0] chain_t;

  typedef struct packed {
    coef_t [NumLanes-1:0] data;
    chain_t               chain;
    logic                 first;
    logic                 final_step;
    logic                 last;
    logic [IdWidth-1:0]   id;
    logic                 layer_low;
  } entry_t;

  // GROUP COUNT
  logic   [CountWidth-1:0] count_q;
  logic   [CountWidth-1:0] group_index;
  logic   [CountWidth-1:0] group_limit;
  entry_t                  in_entry;

  assign group_index = in_first_i ? '0 : count_q;
  assign group_limit = (CountWidth'(1) << in_log_groups_i) - CountWidth'(1);

  always_comb begin
    in_entry            = '0;
    in_entry.data       = in_data_i;
    in_entry.chain      = chain_t'(group_index);
    in_entry.first      = in_first_i;
    in_entry.final_step = (group_index | CountWidth'(RingDepth - 1)) == group_limit;
    in_entry.last       = group_index == group_limit;
    in_entry.id         = in_id_i;
    in_entry.layer_low  = in_layer_low_i;
  end

  assign in_last_o = in_entry.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (in_valid_i) begin
      count_q <= group_index + CountWidth'(1);
    end
  end

  // ALIGNMENT FIFO
  // A coefficient group waits here until the ring brings its chain to the
  // head. Without gaps in the stream it leaves in the cycle it arrives.
  entry_t [   FifoDepth-1:0] fifo_q;
  logic   [FifoPtrWidth-1:0] write_ptr_q;
  logic   [FifoPtrWidth-1:0] read_ptr_q;
  logic   [  FifoPtrWidth:0] fill_q;
  entry_t                    head;
  logic                      pop;
  chain_t                    slot_q;
  chain_t                    offset_q;

  assign head = fifo_q[read_ptr_q];
  assign pop  = (fill_q != '0) && (head.first || (chain_t'(head.chain + offset_q) == slot_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_q      <= '0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      fill_q      <= '0;
      slot_q      <= '0;
      offset_q    <= '0;
    end else begin
      slot_q <= slot_q + chain_t'(1);
      if (flush_i) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
        fill_q      <= '0;
      end else begin
        if (in_valid_i) begin
          fifo_q[write_ptr_q] <= in_entry;
          write_ptr_q         <= write_ptr_q + FifoPtrWidth'(1);
        end
        if (pop) begin
          read_ptr_q <= read_ptr_q + FifoPtrWidth'(1);
        end
        if (pop && head.first) begin
          offset_q <= slot_q;
        end
        fill_q <= fill_q + (FifoPtrWidth + 1)'(in_valid_i) - (FifoPtrWidth + 1)'(pop);
      end
    end
  end

  // LANES
  // Every chain steps as (acc + c) * r^-16B, so early coefficients collect
  // the most negative powers. The last step of chain j multiplies by
  // -r^(Bj-16B) instead, which with r^n = -1 leaves each coefficient of a
  // stream of n at r^(position - l) for lane l.
  coef_t                factor;
  logic  [NumLanes-1:0] lane_sum_valid;
  coef_t [NumLanes-1:0] lane_sum;

  always_comb begin
    if (!pop) begin
      factor = one_i;
    end else if (head.final_step) begin
      factor = chain_factor_i[head.chain];
    end else begin
      factor = step_i;
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
    ond_chk_horner #(
        .RingDepth(RingDepth)
    ) u_horner (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .p_i        (p_i),
        .p_inv_neg_i(p_inv_neg_i),
        .pop_i      (pop),
        .final_i    (head.final_step),
        .last_i     (head.last),
        .coef_i     (head.data[lane]),
        .factor_i   (factor),
        .sum_valid_o(lane_sum_valid[lane]),
        .sum_o      (lane_sum[lane])
    );
  end

  // FINISHED STREAM
  logic [IdWidth-1:0] done_id_q;
  logic               done_layer_low_q;
  logic               pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_id_q        <= '0;
      done_layer_low_q <= 1'b0;
      pending_q        <= 1'b0;
      snap_valid_o     <= 1'b0;
      snap_sum_o       <= '0;
      snap_id_o        <= '0;
      snap_layer_low_o <= 1'b0;
    end else if (flush_i) begin
      pending_q    <= 1'b0;
      snap_valid_o <= 1'b0;
    end else begin
      if (pop && head.last) begin
        done_id_q        <= head.id;
        done_layer_low_q <= head.layer_low;
        pending_q        <= 1'b1;
      end else if (lane_sum_valid[0]) begin
        pending_q <= 1'b0;
      end
      if (lane_sum_valid[0]) begin
        snap_valid_o     <= 1'b1;
        snap_sum_o       <= lane_sum;
        snap_id_o        <= done_id_q;
        snap_layer_low_o <= done_layer_low_q;
      end else if (snap_ready_i) begin
        snap_valid_o <= 1'b0;
      end
    end
  end

  assign busy_o = (fill_q != '0) || pending_q || snap_valid_o;

  // ASSERTIONS
  `OND_ASSERT(GroupFifoNoOverflow, in_valid_i |-> (fill_q < (FifoPtrWidth + 1)'(FifoDepth)) || pop)
  `OND_ASSERT(GroupStreamLongEnough, in_valid_i |-> in_log_groups_i >= log_n_t'(ChainWidth))
  `OND_ASSERT(GroupLanesInStep, lane_sum_valid == '0 || lane_sum_valid == '1)
  `OND_ASSERT(GroupSnapshotTaken, lane_sum_valid[0] |-> !snap_valid_o || snap_ready_i)
  `OND_ASSERT(GroupOneStreamDone, (pop && head.last) |-> !pending_q || lane_sum_valid[0])
  `OND_ASSERT_HANDSHAKE(GroupSnapHandshake, snap_valid_o, snap_ready_i, {snap_sum_o, snap_id_o})
  `OND_ASSERT_KNOWN(GroupPopKnown, 1'b1, pop)

endmodule
