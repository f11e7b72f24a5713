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
  // head. The head is a register of its own, loaded from the array or, when
  // the array is empty, straight from the input, so without gaps in the
  // stream a group leaves one cycle after it arrives.
  entry_t [   FifoDepth-1:0] fifo_q;
  logic   [FifoPtrWidth-1:0] write_ptr_q;
  logic   [FifoPtrWidth-1:0] read_ptr_q;
  logic   [  FifoPtrWidth:0] fill_q;
  entry_t                    head_q;
  logic                      head_valid_q;
  logic                      head_load;
  logic                      bypass;
  logic                      array_write;
  logic                      array_read;
  logic                      pop;
  chain_t                    slot_q;
  chain_t                    offset_q;
  chain_t                    next_chain;
  chain_t                    next_offset;
  logic                      match_q;  // the head's chain is at the ring head
  logic                      match_next;

  // The ring position of the next head is compared a cycle ahead, because
  // pop steers every lane of the group.
  always_comb begin
    next_chain = head_q.chain;
    if (array_read) begin
      next_chain = fifo_q[read_ptr_q].chain;
    end else if (bypass) begin
      next_chain = in_entry.chain;
    end
  end

  assign next_offset = (pop && head_q.first) ? slot_q : offset_q;
  assign match_next = chain_t'(next_chain + next_offset) == chain_t'(slot_q + chain_t'(1));
  assign pop = head_valid_q && (head_q.first || match_q);
  assign head_load = !head_valid_q || pop;
  assign array_read = head_load && (fill_q != '0);
  assign bypass = head_load && (fill_q == '0) && in_valid_i;
  assign array_write = in_valid_i && !bypass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_q       <= '0;
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      fill_q       <= '0;
      head_q       <= '0;
      head_valid_q <= 1'b0;
      slot_q       <= '0;
      offset_q     <= '0;
      match_q      <= 1'b0;
    end else begin
      slot_q  <= slot_q + chain_t'(1);
      match_q <= match_next;
      if (flush_i) begin
        write_ptr_q  <= '0;
        read_ptr_q   <= '0;
        fill_q       <= '0;
        head_valid_q <= 1'b0;
      end else begin
        if (array_write) begin
          fifo_q[write_ptr_q] <= in_entry;
          write_ptr_q         <= write_ptr_q + FifoPtrWidth'(1);
        end
        if (array_read) begin
          head_q     <= fifo_q[read_ptr_q];
          read_ptr_q <= read_ptr_q + FifoPtrWidth'(1);
        end else if (bypass) begin
          head_q <= in_entry;
        end
        if (head_load) begin
          head_valid_q <= array_read || bypass;
        end
        if (pop && head_q.first) begin
          offset_q <= slot_q;
        end
        fill_q <= fill_q + (FifoPtrWidth + 1)'(array_write) - (FifoPtrWidth + 1)'(array_read);
      end
    end
  end

  // LANE COPIES OF THE HEAD
  // Each lane takes its pop and step flags from its own copy of the head
  // control and of the ring match, because one head register cannot drive
  // the operand select of every lane of the large build in a cycle.
  typedef struct packed {
    logic valid;
    logic first;
    logic final_step;
    logic last;
  } head_ctrl_t;

  head_ctrl_t [NumLanes-1:0] head_copy_q;
  logic       [NumLanes-1:0] match_copy_q;
  logic       [NumLanes-1:0] lane_pop;
  head_ctrl_t                head_ctrl_next;

  always_comb begin
    head_ctrl_next = '{head_valid_q, head_q.first, head_q.final_step, head_q.last};
    if (array_read) begin
      head_ctrl_next = '{1'b1, fifo_q[read_ptr_q].first, fifo_q[read_ptr_q].final_step,
                         fifo_q[read_ptr_q].last};
    end else if (bypass) begin
      head_ctrl_next = '{1'b1, in_entry.first, in_entry.final_step, in_entry.last};
    end else if (head_load) begin
      head_ctrl_next.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_copy_q  <= '0;
      match_copy_q <= '0;
    end else begin
      match_copy_q <= {NumLanes{match_next}};
      if (flush_i) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          head_copy_q[lane].valid <= 1'b0;
        end
      end else begin
        head_copy_q <= {NumLanes{head_ctrl_next}};
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_pop[lane] = head_copy_q[lane].valid && (head_copy_q[lane].first || match_copy_q[lane]);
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
    end else if (head_q.final_step) begin
      factor = chain_factor_i[head_q.chain];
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
        .pop_i      (lane_pop[lane]),
        .final_i    (head_copy_q[lane].final_step),
        .last_i     (head_copy_q[lane].last),
        .coef_i     (head_q.data[lane]),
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
      if (pop && head_q.last) begin
        done_id_q        <= head_q.id;
        done_layer_low_q <= head_q.layer_low;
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

  assign busy_o = (fill_q != '0) || head_valid_q || pending_q || snap_valid_o;

  // ASSERTIONS
  `OND_ASSERT(GroupFifoNoOverflow,
              array_write |-> (fill_q < (FifoPtrWidth + 1)'(FifoDepth)) || array_read)
  `OND_ASSERT(GroupStreamLongEnough, in_valid_i |-> in_log_groups_i >= log_n_t'(ChainWidth))
  `OND_ASSERT(GroupLanesInStep, lane_sum_valid == '0 || lane_sum_valid == '1)
  `OND_ASSERT(GroupSnapshotTaken, lane_sum_valid[0] |-> !snap_valid_o || snap_ready_i)
  `OND_ASSERT(GroupOneStreamDone, (pop && head_q.last) |-> !pending_q || lane_sum_valid[0])
  `OND_ASSERT_HANDSHAKE(GroupSnapHandshake, snap_valid_o, snap_ready_i, {snap_sum_o, snap_id_o})
  `OND_ASSERT_KNOWN(GroupPopKnown, 1'b1, pop)
  `OND_ASSERT(GroupLanePopCopies, lane_pop == {NumLanes{pop}})
  `OND_ASSERT(GroupLaneHeadCopies,
              head_copy_q == {NumLanes{head_valid_q, head_q.first, head_q.final_step, head_q.last}})

endmodule
