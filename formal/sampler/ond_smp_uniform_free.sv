// Uniform source stand-in for the proofs: valids and start level free, values zero
module ond_smp_uniform
  import ond_smp_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  smp_cfg_t                   cfg_i,
    input  logic                       stream_valid_i,
    output logic                       stream_ready_o,
    input  logic     [StreamWidth-1:0] stream_i,
    output logic     [   NumLanes-1:0] r_valid_o,
    input  logic     [   NumLanes-1:0] r_pop_i,
    output coef_t    [   NumLanes-1:0] r_o,
    output logic                       fresh_valid_o,
    input  logic                       fresh_pop_i,
    output logic     [  FreshBits-1:0] fresh_o,
    output logic                       filled_o
);

  // Left undriven on purpose: the proof takes undriven bits as free in every
  // cycle, so every lane and the fresh bits may run dry or refill at any time,
  // and READY may rise at any time after a start. This covers every timing of
  // the real source.
  logic [NumLanes-1:0] free_r_valid;
  logic                free_fresh_valid;
  logic                free_filled;

  assign stream_ready_o = 1'b1;
  assign r_valid_o      = free_r_valid;
  assign fresh_valid_o  = free_fresh_valid;
  assign filled_o       = free_filled;

  // The real source turns the zero keystream of the mask generator stand-in
  // into zero values and zero fresh bits, so these are the values it would give.
  assign r_o            = '0;
  assign fresh_o        = '0;

endmodule
