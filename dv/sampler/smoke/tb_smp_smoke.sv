// Smoke test of the sampler top against a direct computation of the coefficients
module tb_smp_smoke #(
    parameter int unsigned MinLogDim = 8
);

  localparam time ClockPeriod = 2.5ns;
  localparam int unsigned MaxCycles = 200000;

  logic        clk;
  logic        rst_n;

  logic [ 7:0] awaddr;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wvalid;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [ 7:0] araddr;
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready;

  logic        in_valid;
  logic        in_ready;
  logic [63:0] in_share0;
  logic [63:0] in_share1;
  logic        in_last;
  logic        out_valid;
  logic        out_ready;
  logic [31:0] out_share0;
  logic [31:0] out_share1;
  logic        out_last;
  logic        out_error;
  logic        entropy_valid;
  logic        entropy_ready;
  logic [31:0] entropy_data;
  logic        irq;

  ond_smp_top #(
      .MinLogDim(MinLogDim)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i (awaddr),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (wdata),
      .s_axil_wstrb_i  (wstrb),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready),
      .s_axil_araddr_i (araddr),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready),
      .in_valid_i      (in_valid),
      .in_ready_o      (in_ready),
      .in_share0_i     (in_share0),
      .in_share1_i     (in_share1),
      .in_last_i       (in_last),
      .out_valid_o     (out_valid),
      .out_ready_i     (out_ready),
      .out_share0_o    (out_share0),
      .out_share1_o    (out_share1),
      .out_last_o      (out_last),
      .out_error_o     (out_error),
      .entropy_valid_i (entropy_valid),
      .entropy_ready_o (entropy_ready),
      .entropy_data_i  (entropy_data),
      .irq_o           (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  // EXPECTED BEATS
  typedef struct {
    longint unsigned value;
    bit              zero;
    bit              last;
    bit              error;
  } beat_t;

  typedef enum int {
    AbortTwoOpen,    // head inside the first polynomial, the second started
    AbortHeadLast,   // head is beat n of the first, the second started
    AbortTailOnly,   // first polynomial's input ended, no second
    AbortWhileLong,  // first packet too long, its extra beats being dropped
    AbortTwice       // a second ABORT while the closing beats wait
  } abort_case_e;

  beat_t           expected       [$];
  longint unsigned modulus;
  int unsigned     errors;
  int unsigned     beats_seen;
  bit              ready_random;
  bit              hold_output;
  bit              hold_on_last;
  bit              entropy_random;
  int unsigned     ready_percent;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  // REGISTER ACCESS
  task automatic reg_write(logic [7:0] addr, logic [31:0] data, output logic [1:0] resp);
    @(negedge clk);
    awaddr  = addr;
    awvalid = 1'b1;
    wdata   = data;
    wstrb   = 4'hF;
    wvalid  = 1'b1;
    fork
      begin
        do @(posedge clk); while (!awready);
        @(negedge clk) awvalid = 1'b0;
      end
      begin
        do @(posedge clk); while (!wready);
        @(negedge clk) wvalid = 1'b0;
      end
    join
    bready = 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    @(negedge clk) bready = 1'b0;
  endtask

  task automatic reg_read(logic [7:0] addr, output logic [31:0] data);
    @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    do @(posedge clk); while (!arready);
    @(negedge clk) arvalid = 1'b0;
    rready = 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    @(negedge clk) rready = 1'b0;
  endtask

  task automatic configure(int unsigned eta, int unsigned log_n, longint unsigned q);
    logic [ 1:0] resp;
    logic [31:0] status;
    reg_write(8'h08, {20'd0, 4'(log_n + 8), 6'd0, 2'(eta)}, resp);
    if (resp != 2'b00) fail("CONFIG write refused");
    reg_write(8'h0C, 32'(q), resp);
    if (resp != 2'b00) fail("MODULUS write refused");
    reg_write(8'h04, 32'h1, resp);
    if (resp != 2'b00) fail("ENABLE write refused");
    modulus = q;
    do reg_read(8'h10, status); while (!status[1]);
  endtask

  // STREAM
  // Sends one packet of the given length and queues the coefficients that
  // the sampler must give for it.
  task automatic send_packet(int unsigned eta, int unsigned n, int unsigned beats,
                             int unsigned last_at);
    int unsigned needed_beats;
    bit stream[$];
    int unsigned complete;
    logic [63:0] values[$];
    logic [63:0] masks[$];
    needed_beats = (2 * eta * n + 63) / 64;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      values.push_back({$urandom, $urandom});
      masks.push_back({$urandom, $urandom});
      if (beat < needed_beats && beat <= last_at) begin
        for (int bit_index = 0; bit_index < 64; bit_index++)
        stream.push_back(values[beat][bit_index]);
      end
    end
    complete = stream.size() / (2 * eta);
    for (int unsigned index = 0; index < n; index++) begin
      beat_t expect_beat;
      expect_beat.last = (index == n - 1);
      if (index < complete) begin
        int sum;
        sum = 0;
        for (int unsigned k = 0; k < eta; k++) begin
          sum += stream[2*eta*index+k];
          sum -= stream[2*eta*index+eta+k];
        end
        expect_beat.value = (sum < 0) ? modulus - longint'(-sum) : longint'(sum);
        expect_beat.zero  = 1'b0;
        expect_beat.error = (last_at != needed_beats - 1) && (index == n - 1);
      end else begin
        expect_beat.value = 0;
        expect_beat.zero  = 1'b1;
        expect_beat.error = 1'b1;
      end
      expected.push_back(expect_beat);
    end
    for (int unsigned beat = 0; beat < beats; beat++) begin
      @(negedge clk);
      in_valid  = 1'b1;
      in_share0 = values[beat] ^ masks[beat];
      in_share1 = masks[beat];
      in_last   = (beat == last_at);
      do @(posedge clk); while (!in_ready);
    end
    @(negedge clk);
    in_valid = 1'b0;
    in_last  = 1'b0;
  endtask

  // OUTPUT CHECK
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      beat_t expect_beat;
      beats_seen++;
      if (out_share0 >= modulus || out_share1 >= modulus) begin
        fail($sformatf("share out of range: %0d %0d", out_share0, out_share1));
      end
      if (expected.size() == 0) begin
        fail("unexpected output beat");
      end else begin
        expect_beat = expected.pop_front();
        if (expect_beat.zero) begin
          if (out_share0 != 0 || out_share1 != 0) fail("zero beat with nonzero shares");
        end else if ((longint'(out_share0) + longint'(out_share1)) % modulus != expect_beat.value) begin
          fail($sformatf(
               "beat %0d: %0d + %0d mod %0d, expected %0d",
               beats_seen,
               out_share0,
               out_share1,
               modulus,
               expect_beat.value
               ));
        end
        if (out_last != expect_beat.last)
          fail($sformatf("beat %0d: last %0b", beats_seen, out_last));
        if (out_error != expect_beat.error) begin
          fail($sformatf("beat %0d: error %0b", beats_seen, out_error));
        end
      end
    end
  end

  always @(negedge clk) begin
    if (hold_on_last && out_valid && out_last) hold_output = 1'b1;
    out_ready     <= !hold_output && (!ready_random || ($urandom_range(99) < ready_percent));
    entropy_valid <= !entropy_random || $urandom_range(1);
    entropy_data  <= $urandom;
  end

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while (expected.size() != 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (expected.size() != 0) fail($sformatf("%0d beats missing", expected.size()));
  endtask

  // S1: cycles from one first beat to the next
  longint unsigned start_cycles[$];
  longint unsigned cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (dut.poly_start) start_cycles.push_back(cycle);
  end

  task automatic back_to_back(int unsigned eta, int unsigned log_n, longint unsigned q,
                              int unsigned count);
    int unsigned n;
    int unsigned beats;
    n = 1 << (MinLogDim + log_n);
    beats = (2 * eta * n + 63) / 64;
    configure(eta, log_n, q);
    start_cycles.delete();
    for (int unsigned poly = 0; poly < count; poly++) begin
      send_packet(eta, n, beats, beats - 1);
    end
    drain();
  endtask

  task automatic disable_block();
    logic [ 1:0] resp;
    logic [31:0] status;
    reg_write(8'h04, 32'h0, resp);
    do reg_read(8'h10, status); while (status[0]);
  endtask

  initial begin
    logic [31:0] value;
    logic [ 1:0] resp;
    errors = 0;
    beats_seen = 0;
    cycle = 0;
    ready_random = 0;
    hold_output = 0;
    hold_on_last = 0;
    entropy_random = 0;
    ready_percent = 100;
    rst_n = 1'b0;
    {awaddr, awvalid, wdata, wstrb, wvalid, bready, araddr, arvalid, rready} = '0;
    {in_valid, in_share0, in_share1, in_last} = '0;
    repeat (5) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // Back to back at full rate, with the first-beat spacing checked
    back_to_back(3, 0, 17, 3);
    for (int index = 1; index < start_cycles.size(); index++) begin
      longint unsigned spacing;
      spacing = start_cycles[index] - start_cycles[index-1];
      $display("spacing %0d cycles at n = %0d", spacing, 1 << MinLogDim);
      if (spacing > (1 << MinLogDim) + 32)
        fail($sformatf("polynomial spacing %0d cycles", spacing));
    end
    disable_block();

    back_to_back(2, 0, 3329, 3);
    disable_block();

    // Output backpressure, other sizes and the largest modulus
    ready_random  = 1;
    ready_percent = 60;
    back_to_back(3, 1, 64'h7FFF_FFFF, 2);
    disable_block();
    back_to_back(2, 2, 3329, 2);
    disable_block();
    ready_random = 0;

    if (MinLogDim == 8) begin
      // Short and long packets
      configure(3, 0, 3329);
      send_packet(3, 256, 5, 4);
      send_packet(3, 256, 27, 26);
      send_packet(3, 256, 24, 23);
      drain();
      check_count(8'h18, 2);
      disable_block();

      // ABORT cases, with the output held
      abort_case(AbortTwoOpen);
      check_count(8'h18, 4);
      abort_case(AbortHeadLast);
      check_count(8'h18, 5);
      abort_case(AbortTailOnly);
      check_count(8'h18, 6);
      abort_case(AbortWhileLong);
      check_count(8'h18, 7);
      abort_case(AbortTwice);
      check_count(8'h18, 9);

      // Entropy port valid in half the cycles, output ready in most
      entropy_random = 1;
      ready_random   = 1;
      ready_percent  = 90;
      back_to_back(3, 0, 8380417, 2);
      disable_block();
      entropy_random = 0;
      ready_random   = 0;
    end

    $display("%0d beats checked, %0d errors", beats_seen, errors);
    if (errors != 0) $fatal(1, "smoke test failed");
    $finish;
  end

  task automatic check_count(logic [7:0] addr, int unsigned count);
    logic [31:0] value;
    reg_read(addr, value);
    if (value != count) fail($sformatf("register %0h reads %0d, expected %0d", addr, value, count));
  endtask

  // ABORT cases. The offered beat must stay and be taken, then each open
  // polynomial whose beat n is not offered ends with one closing beat, and
  // the rest of the input packet is taken and dropped.
  task automatic abort_case(abort_case_e kind);
    logic [1:0] resp;
    int unsigned starts;
    int unsigned closings;
    beat_t head;
    beat_t closing;
    configure(2, 0, 3329);
    starts   = start_cycles.size();
    closings = (kind == AbortTwoOpen || kind == AbortTwice) ? 2 : 1;
    fork
      begin
        case (kind)
          AbortTailOnly:  send_packet(2, 256, 16, 15);
          AbortWhileLong: send_packet(2, 256, 40, 39);
          default: begin
            send_packet(2, 256, 16, 15);
            send_packet(2, 256, 16, 15);
          end
        endcase
      end
      begin
        case (kind)
          AbortHeadLast: begin
            hold_on_last = 1'b1;
            wait (hold_output);
            hold_on_last = 1'b0;
          end
          AbortTailOnly: begin
            wait (start_cycles.size() == starts + 1);
            repeat (18) @(posedge clk);
            hold_output = 1'b1;
          end
          AbortWhileLong: begin
            wait (start_cycles.size() == starts + 1);
            repeat (22) @(posedge clk);
            hold_output = 1'b1;
          end
          default: begin
            wait (start_cycles.size() == starts + 2);
            repeat (4) @(posedge clk);
            hold_output = 1'b1;
          end
        endcase
        repeat (30) @(posedge clk);
        if (!out_valid) fail("no beat offered before ABORT");
        head = expected[0];
        expected.delete();
        expected.push_back(head);
        closing.value = 0;
        closing.zero  = 1'b1;
        closing.last  = 1'b1;
        closing.error = 1'b1;
        repeat (closings) expected.push_back(closing);
        reg_write(8'h04, 32'h2, resp);
        repeat (5) @(posedge clk);
        if (kind == AbortTwice) reg_write(8'h04, 32'h2, resp);
        repeat (10) @(posedge clk);
        hold_output = 1'b0;
      end
    join
    drain();
    disable_block();
  endtask

  initial begin
    #(ClockPeriod * MaxCycles);
    $fatal(1, "time-out");
  end

endmodule
