// Job hand-over register and the record fields held while the job runs
module ond_ring_handover
  import ond_pkg::*;
#(
    parameter  int unsigned RingWidth  = RingIdWidth,
    parameter  int unsigned IndexWidth = 16,
    localparam int unsigned DescWords  = DescriptorWords
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        load_i,
    input  logic                        retry_i,
    input  descriptor_t                 descriptor_i,
    input  logic        [DescWords-1:0] parity_i,      // per descriptor word, from the buffer
    input  logic        [RingWidth-1:0] ring_i,
    input  logic        [IndexWidth-1:0] index_i,
    input  logic        [          7:0] slot_mask_i,
    input  logic        [  NumSets-1:0] set_mask_i,
    // to the sequencer
    output job_t                        job_o,
    output job_parity_t                 job_parity_o,
    // fields of the record, taken from the copy whose parity holds
    output logic        [RingWidth-1:0] ring_o,
    output logic        [IndexWidth-1:0] index_o,
    output logic        [         15:0] tag_o,
    output logic                        attempt_o,
    output logic                        fault_o
);

  `include "ond_assert.svh"

  typedef struct packed {
    logic [RingWidth-1:0]  ring;
    logic [IndexWidth-1:0] index;
    logic [15:0]           tag;
    logic                  attempt;
  } fields_t;

  localparam logic FieldsOddWidth = 1'($bits(fields_t) % 2);

  // HAND-OVER REGISTER
  // The descriptor keeps the word parity of the prefetch buffer, so a flip
  // here or in the sequencer's copy is found against the parity of the fetch.
  // Payload carries no reset, the valid flag is the ring manager's.
  descriptor_t              descriptor_q;
  logic        [DescWords-1:0] word_parity_q;
  logic        [        7:0] slot_mask_q;
  logic        [  NumSets-1:0] set_mask_q;
  logic                      mask_parity_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      descriptor_q  <= descriptor_i;
      word_parity_q <= parity_i;
      slot_mask_q   <= slot_mask_i;
      set_mask_q    <= set_mask_i;
      mask_parity_q <= ^{slot_mask_i, set_mask_i};
    end
  end

  // RECORD FIELDS
  // A primary and an inverted copy, each with its own parity. The record
  // takes the copy whose parity holds, and a copy that fails is written
  // again from the other one.
  fields_t fields_load;
  fields_t fields_q;
  fields_t fields_check_n_q;
  logic    fields_parity_q;
  logic    fields_parity_check_n_q;
  logic    primary_ok;
  logic    check_ok;
  fields_t fields;
  logic    fault_q;

  always_comb begin
    fields_load.ring    = ring_i;
    fields_load.index   = index_i;
    fields_load.tag     = descriptor_i.header.tag;
    fields_load.attempt = 1'b0;
  end

  assign primary_ok = (^fields_q) == fields_parity_q;
  assign check_ok   = (^fields_check_n_q) == fields_parity_check_n_q;
  assign fields     = primary_ok ? fields_q : ~fields_check_n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fields_q                <= '0;
      fields_parity_q         <= 1'b0;
      fields_check_n_q        <= '1;
      fields_parity_check_n_q <= FieldsOddWidth;
      fault_q                 <= 1'b0;
    end else begin
      if (load_i) begin
        fields_q                <= fields_load;
        fields_parity_q         <= ^fields_load;
        fields_check_n_q        <= ~fields_load;
        fields_parity_check_n_q <= (^fields_load) ^ FieldsOddWidth;
      end else if (retry_i) begin
        // The attempt bit goes from 0 to 1, so each parity toggles
        fields_q.attempt                <= 1'b1;
        fields_parity_q                 <= !fields_parity_q;
        fields_check_n_q.attempt        <= 1'b0;
        fields_parity_check_n_q         <= !fields_parity_check_n_q;
      end else if (!primary_ok && check_ok) begin
        fields_q        <= ~fields_check_n_q;
        fields_parity_q <= fields_parity_check_n_q ^ FieldsOddWidth;
      end else if (primary_ok && !check_ok) begin
        fields_check_n_q        <= ~fields_q;
        fields_parity_check_n_q <= fields_parity_q ^ FieldsOddWidth;
      end
      fault_q <= !primary_ok || !check_ok;
    end
  end

  // OUTPUTS
  always_comb begin
    job_o            = '0;
    job_o.descriptor = descriptor_q;
    job_o.ring       = RingIdWidth'(fields.ring);
    job_o.index      = 16'(fields.index);
    job_o.attempt    = fields.attempt;
    job_o.slot_mask  = slot_mask_q;
    job_o.set_mask   = set_mask_q;
  end

  assign job_parity_o.words = word_parity_q;
  assign job_parity_o.masks = mask_parity_q;
  assign ring_o             = fields.ring;
  assign index_o            = fields.index;
  assign tag_o              = fields.tag;
  assign attempt_o          = fields.attempt;
  assign fault_o            = fault_q;

  // ASSERTIONS
  `OND_ASSERT(HandoverFieldsAgree, (primary_ok && check_ok) |-> (fields_q == ~fields_check_n_q))
  `OND_ASSERT(HandoverFaultAfterMismatch, (!primary_ok || !check_ok) |=> fault_o)
  `OND_ASSERT_KNOWN(HandoverFieldsKnown, 1'b1, fields)

endmodule
