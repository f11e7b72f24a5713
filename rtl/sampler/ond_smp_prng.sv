// Mask generator: four keyed Trivium streams reseeded from the entropy port
module ond_smp_prng
  import ond_smp_pkg::*;
#(
    localparam int unsigned WarmupCycles = 18,  // 1,152 steps at 64 a cycle
    localparam int unsigned WarmupWidth = $clog2(WarmupCycles + 1),
    localparam int unsigned SeedCountWidth = $clog2(SeedWords + 1),
    localparam int unsigned InstanceWidth = StreamWidth / NumInstances
) (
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

  `include "ond_assert.svh"

  logic                                        alive_q;
  logic [     SeedWords-1:0][EntropyWidth-1:0] seed_q;
  logic [     SeedWords-1:0][EntropyWidth-1:0] seed_d;
  logic [SeedCountWidth-1:0]                   seed_count_q;
  logic [SeedCountWidth-1:0]                   seed_count_d;
  logic                                        pending_q;
  logic                                        pending_d;
  logic [   WarmupWidth-1:0]                   warmup_q;
  logic [   WarmupWidth-1:0]                   warmup_d;
  logic                                        running_q;
  logic                                        running_d;

  logic                                        seed_full;
  logic                                        take;
  logic                                        load;
  logic                                        step;
  logic [      KeyWidth-1:0]                   key;
  logic [       IvWidth-1:0]                   iv;

  // SEED INTAKE
  // Words are taken as soon as there is room, so the next seed is held
  // before the reseed that needs it.
  assign seed_full       = (seed_count_q == SeedCountWidth'(SeedWords));
  assign entropy_ready_o = alive_q && !clear_i && !seed_full;
  assign take            = entropy_valid_i && entropy_ready_o;

  assign key             = {seed_q[2][15:0], seed_q[1], seed_q[0]};
  assign iv              = {seed_q[4], seed_q[3], seed_q[2][31:16]};

  // RESEED
  // A reseed request stops the current stream at once. The load waits until
  // all five words of the held seed have been taken.
  assign load            = !clear_i && (reseed_i || pending_q) && seed_full;
  assign step            = (warmup_q != '0) || (running_q && stream_ready_i);

  always_comb begin
    seed_d       = seed_q;
    seed_count_d = seed_count_q;
    pending_d    = pending_q;
    warmup_d     = warmup_q;
    running_d    = running_q;

    if (take) begin
      seed_d[seed_count_q] = entropy_data_i;
      seed_count_d         = seed_count_q + 1'b1;
    end

    if (reseed_i) begin
      pending_d = 1'b1;
      running_d = 1'b0;
    end

    if (warmup_q != '0) begin
      warmup_d = warmup_q - 1'b1;
      if (warmup_q == WarmupWidth'(1) && !pending_d) begin
        running_d = 1'b1;
      end
    end

    if (load) begin
      seed_d       = '0;
      seed_count_d = '0;
      pending_d    = 1'b0;
      warmup_d     = WarmupWidth'(WarmupCycles);
      running_d    = 1'b0;
    end

    if (clear_i) begin
      seed_d       = '0;
      seed_count_d = '0;
      pending_d    = 1'b0;
      warmup_d     = '0;
      running_d    = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q      <= 1'b0;
      seed_q       <= '0;
      seed_count_q <= '0;
      pending_q    <= 1'b0;
      warmup_q     <= '0;
      running_q    <= 1'b0;
    end else begin
      alive_q      <= 1'b1;
      seed_q       <= seed_d;
      seed_count_q <= seed_count_d;
      pending_q    <= pending_d;
      warmup_q     <= warmup_d;
      running_q    <= running_d;
    end
  end

  // INSTANCES
  // One key for all, instance i takes the IV XOR i so that no two streams
  // are equal.
  for (genvar index = 0; index < NumInstances; index++) begin : gen_instance
    ond_smp_trivium u_trivium (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear_i),
        .load_i (load),
        .key_i  (key),
        .iv_i   (iv ^ IvWidth'(index)),
        .step_i (step && !load),
        .z_o    (stream_o[index*InstanceWidth+:InstanceWidth])
    );
  end

  assign stream_valid_o = running_q;

  // ASSERTIONS
  `OND_ASSERT(PrngSeedCountInRange, seed_count_q <= SeedCountWidth'(SeedWords))
  `OND_ASSERT(PrngNotRunningWhileWarming, !(running_q && warmup_q != '0))
  `OND_ASSERT(PrngLoadOnlyFullSeed, load |-> seed_full)
  `OND_ASSERT(PrngStopsOnReseed, reseed_i |=> !stream_valid_o)
  `OND_ASSERT(PrngStopsOnClear, clear_i |=> !stream_valid_o && seed_count_q == '0)
  `OND_ASSERT(PrngWarmupLength, load |=> (warmup_q == WarmupWidth'(WarmupCycles)))
  `OND_ASSERT_HANDSHAKE(PrngStream, stream_valid_o && !reseed_i && !clear_i, stream_ready_i,
                        stream_o)
  `OND_ASSERT_KNOWN(PrngEntropyReadyKnown, 1'b1, entropy_ready_o)
  `OND_COVER(PrngReseedWaitsForEntropy, reseed_i && !seed_full)
  `OND_COVER(PrngReseedWhileWarming, reseed_i && warmup_q != '0)

endmodule
