// Clock, reset and watchdog of a sampler unit testbench
interface ond_smp_unit_if #(
    parameter int unsigned TimeoutCycles = 200_000
);
  import ond_smp_unit_pkg::*;

  localparam time HalfPeriod = 5;

  logic clk;
  logic rst_n;

  // CLOCK
  initial clk = 1'b0;
  always #HalfPeriod clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // POWER-ON RESET
  // Reset falls after time 0, so that a random start state is cleared by an edge.
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  // Both change at the next falling edge, away from the DUT's sampling edge
  task automatic assert_reset();
    @(negedge clk);
    rst_n = 1'b0;
  endtask

  task automatic release_reset();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // WATCHDOG
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    check(0, $sformatf("watchdog: %0d cycles", TimeoutCycles));
    summary();
    $fatal(1, "test timed out after %0d cycles", TimeoutCycles);
  end

endinterface
