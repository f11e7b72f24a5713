// Sampler testbench around a block built with n from 8
module tb_smp_reduced;

  localparam int unsigned ReducedLogDim = 3;

  tb_smp #(.MinLogDim(ReducedLogDim)) tb ();

endmodule
