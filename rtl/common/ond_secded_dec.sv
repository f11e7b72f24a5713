// SECDED decoder: corrects one error and detects two
module ond_secded_dec #(
  parameter int unsigned DataWidth = 31,
  parameter int unsigned CodeWidth = DataWidth + ond_pkg::ecc_width(DataWidth)
) (
  input  logic [CodeWidth-1:0] code_i,
  output logic [DataWidth-1:0] data_o,
  output logic                 single_o,  // one bit corrected
  output logic                 double_o   // uncorrectable
);
endmodule
