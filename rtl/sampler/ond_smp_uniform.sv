// Uniform source: values mod q by rejection, fresh bits, and their FIFOs
module ond_smp_uniform
  import ond_smp_pkg::*;
#(
    parameter int unsigned Depth = 16,  // entries of each FIFO, two per lane
    parameter int unsigned StartLevel = Depth,
    localparam int unsigned NumSlots = NumLanes * CandidatesPerLane,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned FreshOffset = NumSlots * CandidateWidth,
    localparam int unsigned SettleCycles = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  smp_cfg_t                   cfg_i,
    input  logic                       stream_valid_i,
    output logic                       stream_ready_o,
    input  logic     [StreamWidth-1:0] stream_i,
    output logic     [   NumLanes-1:0] r_valid_o,
    input  logic     [   NumLanes-1:0] r_pop_i,
    output coef_t    [   NumLanes-1:0] r_o,
    output logic                       fresh_valid_o,
    input  logic                       fresh_pop_i,
    output logic     [  FreshBits-1:0] fresh_o,
    output logic                       filled_o
);

  `include "ond_assert.svh"

  typedef logic [CandidateWidth-1:0] candidate_t;

  localparam int unsigned NumSteps = 3;
  localparam int unsigned NumStages = 2 * NumSteps;
  localparam int unsigned LowWidth = (CandidateWidth + 1) / 2;
  localparam int unsigned HighWidth = CandidateWidth - LowWidth;

  typedef logic [LowWidth-1:0] low_t;

  logic                                    alive_q;

  // MODULUS MULTIPLES
  // Derived from cfg_i over four register stages, m*q as a carry-save sum
  // added in two halves. The candidate pipeline is held off for
  // SettleCycles after a flush, while they follow a new modulus.
  logic       [                       1:0] m_q;  // low bits of m, which is 4 to 7
  candidate_t                              mask_q;
  candidate_t                              q1_q;
  candidate_t                              q2_q;
  candidate_t                              q4_q;
  candidate_t                              sum_q;
  candidate_t                              carry_q;
  low_t                                    limit_low_q;
  logic                                    limit_carry_q;
  candidate_t                              limit_q;
  logic       [$clog2(SettleCycles+1)-1:0] settle_q;
  candidate_t                              q2_term;
  candidate_t                              q1_term;
  logic       [                LowWidth:0] limit_low;

  assign q2_term   = m_q[1] ? q2_q : '0;
  assign q1_term   = m_q[0] ? q1_q : '0;
  assign limit_low = {1'b0, sum_q[LowWidth-1:0]} + {1'b0, carry_q[LowWidth-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q       <= 1'b0;
      m_q           <= '0;
      mask_q        <= '0;
      q1_q          <= '0;
      q2_q          <= '0;
      q4_q          <= '0;
      sum_q         <= '0;
      carry_q       <= '0;
      limit_low_q   <= '0;
      limit_carry_q <= 1'b0;
      limit_q       <= '0;
    end else begin
      alive_q <= 1'b1;
      m_q <= cfg_i.m[1:0];
      mask_q <= candidate_t'((CandidateWidth + 1)'(1) << (6'(cfg_i.k) + 6'd2)) - 1'b1;
      q1_q <= candidate_t'(cfg_i.q);
      q2_q <= candidate_t'(cfg_i.q) << 1;
      q4_q <= candidate_t'(cfg_i.q) << 2;
      sum_q <= q4_q ^ q2_term ^ q1_term;
      carry_q <= ((q4_q & q2_term) | (q4_q & q1_term) | (q2_term & q1_term)) << 1;
      limit_low_q <= limit_low[LowWidth-1:0];
      limit_carry_q <= limit_low[LowWidth];
      limit_q <= {
        sum_q[CandidateWidth-1:LowWidth] + carry_q[CandidateWidth-1:LowWidth] +
            HighWidth'(limit_carry_q),
        limit_low_q
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (flush_i) begin
      settle_q <= ($bits(settle_q))'(SettleCycles);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  assign stream_ready_o = alive_q;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.eta3, cfg_i.log_n};

  // CANDIDATE PIPELINE
  // Stage 1 masks each candidate to k + 2 bits. Three steps then subtract
  // 4q, 2q and q where the result is not negative, the first one also
  // comparing the candidate with m*q. Every subtraction is split over two
  // stages at the middle bit, with the borrow registered in between, to keep
  // each stage near a 17-bit carry chain.
  logic                                              take;
  logic                                              valid1_q;
  candidate_t [         NumSlots-1:0]                x1_q;
  logic       [CandidatesPerLane-1:0][FreshBits-1:0] fresh1_q;

  logic       [        NumStages-1:0]                valid_q;
  logic       [        NumStages-1:1][ NumSlots-1:0] accept_q;  // from the m*q compare on
  candidate_t [         NumSteps-1:0]                multiple;
  candidate_t [         NumSteps-1:0][ NumSlots-1:0] step_in;
  logic       [         NumSteps-1:0]                step_in_valid;

  candidate_t [         NumSteps-1:0][ NumSlots-1:0] low_value_q;
  low_t       [         NumSteps-1:0][ NumSlots-1:0] low_diff_q;
  low_t       [         NumSteps-1:0][ NumSlots-1:0] low_diff_d;
  logic       [         NumSteps-1:0][ NumSlots-1:0] low_borrow_q;
  logic       [         NumSteps-1:0][ NumSlots-1:0] low_borrow_d;
  candidate_t [         NumSteps-1:0][ NumSlots-1:0] result_q;
  candidate_t [         NumSteps-1:0][ NumSlots-1:0] result_d;
  logic       [         NumSlots-1:0]                limit_borrow_q;
  logic       [         NumSlots-1:0]                limit_borrow_d;
  logic       [         NumSlots-1:0]                accept_d;

  assign take = stream_valid_i && stream_ready_o && !flush_i && (settle_q == '0);
  assign multiple = {q1_q, q2_q, q4_q};

  always_comb begin
    step_in_valid[0] = valid1_q;
    step_in[0] = x1_q;
    for (int step = 1; step < NumSteps; step++) begin
      step_in_valid[step] = valid_q[2*step-1];
      step_in[step] = result_q[step-1];
    end
  end

  // Halves of each subtraction
  always_comb begin
    for (int step = 0; step < NumSteps; step++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        logic [HighWidth:0] high;
        {low_borrow_d[step][slot], low_diff_d[step][slot]} =
            {1'b0, step_in[step][slot][LowWidth-1:0]} - {1'b0, multiple[step][LowWidth-1:0]};
        high = {1'b0, low_value_q[step][slot][CandidateWidth-1:LowWidth]} -
            {1'b0, multiple[step][CandidateWidth-1:LowWidth]} -
            (HighWidth + 1)'(low_borrow_q[step][slot]);
        result_d[step][slot] = high[HighWidth] ? low_value_q[step][slot] :
            {high[HighWidth-1:0], low_diff_q[step][slot]};
      end
    end
    for (int slot = 0; slot < NumSlots; slot++) begin
      logic [ LowWidth:0] compare_low;
      logic [HighWidth:0] compare_high;
      compare_low = {1'b0, x1_q[slot][LowWidth-1:0]} - {1'b0, limit_q[LowWidth-1:0]};
      limit_borrow_d[slot] = compare_low[LowWidth];
      compare_high = {1'b0, low_value_q[0][slot][CandidateWidth-1:LowWidth]} -
          {1'b0, limit_q[CandidateWidth-1:LowWidth]} - (HighWidth + 1)'(limit_borrow_q[slot]);
      accept_d[slot] = compare_high[HighWidth];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q       <= 1'b0;
      x1_q           <= '0;
      fresh1_q       <= '0;
      valid_q        <= '0;
      accept_q       <= '0;
      low_value_q    <= '0;
      low_diff_q     <= '0;
      low_borrow_q   <= '0;
      result_q       <= '0;
      limit_borrow_q <= '0;
    end else if (flush_i) begin
      valid1_q       <= 1'b0;
      x1_q           <= '0;
      fresh1_q       <= '0;
      valid_q        <= '0;
      accept_q       <= '0;
      low_value_q    <= '0;
      low_diff_q     <= '0;
      low_borrow_q   <= '0;
      result_q       <= '0;
      limit_borrow_q <= '0;
    end else begin
      valid1_q <= take;
      valid_q  <= {valid_q[NumStages-2:0], valid1_q};

      for (int slot = 0; slot < NumSlots; slot++) begin
        x1_q[slot] <= take ? stream_i[slot*CandidateWidth+:CandidateWidth] & mask_q : '0;
      end
      for (int part = 0; part < CandidatesPerLane; part++) begin
        fresh1_q[part] <= take ? stream_i[FreshOffset+part*FreshBits+:FreshBits] : '0;
      end

      for (int step = 0; step < NumSteps; step++) begin
        low_value_q[step]  <= step_in_valid[step] ? step_in[step] : '0;
        low_diff_q[step]   <= step_in_valid[step] ? low_diff_d[step] : '0;
        low_borrow_q[step] <= step_in_valid[step] ? low_borrow_d[step] : '0;
        result_q[step]     <= valid_q[2*step] ? result_d[step] : '0;
      end

      limit_borrow_q <= valid1_q ? limit_borrow_d : '0;
      accept_q[1]    <= valid_q[0] ? accept_d : '0;
      for (int stage = 2; stage < NumStages; stage++) begin
        accept_q[stage] <= accept_q[stage-1];
      end
    end
  end

  // LANE FIFOS
  // Each candidate slot fills its own FIFO, whose flush also zeroes its
  // entries. A lane pops its two FIFOs in turn, falling back to the other
  // one while the preferred one is empty, so both stay near full and together
  // cover a reseed. The values are independent, so the order does not matter.
  logic  [NumSlots-1:0]                 slot_push;
  logic  [NumSlots-1:0]                 slot_pop;
  logic  [NumSlots-1:0]                 slot_empty;
  logic  [NumSlots-1:0]                 slot_full;
  coef_t [NumSlots-1:0]                 slot_data;
  logic  [NumSlots-1:0][CountWidth-1:0] slot_count;
  logic  [NumLanes-1:0]                 prefer_second_q;
  logic  [NumLanes-1:0]                 take_second;
  logic                                 fresh_prefer_second_q;
  logic                                 fresh_take_second;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_slot
    assign slot_push[slot] = valid_q[NumStages-1] && accept_q[NumStages-1][slot] &&
        !slot_full[slot] && !flush_i;

    ond_fifo #(
        .Width       ($bits(coef_t)),
        .Depth       (Depth),
        .ClearStorage(1'b1)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(flush_i),
        .push_i (slot_push[slot]),
        .data_i (coef_t'(result_q[NumSteps-1][slot])),
        .pop_i  (slot_pop[slot]),
        .data_o (slot_data[slot]),
        .empty_o(slot_empty[slot]),
        .full_o (slot_full[slot]),
        .count_o(slot_count[slot])
    );
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
    localparam int unsigned First = lane * CandidatesPerLane;
    localparam int unsigned Second = First + 1;

    assign take_second[lane] = slot_empty[First] || (prefer_second_q[lane] && !slot_empty[Second]);
    assign r_valid_o[lane] = alive_q && !flush_i && !(slot_empty[First] && slot_empty[Second]);
    assign slot_pop[First] = r_pop_i[lane] && !flush_i && !take_second[lane];
    assign slot_pop[Second] = r_pop_i[lane] && !flush_i && take_second[lane];
    assign r_o[lane] = take_second[lane] ? slot_data[Second] : slot_data[First];
  end

  // FRESH BIT FIFOS
  logic [CandidatesPerLane-1:0]                 fresh_push;
  logic [CandidatesPerLane-1:0]                 fresh_pop;
  logic [CandidatesPerLane-1:0]                 fresh_empty;
  logic [CandidatesPerLane-1:0]                 fresh_full;
  logic [CandidatesPerLane-1:0][ FreshBits-1:0] fresh_data;
  logic [CandidatesPerLane-1:0][CountWidth-1:0] fresh_count;

  for (genvar part = 0; part < CandidatesPerLane; part++) begin : gen_fresh
    assign fresh_push[part] = valid1_q && !fresh_full[part] && !flush_i;

    ond_fifo #(
        .Width       (FreshBits),
        .Depth       (Depth),
        .ClearStorage(1'b1)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(flush_i),
        .push_i (fresh_push[part]),
        .data_i (fresh1_q[part]),
        .pop_i  (fresh_pop[part]),
        .data_o (fresh_data[part]),
        .empty_o(fresh_empty[part]),
        .full_o (fresh_full[part]),
        .count_o(fresh_count[part])
    );
  end

  assign fresh_take_second = fresh_empty[0] || (fresh_prefer_second_q && !fresh_empty[1]);
  assign fresh_valid_o = alive_q && !flush_i && !(fresh_empty[0] && fresh_empty[1]);
  assign fresh_pop[0] = fresh_pop_i && !flush_i && !fresh_take_second;
  assign fresh_pop[1] = fresh_pop_i && !flush_i && fresh_take_second;
  assign fresh_o = fresh_take_second ? fresh_data[1] : fresh_data[0];

  // TURN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_second_q       <= '0;
      fresh_prefer_second_q <= 1'b0;
    end else if (flush_i) begin
      prefer_second_q       <= '0;
      fresh_prefer_second_q <= 1'b0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (r_pop_i[lane]) begin
          prefer_second_q[lane] <= !take_second[lane];
        end
      end
      if (fresh_pop_i) begin
        fresh_prefer_second_q <= !fresh_take_second;
      end
    end
  end

  // START LEVEL
  logic filled_q;
  logic filled_d;

  always_comb begin
    filled_d = !flush_i;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (slot_count[slot] < CountWidth'(StartLevel)) begin
        filled_d = 1'b0;
      end
    end
    for (int part = 0; part < CandidatesPerLane; part++) begin
      if (fresh_count[part] < CountWidth'(StartLevel)) begin
        filled_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= 1'b0;
    end else begin
      filled_q <= filled_d;
    end
  end

  assign filled_o = filled_q && !flush_i;

  // ASSERTIONS
  `OND_ASSERT(UniformPopOnlyValid, (r_pop_i & ~r_valid_o) == '0)
  `OND_ASSERT(UniformFreshPopOnlyValid, fresh_pop_i |-> fresh_valid_o)
  `OND_ASSERT(UniformMaskedWidth, valid1_q |-> ((x1_q[0] & ~mask_q) == '0))
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_check
    `OND_ASSERT(UniformValueBelowModulus, r_valid_o[lane] |-> (r_o[lane] < cfg_i.q))
    `OND_ASSERT_KNOWN(UniformValueKnown, r_valid_o[lane], r_o[lane])
  end
  `OND_COVER(UniformLaneFallsBack, r_pop_i[0] && slot_empty[0] && !slot_empty[1])
  `OND_COVER(UniformCandidateRejected, valid_q[NumStages-1] && !accept_q[NumStages-1][0])

endmodule
