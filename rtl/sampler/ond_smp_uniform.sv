// Uniform source: values mod q by rejection, fresh bits, and their FIFOs
module ond_smp_uniform
  import ond_smp_pkg::*;
#(
    parameter int unsigned Depth = 16,  // entries of each FIFO, two per lane
    parameter int unsigned StartLevel = Depth,
    localparam int unsigned NumSlots = NumLanes * CandidatesPerLane,
    localparam int unsigned WideWidth = CandidateWidth + 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned FreshOffset = NumSlots * CandidateWidth,
    localparam int unsigned SettleCycles = 3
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

  logic                                    alive_q;

  // MODULUS MULTIPLES
  // Derived from cfg_i in two register stages. The candidate pipeline is held
  // off for SettleCycles after a flush, while they follow a new modulus.
  candidate_t                              mask_q;
  candidate_t                              q1_q;
  candidate_t                              q2_q;
  candidate_t                              q4_q;
  candidate_t                              partial_q;
  candidate_t                              limit_q;
  logic       [$clog2(SettleCycles+1)-1:0] settle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q   <= 1'b0;
      mask_q    <= '0;
      q1_q      <= '0;
      q2_q      <= '0;
      q4_q      <= '0;
      partial_q <= '0;
      limit_q   <= '0;
    end else begin
      alive_q   <= 1'b1;
      mask_q    <= candidate_t'((CandidateWidth + 1)'(1) << (6'(cfg_i.k) + 6'd2)) - 1'b1;
      q1_q      <= candidate_t'(cfg_i.q);
      q2_q      <= candidate_t'(cfg_i.q) << 1;
      q4_q      <= candidate_t'(cfg_i.q) << 2;
      partial_q <= (cfg_i.m[2] ? q4_q : '0) + (cfg_i.m[1] ? q2_q : '0);
      limit_q   <= partial_q + (cfg_i.m[0] ? q1_q : '0);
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
  // Stage 1 masks each candidate to k + 2 bits, stage 2 compares it with
  // m*q and subtracts 4q, stages 3 and 4 subtract 2q and q.
  logic                                              take;
  logic                                              valid1_q;
  logic                                              valid2_q;
  logic                                              valid3_q;
  logic                                              valid4_q;
  candidate_t [         NumSlots-1:0]                x1_q;
  candidate_t [         NumSlots-1:0]                x2_q;
  candidate_t [         NumSlots-1:0]                x3_q;
  coef_t      [         NumSlots-1:0]                x4_q;
  logic       [         NumSlots-1:0]                accept2_q;
  logic       [         NumSlots-1:0]                accept3_q;
  logic       [         NumSlots-1:0]                accept4_q;
  logic       [CandidatesPerLane-1:0][FreshBits-1:0] fresh1_q;

  assign take = stream_valid_i && stream_ready_o && !flush_i && (settle_q == '0);

  // The carry network is written out as a Kogge-Stone tree, because
  // synthesis built ripple chains here that left too little slack.
  function automatic logic [WideWidth-1:0] prefix_subtract(candidate_t lhs, candidate_t rhs);
    candidate_t generate_bits;
    candidate_t propagate_bits;
    candidate_t next_generate;
    candidate_t next_propagate;
    generate_bits = lhs & ~rhs;
    propagate_bits = lhs ^ ~rhs;
    generate_bits[0] = generate_bits[0] | propagate_bits[0];
    for (int unsigned span = 1; span < CandidateWidth; span = span * 2) begin
      next_generate  = generate_bits;
      next_propagate = propagate_bits;
      for (int unsigned index = span; index < CandidateWidth; index++) begin
        next_generate[index] = generate_bits[index] |
            (propagate_bits[index] & generate_bits[index-span]);
        next_propagate[index] = propagate_bits[index] & propagate_bits[index-span];
      end
      generate_bits  = next_generate;
      propagate_bits = next_propagate;
    end
    return {
      generate_bits[CandidateWidth-1], (lhs ^ ~rhs) ^ {generate_bits[CandidateWidth-2:0], 1'b1}
    };
  endfunction

  // value - multiple where that is not negative, else value
  function automatic candidate_t reduce(candidate_t value, candidate_t multiple);
    logic [WideWidth-1:0] difference;
    difference = prefix_subtract(value, multiple);
    return difference[WideWidth-1] ? difference[CandidateWidth-1:0] : value;
  endfunction

  function automatic logic below(candidate_t value, candidate_t limit);
    logic [WideWidth-1:0] difference;
    difference = prefix_subtract(value, limit);
    return !difference[WideWidth-1];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q  <= 1'b0;
      valid2_q  <= 1'b0;
      valid3_q  <= 1'b0;
      valid4_q  <= 1'b0;
      x1_q      <= '0;
      x2_q      <= '0;
      x3_q      <= '0;
      x4_q      <= '0;
      accept2_q <= '0;
      accept3_q <= '0;
      accept4_q <= '0;
      fresh1_q  <= '0;
    end else if (flush_i) begin
      valid1_q  <= 1'b0;
      valid2_q  <= 1'b0;
      valid3_q  <= 1'b0;
      valid4_q  <= 1'b0;
      x1_q      <= '0;
      x2_q      <= '0;
      x3_q      <= '0;
      x4_q      <= '0;
      accept2_q <= '0;
      accept3_q <= '0;
      accept4_q <= '0;
      fresh1_q  <= '0;
    end else begin
      valid1_q <= take;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
      valid4_q <= valid3_q;

      for (int slot = 0; slot < NumSlots; slot++) begin
        x1_q[slot] <= take ? stream_i[slot*CandidateWidth+:CandidateWidth] & mask_q : '0;
        x2_q[slot] <= valid1_q ? reduce(x1_q[slot], q4_q) : '0;
        accept2_q[slot] <= valid1_q && below(x1_q[slot], limit_q);
        x3_q[slot] <= valid2_q ? reduce(x2_q[slot], q2_q) : '0;
        accept3_q[slot] <= valid2_q && accept2_q[slot];
        x4_q[slot] <= valid3_q ? coef_t'(reduce(x3_q[slot], q1_q)) : '0;
        accept4_q[slot] <= valid3_q && accept3_q[slot];
      end

      for (int part = 0; part < CandidatesPerLane; part++) begin
        fresh1_q[part] <= take ? stream_i[FreshOffset+part*FreshBits+:FreshBits] : '0;
      end
    end
  end

  // LANE FIFOS
  // Each candidate slot fills its own FIFO. A lane pops its two FIFOs in
  // turn, falling back to the other one while the preferred one is empty,
  // so both stay near full and together cover a reseed. The values are
  // independent, so the order does not matter.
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
    assign slot_push[slot] = valid4_q && accept4_q[slot] && !slot_full[slot] && !flush_i;

    ond_fifo #(
        .Width($bits(coef_t)),
        .Depth(Depth)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(flush_i),
        .push_i (slot_push[slot]),
        .data_i (x4_q[slot]),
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
        .Width(FreshBits),
        .Depth(Depth)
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
  `OND_COVER(UniformCandidateRejected, valid4_q && !accept4_q[0])

endmodule
