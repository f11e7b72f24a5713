// Unit test of the mask generator against the Python Trivium model
module tb_prng;
  import ond_smp_pkg::*;
  import ond_smp_unit_pkg::*;

  localparam int unsigned NumCases = 8;
  localparam int unsigned CyclesPerCase = 8;
  localparam int unsigned WarmupCycles = 18;
  localparam int unsigned TimeoutCycles = 200000;
  localparam string SeedFile = "dv/tests/cases/smp_prng_seeds.hex";
  localparam string StreamFile = "dv/tests/cases/smp_prng_stream.hex";

  // first eight keystream bytes of eSTREAM Trivium set 1, vector 0, as a word
  localparam logic [63:0] PublishedSet1Vector0 = 64'h9C7A_0D73_FF86_EB38;

  // BENCH
  ond_smp_unit_if #(.TimeoutCycles(TimeoutCycles)) bench ();

  logic clk;
  assign clk = bench.clk;

  // DEVICE UNDER TEST
  logic                    clear;
  logic                    reseed;
  logic                    entropy_valid;
  logic                    entropy_ready;
  logic [EntropyWidth-1:0] entropy_data;
  logic                    stream_valid;
  logic                    stream_ready;
  logic [ StreamWidth-1:0] stream;

  ond_smp_prng dut (
      .clk_i          (clk),
      .rst_ni         (bench.rst_n),
      .clear_i        (clear),
      .reseed_i       (reseed),
      .entropy_valid_i(entropy_valid),
      .entropy_ready_o(entropy_ready),
      .entropy_data_i (entropy_data),
      .stream_valid_o (stream_valid),
      .stream_ready_i (stream_ready),
      .stream_o       (stream)
  );

  // EXPECTED VALUES
  logic [EntropyWidth-1:0] seeds         [    NumCases*SeedWords];
  logic [ StreamWidth-1:0] streams       [NumCases*CyclesPerCase];

  // ENTROPY SOURCE
  // Offers words from a queue, with random idle cycles while gaps are on.
  logic [EntropyWidth-1:0] entropy_queue [                     $];
  int                      entropy_taken;
  bit                      entropy_gaps;

  always @(posedge clk) begin
    if (entropy_valid && entropy_ready) begin
      void'(entropy_queue.pop_front());
      entropy_taken++;
    end
  end

  always @(negedge clk) begin
    if (entropy_queue.size() != 0 && (!entropy_gaps || $urandom_range(3) != 0)) begin
      entropy_valid <= 1'b1;
      entropy_data  <= entropy_queue[0];
    end else begin
      entropy_valid <= 1'b0;
      entropy_data  <= $urandom;
    end
  end

  // STREAM SINK
  bit stream_gaps;

  always @(negedge clk) begin
    stream_ready <= !stream_gaps || ($urandom_range(2) != 0);
  end

  task automatic pulse_reseed();
    @(negedge clk);
    reseed = 1'b1;
    @(negedge clk);
    reseed = 1'b0;
  endtask

  task automatic pulse_clear();
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
  endtask

  task automatic offer_seed(int unsigned index);
    for (int word = 0; word < SeedWords; word++) begin
      entropy_queue.push_back(seeds[index*SeedWords+word]);
    end
  endtask

  task automatic collect(int unsigned index, string name);
    int taken;
    taken = 0;
    while (taken < CyclesPerCase) begin
      @(posedge clk);
      if (stream_valid && stream_ready) begin
        check(stream === streams[index*CyclesPerCase+taken], $sformatf(
              "%s cycle %0d stream %h expected %h",
              name,
              taken,
              stream,
              streams[index*CyclesPerCase+taken]
              ));
        taken++;
      end
    end
  endtask

  // Cycles from the reseed's load edge to the first valid stream word,
  // sampled between edges
  task automatic wait_stream(int unsigned limit, output int unsigned waited);
    int start;
    start = cycle;
    while (!stream_valid && (cycle - start) < limit) begin
      @(negedge clk);
    end
    waited = cycle - start;
  endtask

  // TESTS
  int unsigned waited;
  int unsigned taken_before;

  initial begin
    $readmemh(SeedFile, seeds);
    $readmemh(StreamFile, streams);
    check(!$isunknown(seeds[NumCases*SeedWords-1]), "seed file read in full");
    check(!$isunknown(streams[NumCases*CyclesPerCase-1]), "stream file read in full");
    check(streams[0][63:0] === PublishedSet1Vector0, "model file holds the published vector");

    clear = 1'b0;
    reseed = 1'b0;
    entropy_gaps = 1'b0;
    stream_gaps = 1'b0;
    entropy_queue.push_back(32'hDEAD_BEEF);
    repeat (3) @(posedge clk);
    check(!entropy_ready && !stream_valid, "no ready or valid in reset");
    check(entropy_taken == 0, "no entropy word taken in reset");
    entropy_queue.delete();
    bench.release_reset();

    // published vectors, one seed after another
    offer_seed(0);
    wait (entropy_taken == SeedWords);
    @(posedge clk);
    check(!stream_valid, "no stream before the first reseed");
    pulse_reseed();
    wait_stream(100, waited);
    check(waited == WarmupCycles, $sformatf("first stream after %0d cycles", waited));
    offer_seed(1);
    collect(0, "estream_set1_vector0");
    check(entropy_taken == 2 * SeedWords, "next seed taken while the stream runs");

    for (int unsigned index = 1; index < NumCases; index++) begin
      entropy_gaps = (index % 2) == 0;
      stream_gaps  = index >= 3;
      pulse_reseed();
      check(!stream_valid, $sformatf("stream stopped by reseed %0d", index));
      if (index + 1 < NumCases) begin
        offer_seed(index + 1);
      end
      collect(index, $sformatf("case %0d", index));
    end

    // a reseed waits for all five words of its seed
    stream_gaps  = 1'b0;
    entropy_gaps = 1'b0;
    wait (entropy_queue.size() == 0);
    pulse_reseed();
    repeat (40) begin
      @(posedge clk);
      check(!stream_valid, "no stream while the seed is missing");
    end
    for (int word = 0; word < SeedWords - 1; word++) begin
      entropy_queue.push_back(seeds[3*SeedWords+word]);
    end
    repeat (40) begin
      @(posedge clk);
      check(!stream_valid, "no stream while the seed is partly taken");
    end
    entropy_queue.push_back(seeds[3*SeedWords+SeedWords-1]);
    wait_stream(100, waited);
    check(waited >= WarmupCycles, $sformatf("late seed gives a stream after %0d", waited));
    collect(3, "case 3 from a late seed");

    // a second reseed during the warm-up restarts it with the next seed
    offer_seed(4);
    wait (entropy_queue.size() == 0);
    @(posedge clk);
    pulse_reseed();
    offer_seed(5);
    repeat (5) @(posedge clk);
    check(!stream_valid, "warming");
    wait (entropy_queue.size() == 0);
    @(posedge clk);
    pulse_reseed();
    collect(5, "reseed during warm-up");

    // clear drops the held seed and the state
    offer_seed(6);
    wait (entropy_queue.size() == 0);
    @(posedge clk);
    taken_before = entropy_taken;
    pulse_clear();
    @(posedge clk);
    check(!stream_valid, "stream stopped by clear");
    check(dut.seed_q == '0, "held seed zeroed by clear");
    for (int index = 0; index < NumInstances; index++) begin
      check(stream[index*64+:64] == '0, "instance state zeroed by clear");
    end
    pulse_reseed();
    repeat (40) begin
      @(posedge clk);
      check(!stream_valid, "no stream from a cleared seed");
    end
    offer_seed(7);
    wait_stream(100, waited);
    collect(7, "case 7 after clear");
    check(entropy_taken == taken_before + SeedWords, "one seed taken after clear");

    // clear held high takes no entropy
    offer_seed(2);
    @(negedge clk);
    clear = 1'b1;
    taken_before = entropy_taken;
    repeat (20) @(posedge clk);
    check(entropy_taken == taken_before, "no entropy taken while cleared");
    @(negedge clk);
    clear = 1'b0;
    pulse_reseed();
    collect(2, "case 2 after a long clear");

    // reset in mid-stream
    offer_seed(1);
    wait (entropy_queue.size() == 0);
    pulse_reseed();
    wait_stream(100, waited);
    repeat (2) @(posedge clk);
    bench.assert_reset();
    offer_seed(4);
    repeat (2) @(posedge clk);
    check(!stream_valid && !entropy_ready, "reset stops the stream and the port");
    bench.release_reset();
    @(posedge clk);
    check(!stream_valid, "no stream in the first cycle after reset");
    wait (entropy_queue.size() == 0);
    pulse_reseed();
    collect(4, "case 4 after reset");

    finish("prng unit test");
  end

endmodule
