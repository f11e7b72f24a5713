// One Trivium instance advanced 64 steps a cycle
module ond_smp_trivium
  import ond_smp_pkg::*;
#(
    localparam int unsigned StateWidth = 288,
    localparam int unsigned StepsPerCycle = 64
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  logic                     load_i,
    input  logic [     KeyWidth-1:0] key_i,
    input  logic [      IvWidth-1:0] iv_i,
    input  logic                     step_i,
    output logic [StepsPerCycle-1:0] z_o
);

  `include "ond_assert.svh"

  // State bit i holds s(i+1) of the Trivium specification, key bit j is
  // loaded into s(j+1) and IV bit j into s(j+94).
  logic [StateWidth-1:0] state_q;
  logic [StateWidth-1:0] state_d;
  logic [StateWidth-1:0] state_next;
  logic [StateWidth-1:0] state_load;

  // UNROLLED UPDATE
  // The earliest tap that sees a new bit is 65 steps away, so the 64 steps
  // below flatten to one XOR of a few state bits per output.
  always_comb begin
    logic [StateWidth-1:0] state;
    logic t1;
    logic t2;
    logic t3;
    state = state_q;
    for (int step = 0; step < StepsPerCycle; step++) begin
      t1 = state[65] ^ state[92];
      t2 = state[161] ^ state[176];
      t3 = state[242] ^ state[287];
      z_o[step] = t1 ^ t2 ^ t3;
      t1 = t1 ^ (state[90] & state[91]) ^ state[170];
      t2 = t2 ^ (state[174] & state[175]) ^ state[263];
      t3 = t3 ^ (state[285] & state[286]) ^ state[68];
      state = {state[286:177], t2, state[175:93], t1, state[91:0], t3};
    end
    state_next = state;
  end

  // KEY AND IV LOAD
  always_comb begin
    state_load = '0;
    state_load[KeyWidth-1:0] = key_i;
    state_load[93+:IvWidth] = iv_i;
    state_load[287:285] = 3'b111;
  end

  always_comb begin
    state_d = state_q;
    if (clear_i) begin
      state_d = '0;
    end else if (load_i) begin
      state_d = state_load;
    end else if (step_i) begin
      state_d = state_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else begin
      state_q <= state_d;
    end
  end

  `OND_ASSERT(TriviumLoadNotStep, !(load_i && step_i))
  `OND_ASSERT_KNOWN(TriviumStateKnown, 1'b1, state_q)

endmodule
