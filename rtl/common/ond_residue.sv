// Residue mod 127 of an unsigned value
module ond_residue #(
  parameter int unsigned Width = 31
) (
  input  logic [Width-1:0]             value_i,
  output logic [ond_pkg::ResidueWidth-1:0] residue_o
);
endmodule
