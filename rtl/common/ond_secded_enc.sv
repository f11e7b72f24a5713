// SECDED encoder: extended Hamming code over DataWidth bits
module ond_secded_enc #(
  parameter int unsigned DataWidth = 31,
  parameter int unsigned CodeWidth = DataWidth + ond_pkg::ecc_width(DataWidth)
) (
  input  logic [DataWidth-1:0] data_i,
  output logic [CodeWidth-1:0] code_o  // {check bits, data}
);
endmodule
