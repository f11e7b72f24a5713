// Progress watchdog of the running job
module ond_seq_watchdog
  import ond_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        accept_i,
    input  logic        count_en_i,  // job running, not in recovery
    input  logic        progress_i,
    input  logic        pause_i,     // bus or entropy wait
    input  logic [15:0] limit_i,
    output logic        fire_o
);

  `include "ond_assert.svh"

  // The count that fires is registered one below the limit, so that the
  // compare starts from flops. A limit of 0 is taken as 1.
  logic [15:0] last_q;
  logic [15:0] count_q;
  logic        fire_q;
  logic        reached;

  assign reached = (count_q >= last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q  <= 16'(ProgressLimitReset - 1);
      count_q <= '0;
      fire_q  <= 1'b0;
    end else begin
      last_q <= (limit_i == '0) ? '0 : (limit_i - 16'd1);
      fire_q <= 1'b0;
      if (accept_i || !count_en_i || progress_i) begin
        count_q <= '0;
      end else if (!pause_i) begin
        if (reached) begin
          fire_q  <= 1'b1;
          count_q <= '0;
        end else begin
          count_q <= count_q + 16'd1;
        end
      end
    end
  end

  assign fire_o = fire_q;

  // ASSERTIONS
  `OND_ASSERT(WatchdogFiresWithoutProgress, fire_o |-> $past(count_en_i && !progress_i && !pause_i))
  `OND_ASSERT_KNOWN(WatchdogFireKnown, 1'b1, fire_o)

endmodule
