// Entropy source model: random words on a valid/ready port
module ond_tb_entropy
  import ond_tb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        valid_o,
    input  logic        ready_i,
    output logic [31:0] data_o
);

  ond_tb_rng   rng = new(1);
  int unsigned words_taken = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rng = new(seed_of("entropy", ond_tb_knobs::seed));
      valid_o <= 1'b0;
      data_o  <= '0;
    end else begin
      if (valid_o && ready_i) words_taken++;
      if (!valid_o || ready_i) begin
        if (!rng.chance(ond_tb_knobs::entropy_gap_percent)) begin
          valid_o <= 1'b1;
          data_o  <= rng.next() [31:0];
        end else begin
          valid_o <= 1'b0;
        end
      end
    end
  end

  data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 valid_o && !ready_i |=> valid_o && $stable(
      data_o
  ));

endmodule
