// Slot tags, per-job shadow flags and set invalidation
module ond_seq_tags
  import ond_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   accept_i,
    // command planned without error
    input  logic                   plan_i,
    input  logic                   writes_slot_i,
    input  slot_id_t               dst_i,
    input  domain_e                dst_domain_i,
    input  logic                   set_i,            // the job's set
    input  logic     [        7:0] known_next_i,
    input  logic                   param_i,          // the command is a PARAM
    input  logic                   param_set_i,
    // job that ended in an error
    input  logic                   fail_i,
    input  logic     [        7:0] dst_mask_i,
    input  logic     [        7:0] ecc_slots_i,
    input  logic     [NumSets-1:0] ecc_sets_i,
    // state
    output logic     [        7:0] tag_valid_o,
    output logic     [        7:0] tag_domain_o,     // 1 for NTT
    output logic     [        7:0] tag_set_o,
    output logic     [        7:0] known_o,
    output logic     [NumSets-1:0] param_sets_o,     // sets whose PARAM the job started
    output logic     [NumSets-1:0] set_invalidate_o
);

  `include "ond_assert.svh"

  localparam int unsigned SlotCount = 1 << SlotIdWidth;
  localparam logic [SlotCount-1:0] BuildSlots = SlotCount'((1 << NumSlots) - 1);

  logic [SlotCount-1:0] tag_valid_q;
  logic [SlotCount-1:0] tag_domain_q;
  logic [SlotCount-1:0] tag_set_q;
  logic [SlotCount-1:0] known_q;
  logic [  NumSets-1:0] param_sets_q;
  logic [  NumSets-1:0] set_invalidate_q;

  // A destination tag is set when its command is planned, ahead of the
  // writes, because later commands are planned while it runs. An error then
  // invalidates every destination of the job anyway.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q      <= '0;
      tag_domain_q     <= '0;
      tag_set_q        <= '0;
      known_q          <= '0;
      param_sets_q     <= '0;
      set_invalidate_q <= '0;
    end else begin
      set_invalidate_q <= '0;
      if (accept_i) begin
        known_q      <= '0;
        param_sets_q <= '0;
      end

      if (plan_i) begin
        known_q <= known_next_i;
        if (writes_slot_i) begin
          tag_valid_q[dst_i]  <= 1'b1;
          tag_domain_q[dst_i] <= (dst_domain_i == DomainNtt);
          tag_set_q[dst_i]    <= set_i;
        end
        if (param_i) begin
          for (int unsigned slot = 0; slot < SlotCount; slot++) begin
            if (tag_set_q[slot] == param_set_i) begin
              tag_valid_q[slot] <= 1'b0;
            end
          end
          param_sets_q[param_set_i]     <= 1'b1;
          set_invalidate_q[param_set_i] <= 1'b1;
        end
      end

      if (fail_i) begin
        tag_valid_q      <= tag_valid_q & ~(dst_mask_i | ecc_slots_i);
        set_invalidate_q <= ecc_sets_i | param_sets_q;
      end
    end
  end

  assign tag_valid_o      = tag_valid_q;
  assign tag_domain_o     = tag_domain_q;
  assign tag_set_o        = tag_set_q;
  assign known_o          = known_q;
  assign param_sets_o     = param_sets_q;
  assign set_invalidate_o = set_invalidate_q;

  // ASSERTIONS
  `OND_ASSERT(TagsPlanOrFail, !(plan_i && fail_i))
  `OND_ASSERT(TagsParamWritesNoSlot, (plan_i && param_i) |-> !writes_slot_i)
  `OND_ASSERT(TagsOutsideBuildInvalid, (tag_valid_q & ~BuildSlots) == '0)
  `OND_ASSERT_KNOWN(TagsKnown, 1'b1, tag_valid_q)

endmodule
