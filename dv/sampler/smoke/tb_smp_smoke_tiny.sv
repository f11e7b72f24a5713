// Smoke test of the sampler top at n = 8, the size of the formal proofs
module tb_smp_smoke_tiny;

  tb_smp_smoke #(.MinLogDim(3)) tb ();

endmodule
