// Descriptor checks of one held command, registered for the job's decision
module ond_seq_validate
  import ond_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   enable_i,     // index below the job's count
    input  opcode_e                opcode_i,
    input  slot_id_t               dst_i,
    input  slot_id_t               src_a_i,
    input  slot_id_t               src_b_i,
    input  logic     [        5:0] width_i,
    input  domain_e                domain_i,
    input  order_e                 order_i,
    input  logic                   set_i,
    input  logic     [        7:0] slot_mask_i,
    input  logic     [NumSets-1:0] set_mask_i,
    input  logic     [        5:0] p_bits_i,     // bit length of the job's modulus
    output error_e                 error_o,
    output logic                   is_param_o,
    output logic     [        7:0] dst_mask_o
);

  `include "ond_assert.svh"

  localparam logic [5:0] MinWidth = 6'd12;
  localparam logic [5:0] MaxWidth = 6'd32;

  // NAMED SLOTS
  logic names_dst;
  logic names_a;
  logic names_b;
  logic is_transfer;
  logic is_known;

  always_comb begin
    names_dst   = 1'b0;
    names_a     = 1'b0;
    names_b     = 1'b0;
    is_transfer = 1'b0;
    is_known    = 1'b1;
    unique case (opcode_i)
      OpLoad: begin
        names_dst   = 1'b1;
        is_transfer = 1'b1;
      end
      OpStore: begin
        names_a     = 1'b1;
        is_transfer = 1'b1;
      end
      OpNtt, OpIntt: begin
        names_dst = 1'b1;
        names_a   = 1'b1;
      end
      OpPmul, OpPmac, OpAdd, OpSub: begin
        names_dst = 1'b1;
        names_a   = 1'b1;
        names_b   = 1'b1;
      end
      OpParam: ;
      default: is_known = 1'b0;
    endcase
  end

  // FIELD CHECKS
  logic field_bad;
  logic range_bad;
  logic mask_bad;

  always_comb begin
    field_bad = !is_known;
    if (is_transfer) begin
      field_bad |= (width_i < MinWidth) || (width_i > MaxWidth);
      field_bad |= (domain_i == DomainCoef) && (order_i == OrderReversed);
    end
    if (opcode_i == OpStore) begin
      field_bad |= (width_i < p_bits_i);
    end

    range_bad = (names_dst && (32'(dst_i) >= NumSlots))
        || (names_a && (32'(src_a_i) >= NumSlots))
        || (names_b && (32'(src_b_i) >= NumSlots));

    mask_bad = (names_dst && !slot_mask_i[dst_i])
        || (names_a && !slot_mask_i[src_a_i])
        || (names_b && !slot_mask_i[src_b_i])
        || ((opcode_i == OpParam) && !set_mask_i[set_i]);
  end

  // REGISTERED RESULT
  error_e       error_d;
  logic   [7:0] dst_mask_d;

  always_comb begin
    error_d = ErrNone;
    if (enable_i) begin
      if (field_bad) begin
        error_d = ErrDescriptor;
      end else if (range_bad) begin
        error_d = ErrSlot;
      end else if (mask_bad) begin
        error_d = ErrPermission;
      end
    end
    dst_mask_d = '0;
    if (enable_i && names_dst) begin
      dst_mask_d[dst_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_o    <= ErrNone;
      is_param_o <= 1'b0;
      dst_mask_o <= '0;
    end else begin
      error_o    <= error_d;
      is_param_o <= enable_i && (opcode_i == OpParam);
      dst_mask_o <= dst_mask_d;
    end
  end

  // ASSERTIONS
  `OND_ASSERT(ValidateOneDestination, $onehot0(dst_mask_o))
  `OND_ASSERT(ValidateParamNamesNone, is_param_o |-> (dst_mask_o == '0))
  `OND_ASSERT_KNOWN(ValidateErrorKnown, 1'b1, error_o)

endmodule
