// Check counts and reference helpers of the sampler's unit testbenches
package ond_smp_unit_pkg;
  import ond_smp_pkg::*;

  typedef longint unsigned u64_t;

  localparam int unsigned MaxMessages = 30;

  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;  // rising clock edges, counted by ond_smp_unit_if

  // PASS AND FAIL COUNTS
  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxMessages) $display("FAIL %s (cycle %0d)", what, cycle);
    end
  endfunction

  function automatic void summary();
    $display("%0d passed, %0d failed", passed, failed);
  endfunction

  task automatic finish(string name);
    summary();
    if (failed != 0) $fatal(1, "%s failed", name);
    $finish;
  endtask

  // REFERENCE
  function automatic int unsigned bit_length(u64_t value);
    int unsigned length = 0;
    while ((u64_t'(1) << length) <= value) length++;
    return length;
  endfunction

  // Set bits of one group of a or b
  function automatic int unsigned ones(logic [GroupBits-1:0] bits);
    return int'(bits[0]) + int'(bits[1]) + int'(bits[2]);
  endfunction

  // A group of a and b bits; at eta 2 the third bits are zero in both shares
  function automatic smp_group_t make_group(int unsigned bits, bit eta3);
    smp_group_t value;
    value.a = GroupBits'(bits);
    value.b = GroupBits'(bits >> GroupBits);
    if (!eta3) begin
      value.a[2] = 1'b0;
      value.b[2] = 1'b0;
    end
    return value;
  endfunction

  // Configuration as the registers derive it from q when ENABLE is accepted
  function automatic smp_cfg_t make_cfg(u64_t q, bit eta3 = 1'b0, int unsigned log_n = MinLogN);
    smp_cfg_t value;
    int unsigned k = bit_length(q);
    value       = '0;
    value.eta3  = eta3;
    value.log_n = 2'(log_n - MinLogN);
    value.q     = coef_t'(q);
    value.k     = 5'(k);
    value.m     = 3'((u64_t'(1) << (k + 2)) / q);
    return value;
  endfunction

endpackage
