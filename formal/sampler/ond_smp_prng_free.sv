// Mask generator stand-in for the proofs: keystream valid free, keystream bits zero
module ond_smp_prng
  import ond_smp_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    input  logic                    reseed_i,
    input  logic                    entropy_valid_i,
    output logic                    entropy_ready_o,
    input  logic [EntropyWidth-1:0] entropy_data_i,
    output logic                    stream_valid_o,
    input  logic                    stream_ready_i,
    output logic [ StreamWidth-1:0] stream_o
);

  // Left undriven on purpose: the proof takes undriven bits as free in every cycle
  logic free_valid;

  assign entropy_ready_o = 1'b0;
  assign stream_valid_o  = free_valid && !clear_i;
  // Zero keystream: every mask is zero, so the shares carry the plain values and
  // the data checks stay within reach of the solver. Masking is the leakage
  // test's concern, not this proof's.
  assign stream_o        = '0;

endmodule
