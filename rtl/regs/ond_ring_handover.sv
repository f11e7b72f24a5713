// Checked copy of the record fields that the ring manager holds while a job runs
module ond_ring_handover
  import ond_pkg::*;
#(
    parameter int unsigned RingWidth  = RingIdWidth,
    parameter int unsigned IndexWidth = 16
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  load_i,
    input  logic                  retry_i,     // attempt goes from 0 to 1
    input  logic [ RingWidth-1:0] ring_i,      // fields loaded with the job
    input  logic [IndexWidth-1:0] index_i,
    input  logic [          15:0] tag_i,
    // primary copy, held in the hand-over register
    input  logic [ RingWidth-1:0] primary_ring_i,
    input  logic [IndexWidth-1:0] primary_index_i,
    input  logic [          15:0] primary_tag_i,
    input  logic                  primary_attempt_i,
    // fields from the copy whose parity holds
    output logic [ RingWidth-1:0] ring_o,
    output logic [IndexWidth-1:0] index_o,
    output logic [          15:0] tag_o,
    output logic                  attempt_o,
    output logic                  restore_o,   // write the primary copy from the outputs
    output logic                  fault_o
);

  `include "ond_assert.svh"

  typedef struct packed {
    logic [RingWidth-1:0]  ring;
    logic [IndexWidth-1:0] index;
    logic [15:0]           tag;
    logic                  attempt;
  } fields_t;

  localparam logic FieldsOddWidth = 1'($bits(fields_t) % 2);

  fields_t fields_load;
  fields_t primary;
  fields_t fields;
  fields_t fields_check_n_q;  // inverted
  logic    primary_parity_q;
  logic    check_parity_q;  // over the inverted bits
  logic    loaded_q;  // the hand-over register has been written since reset
  logic    primary_ok;
  logic    check_ok;
  logic    fault_q;

  always_comb begin
    fields_load.ring    = ring_i;
    fields_load.index   = index_i;
    fields_load.tag     = tag_i;
    fields_load.attempt = 1'b0;
    primary.ring        = primary_ring_i;
    primary.index       = primary_index_i;
    primary.tag         = primary_tag_i;
    primary.attempt     = primary_attempt_i;
  end

  // The hand-over register carries no reset, so it is checked only once it
  // has been loaded
  assign primary_ok = !loaded_q || ((^primary) == primary_parity_q);
  assign check_ok   = (^fields_check_n_q) == check_parity_q;
  assign fields     = primary_ok ? primary : ~fields_check_n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fields_check_n_q <= '1;
      check_parity_q   <= FieldsOddWidth;
      primary_parity_q <= 1'b0;
      loaded_q         <= 1'b0;
      fault_q          <= 1'b0;
    end else begin
      if (load_i) begin
        fields_check_n_q <= ~fields_load;
        check_parity_q   <= (^fields_load) ^ FieldsOddWidth;
        primary_parity_q <= ^fields_load;
        loaded_q         <= 1'b1;
      end else if (retry_i) begin
        // The attempt bit goes from 0 to 1, so each parity toggles
        fields_check_n_q.attempt <= 1'b0;
        check_parity_q           <= !check_parity_q;
        primary_parity_q         <= !primary_parity_q;
      end else if (!primary_ok && check_ok) begin
        primary_parity_q <= check_parity_q ^ FieldsOddWidth;
      end else if (primary_ok && !check_ok) begin
        fields_check_n_q <= ~primary;
        check_parity_q   <= primary_parity_q ^ FieldsOddWidth;
      end
      fault_q <= !primary_ok || !check_ok;
    end
  end

  assign ring_o    = fields.ring;
  assign index_o   = fields.index;
  assign tag_o     = fields.tag;
  assign attempt_o = fields.attempt;
  assign restore_o = !primary_ok && check_ok && !load_i && !retry_i;
  assign fault_o   = fault_q;

  // ASSERTIONS
  `OND_ASSERT(HandoverCopiesAgree, (loaded_q && primary_ok && check_ok) |-> (primary == ~fields_check_n_q))
  `OND_ASSERT(HandoverFaultAfterMismatch, (!primary_ok || !check_ok) |=> fault_o)
  `OND_ASSERT_KNOWN(HandoverCheckKnown, 1'b1, {check_ok, fault_o})

endmodule
