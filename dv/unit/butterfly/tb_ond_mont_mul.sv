// Unit test of the Montgomery multiplier against wide integer arithmetic
module tb_ond_mont_mul;
  import ond_pkg::*;

  localparam int unsigned Width = CoefWidth;
  localparam longint unsigned Radix = 64'd1 << Width;
  localparam int unsigned RandomPerModulus = 3000;
  localparam int unsigned WrongInversePerModulus = 300;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned Seed = 1;

  typedef logic [127:0] wide_t;

  // Moduli under test; the large build also runs the small ones
  localparam int unsigned NumSmallModuli = 4;
  localparam int unsigned NumLargeModuli = 4;
  localparam longint unsigned SmallModuli[NumSmallModuli] = '{
      64'd7681,
      64'd12289,
      64'd8380417,
      64'd16777213
  };
  localparam longint unsigned LargeModuli[NumLargeModuli] = '{
      64'd2147483647,
      64'd2147483629,
      64'd2013265921,
      64'd1073479681
  };

  typedef struct {
    longint unsigned a;
    longint unsigned b;
    longint unsigned p;
    longint unsigned p_inv_neg;
    longint unsigned issue_cycle;
    bit              check_product;
  } request_t;

  logic  clk;
  logic  rst_n;
  logic  valid;
  coef_t a;
  coef_t b;
  coef_t p;
  coef_t p_inv_neg;
  logic  valid_out;
  coef_t product;
  coef_t quotient;
  logic  reduced;
  logic  low_nonzero;

  ond_mont_mul u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .valid_i      (valid),
    .a_i          (mul_operand(a)),
    .b_i          (mul_operand(b)),
    .p_i          (p),
    .p_inv_neg_i  (p_inv_neg),
    .valid_o      (valid_out),
    .product_o    (product),
    .quotient_o   (quotient),
    .reduced_o    (reduced),
    .low_nonzero_o(low_nonzero)
  );

  // CLOCK AND WATCHDOG
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // REFERENCE MODEL
  function automatic longint unsigned power_mod(longint unsigned base, longint unsigned exponent,
                                                longint unsigned modulus);
    wide_t result;
    wide_t square;
    result = 1;
    square = wide_t'(base) % wide_t'(modulus);
    while (exponent != 0) begin
      if (exponent[0]) result = (result * square) % wide_t'(modulus);
      square = (square * square) % wide_t'(modulus);
      exponent >>= 1;
    end
    return longint'(result);
  endfunction

  // -p^-1 mod R by Newton iteration, each step doubling the good bits
  function automatic longint unsigned negated_inverse(longint unsigned modulus);
    longint unsigned inverse;
    inverse = modulus;
    for (int step = 0; step < 6; step++) begin
      inverse = inverse * (64'd2 - modulus * inverse);
    end
    return (Radix - (inverse % Radix)) % Radix;
  endfunction

  // Expected outputs straight from the definitions
  function automatic longint unsigned expected_product(request_t request);
    longint unsigned r_inverse;
    wide_t value;
    r_inverse = power_mod(Radix % request.p, request.p - 2, request.p);
    value = (wide_t'(request.a) * wide_t'(request.b)) % wide_t'(request.p);
    return longint'((value * wide_t'(r_inverse)) % wide_t'(request.p));
  endfunction

  function automatic longint unsigned expected_quotient(request_t request);
    wide_t t;
    t = wide_t'(request.a) * wide_t'(request.b);
    return longint'(((t % wide_t'(Radix)) * wide_t'(request.p_inv_neg)) % wide_t'(Radix));
  endfunction

  function automatic wide_t expected_sum(request_t request);
    return wide_t'(request.a) * wide_t'(request.b) +
        wide_t'(expected_quotient(request)) * wide_t'(request.p);
  endfunction

  // SCOREBOARD
  request_t    pending[$];
  int unsigned passed;
  int unsigned failed;

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL: %s", what);
    end
  endtask

  // The quotient leaves the multiplier a cycle before its product
  coef_t quotient_late;

  always @(posedge clk) begin
    quotient_late <= quotient;
  end

  always @(posedge clk) begin
    if (rst_n && valid_out) begin
      request_t request;
      wide_t    sum;
      if (pending.size() == 0) begin
        check(1'b0, "product with no request");
      end else begin
        request = pending.pop_front();
        sum = expected_sum(request);
        check(cycle == request.issue_cycle + MulLatency, $sformatf(
              "latency %0d for a=%0d b=%0d", cycle - request.issue_cycle, request.a, request.b));
        check(longint'(quotient_late) == expected_quotient(request), $sformatf(
              "quotient %0d for a=%0d b=%0d p=%0d", quotient_late, request.a, request.b, request.p));
        check(low_nonzero == ((sum % wide_t'(Radix)) != 0), $sformatf(
              "low_nonzero %0b for a=%0d b=%0d p=%0d", low_nonzero, request.a, request.b, request.p
              ));
        if (request.check_product) begin
          check(longint'(product) == expected_product(request), $sformatf(
                "product %0d expected %0d for a=%0d b=%0d p=%0d",
                product,
                expected_product(
                    request
                ),
                request.a,
                request.b,
                request.p
                ));
          check(reduced == ((sum >> Width) >= wide_t'(request.p)), $sformatf(
                "reduced %0b for a=%0d b=%0d p=%0d", reduced, request.a, request.b, request.p));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !valid_out && pending.size() != 0
        && cycle > pending[0].issue_cycle + MulLatency) begin
      check(1'b0, "product missing");
      void'(pending.pop_front());
    end
  end

  // STIMULUS
  task automatic issue(longint unsigned a_value, longint unsigned b_value, bit check_product);
    request_t request;
    @(negedge clk);
    valid = 1'b1;
    a = coef_t'(a_value);
    b = coef_t'(b_value);
    request.a = a_value;
    request.b = b_value;
    request.p = longint'(p);
    request.p_inv_neg = longint'(p_inv_neg);
    request.issue_cycle = cycle;
    request.check_product = check_product;
    pending.push_back(request);
    @(posedge clk);
    #1;
    valid = 1'b0;
    a = 'x;
    b = 'x;
  endtask

  task automatic drain();
    repeat (MulLatency + 2) @(posedge clk);
    check(pending.size() == 0, "pipeline not drained");
  endtask

  function automatic longint unsigned random_below(longint unsigned limit);
    longint unsigned value;
    value = {$urandom(), $urandom()};
    return value % limit;
  endfunction

  task automatic run_modulus(longint unsigned modulus);
    longint unsigned edges[7];
    longint unsigned p_value;
    p_value = modulus;
    @(negedge clk);
    p = coef_t'(p_value);
    p_inv_neg = coef_t'(negated_inverse(p_value));
    edges = '{0, 1, 2, p_value - 2, p_value - 1, Radix % p_value, p_value / 2};

    // Edge operands, every pair, back to back
    foreach (edges[i]) begin
      foreach (edges[j]) begin
        issue(edges[i], edges[j], 1'b1);
      end
    end

    // Random operands with random bubbles
    for (int unsigned index = 0; index < RandomPerModulus; index++) begin
      if ($urandom_range(7) == 0) @(posedge clk);
      issue(random_below(p_value), random_below(p_value), 1'b1);
    end
    drain();

    // A wrong -p^-1 must leave a nonzero low half
    @(negedge clk);
    p_inv_neg = coef_t'(negated_inverse(p_value) ^ (64'd1 << $urandom_range(Width - 1)));
    for (int unsigned index = 0; index < WrongInversePerModulus; index++) begin
      issue(random_below(p_value - 1) + 1, random_below(p_value - 1) + 1, 1'b0);
    end
    drain();
  endtask

  initial begin
    void'($urandom(Seed));
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    valid = 1'b0;
    a = '0;
    b = '0;
    p = coef_t'(SmallModuli[0]);
    p_inv_neg = '0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    foreach (SmallModuli[index]) begin
      if (SmallModuli[index] < Radix) run_modulus(SmallModuli[index]);
    end
    foreach (LargeModuli[index]) begin
      if (LargeModuli[index] < Radix) run_modulus(LargeModuli[index]);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "Montgomery multiplier unit test failed");
    $finish;
  end

endmodule
