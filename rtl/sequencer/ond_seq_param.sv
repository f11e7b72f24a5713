// PARAM command: block collection from the load stream and generator start
module ond_seq_param
  import ond_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,      // transfer of the block accepted
    input  logic                        set_i,
    input  logic                        flush_i,
    // load stream and transfer end
    input  logic                        ld_valid_i,
    output logic                        ld_ready_o,
    input  raw_t         [NumLanes-1:0] ld_data_i,
    input  logic                        xfer_done_i,
    input  logic                        xfer_ok_i,
    // parameter generator
    output logic                        pg_start_o,
    output logic                        pg_set_o,
    output param_block_t                pg_block_o,
    input  logic                        pg_done_i,
    input  logic                        pg_ok_i,
    output logic                        idle_o,
    output logic                        fail_o
);

  `include "ond_assert.svh"

  localparam int unsigned ParamWords = 4;
  localparam int unsigned WordCountWidth = 3;

  typedef enum logic [1:0] {
    ParamIdle    = 2'd0,
    ParamCollect = 2'd1,
    ParamStart   = 2'd2,
    ParamRun     = 2'd3
  } param_state_e;

  param_state_e                      state_q;
  param_state_e                      state_d;
  raw_t         [    ParamWords-1:0] words_q;
  logic         [WordCountWidth-1:0] count_q;
  logic                              xfer_ok_q;
  logic                              set_q;
  logic                              full;
  logic                              take;
  logic                              xfer_ok;

  assign full       = (count_q >= WordCountWidth'(ParamWords));
  assign ld_ready_o = (state_q == ParamCollect) && !full;
  assign take       = ld_ready_o && ld_valid_i;
  assign xfer_ok    = xfer_ok_q || (xfer_done_i && xfer_ok_i);

  // STATE MACHINE
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ParamIdle: begin
        if (start_i) begin
          state_d = ParamCollect;
        end
      end
      ParamCollect: begin
        if (full && xfer_ok) begin
          state_d = ParamStart;
        end
      end
      ParamStart: state_d = ParamRun;
      ParamRun: begin
        if (pg_done_i) begin
          state_d = ParamIdle;
        end
      end
      default: state_d = ParamIdle;
    endcase
    if (flush_i) begin
      state_d = ParamIdle;
    end
  end

  // BLOCK WORDS
  // A load group holds B words, so one group fills the block in the large
  // build and four groups in the small one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= ParamIdle;
      words_q   <= '0;
      count_q   <= '0;
      xfer_ok_q <= 1'b0;
      set_q     <= 1'b0;
    end else begin
      state_q <= state_d;
      if (start_i && (state_q == ParamIdle)) begin
        count_q   <= '0;
        xfer_ok_q <= 1'b0;
        set_q     <= set_i;
      end else begin
        if (take) begin
          for (int unsigned lane = 0; lane < NumLanes; lane++) begin
            for (int unsigned word = 0; word < ParamWords; word++) begin
              if (32'(count_q) + lane == word) begin
                words_q[word] <= ld_data_i[lane];
              end
            end
          end
          count_q <= count_q + WordCountWidth'(NumLanes);
        end
        if ((state_q == ParamCollect) && xfer_done_i && xfer_ok_i) begin
          xfer_ok_q <= 1'b1;
        end
      end
    end
  end

  assign pg_start_o = (state_q == ParamStart);
  assign pg_set_o   = set_q;
  assign pg_block_o = param_block_t'(words_q);
  assign idle_o     = (state_q == ParamIdle);
  assign fail_o     = (state_q == ParamRun) && pg_done_i && !pg_ok_i;

  // ASSERTIONS
  `OND_ASSERT(ParamStartWhenIdle, start_i |-> (state_q == ParamIdle))
  `OND_ASSERT(ParamCountBound, count_q <= WordCountWidth'(ParamWords))
  `OND_ASSERT(ParamDoneWhenRunning, pg_done_i |-> (state_q == ParamRun) || flush_i || idle_o)
  `OND_ASSERT_KNOWN(ParamStateKnown, 1'b1, state_q)

endmodule
