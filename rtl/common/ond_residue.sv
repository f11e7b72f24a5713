// Residue mod 127 of an unsigned value
`include "ond_assert.svh"

module ond_residue #(
  parameter int unsigned Width = 31
) (
  input  logic [                Width-1:0] value_i,
  output logic [ond_pkg::ResidueWidth-1:0] residue_o
);

  localparam int unsigned ChunkWidth = ond_pkg::ResidueWidth;
  localparam int unsigned NumChunks = (Width + ChunkWidth - 1) / ChunkWidth;
  localparam int unsigned PaddedWidth = NumChunks * ChunkWidth;
  localparam int unsigned MaxLevels = 8;

  typedef logic [ChunkWidth-1:0] chunk_t;

  // Terms left after a number of 3:2 levels
  function automatic int unsigned terms_at(int unsigned level);
    int unsigned count;
    count = NumChunks;
    for (int unsigned step = 0; step < MaxLevels; step++) begin
      if (step < level && count > 2) begin
        count = count - count / 3;
      end
    end
    return count;
  endfunction

  logic   [PaddedWidth-1:0] padded;
  chunk_t                   operand_a;
  chunk_t                   operand_b;
  logic   [   ChunkWidth:0] sum;
  chunk_t                   sum_plus_one;
  chunk_t                   folded;

  assign padded = PaddedWidth'(value_i);

  // CARRY-SAVE TREE
  // Every carry is rotated by one bit, because 2^7 is 1 mod 127.
  for (genvar level = 0; level <= MaxLevels; level++) begin : gen_level
    chunk_t terms[NumChunks];

    if (level == 0) begin : gen_chunks
      for (genvar index = 0; index < NumChunks; index++) begin : gen_chunk
        assign terms[index] = padded[index*ChunkWidth+:ChunkWidth];
      end
    end else if (terms_at(level - 1) > 2) begin : gen_compress
      localparam int unsigned NumGroups = terms_at(level - 1) / 3;
      for (genvar group = 0; group < NumGroups; group++) begin : gen_group
        chunk_t first;
        chunk_t second;
        chunk_t third;
        chunk_t carry;
        assign first = gen_level[level-1].terms[3*group];
        assign second = gen_level[level-1].terms[3*group+1];
        assign third = gen_level[level-1].terms[3*group+2];
        assign carry = (first & second) | (first & third) | (second & third);
        assign terms[2*group] = first ^ second ^ third;
        assign terms[2*group+1] = {carry[ChunkWidth-2:0], carry[ChunkWidth-1]};
      end
      for (genvar index = 3 * NumGroups; index < NumChunks; index++) begin : gen_pass
        if (index < terms_at(level - 1)) begin : gen_used
          assign terms[index-NumGroups] = gen_level[level-1].terms[index];
        end
      end
      for (genvar index = terms_at(level); index < NumChunks; index++) begin : gen_unused
        assign terms[index] = '0;
      end
    end else begin : gen_copy
      assign terms = gen_level[level-1].terms;
    end
  end

  // END-AROUND CARRY ADD
  assign operand_a = gen_level[MaxLevels].terms[0];

  if (NumChunks > 1) begin : gen_pair
    assign operand_b = gen_level[MaxLevels].terms[1];
  end else begin : gen_single
    assign operand_b = '0;
  end

  // The sum and the sum plus one are formed side by side, and the carry out
  // picks one, so the end-around carry adds no second chain.
  assign sum = {1'b0, operand_a} + {1'b0, operand_b};
  assign sum_plus_one = operand_a + operand_b + chunk_t'(1);
  assign folded = sum[ChunkWidth] ? sum_plus_one : sum[ChunkWidth-1:0];

  assign residue_o = (folded == '1) ? '0 : folded;

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(value_i)) begin
      assert (residue_o < ond_pkg::ResidueWidth'(ond_pkg::ResidueModulus))
      else $error("%m: residue out of range");
    end
  end
`endif

endmodule
