// Issue pipeline: both address copies delayed to their points of use
module ond_seq_pipe
  import ond_pkg::*;
  import ond_seq_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // issue words of the two address generators
    input  issue_t                    issue_i,
    // Taps of the check copy are not used; a tap fault can only fail a check
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_t                    issue_check_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      hold_i,
    input  logic                      load_pass_i,
    input  logic                      verify_pass_i,         // read-only pass, taps from group X
    input  logic                      store_enable_i,
    input  logic                      credit_reset_i,
    output logic                      st_room_o,
    output logic                      mismatch_o,
    // load stream and job constants
    input  raw_t       [NumLanes-1:0] ld_data_i,
    input  logic                      const_load_i,
    input  coef_t                     job_p_i,
    input  coef_t                     job_p_inv_neg_i,
    input  coef_t                     job_r2_i,
    // parameter generator on lane 0
    input  logic                      pg_busy_i,
    input  lane_ctrl_t                pg_lane_ctrl_i,
    input  lane_ctrl_t                pg_lane_ctrl_check_i,
    input  operand_t                  pg_imm_x_i,
    input  operand_t                  pg_imm_y_i,
    input  operand_t                  pg_imm_w_i,
    input  coef_t                     pg_lane_p_i,
    input  coef_t                     pg_lane_p_inv_neg_i,
    // scratchpad and twiddle requests, issue cycle 0 and WriteDelay
    output sp_req_t                   sp_rd_x_o,
    output sp_req_t                   sp_rd_y_o,
    output sp_req_t                   sp_rd_w_o,
    output sp_req_t                   sp_rd_x_check_o,
    output sp_req_t                   sp_rd_y_check_o,
    output sp_req_t                   sp_rd_w_check_o,
    output sp_req_t                   sp_wr0_o,
    output sp_req_t                   sp_wr1_o,
    output sp_req_t                   sp_wr0_check_o,
    output sp_req_t                   sp_wr1_check_o,
    output tw_req_t                   tw_rd_o,
    output tw_req_t                   tw_rd_check_o,
    // lanes, ReadLatency
    output lane_ctrl_t [NumLanes-1:0] lane_ctrl_o,
    output lane_ctrl_t [NumLanes-1:0] lane_ctrl_check_o,
    output operand_t   [NumLanes-1:0] imm_x_o,
    output operand_t   [NumLanes-1:0] imm_y_o,
    output operand_t   [NumLanes-1:0] imm_w_o,
    output coef_t                     lane_p_o,
    output coef_t                     lane_p_inv_neg_o,
    // taps and store stream
    output chk_tap_t                  chk_tap_rd_o,
    output chk_tap_t                  chk_tap_wr_o,
    output logic                      st_valid_o,
    output logic                      st_poison_o,
    input  logic                      st_credit_i
);

  `include "ond_assert.svh"

  // Fields of the check copy that travel to a point of use
  typedef struct packed {
    sp_req_t                   rd_x;
    sp_req_t                   rd_y;
    sp_req_t                   rd_w;
    tw_req_t                   tw;
    lane_ctrl_t [NumLanes-1:0] lane;
    sp_req_t                   wr0;
    sp_req_t                   wr1;
    logic                      to_store;
  } check_issue_t;

  localparam int unsigned CreditWidth = $clog2(StoreFifoDepth + 1);
  localparam operand_t OperandOne = '{value: coef_t'(1), residue: residue_t'(1), poison: 1'b0};

  // LOAD RESIDUES
  // The residue is taken from the DMA's checked word ahead of the load
  // register, so a flip of the register shows as a residue mismatch in the lane.
  residue_t [NumLanes-1:0] load_residue;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_load_residue
    ond_residue #(
        .Width(CoefWidth)
    ) u_residue (
        .value_i  (coef_t'(ld_data_i[lane])),
        .residue_o(load_residue[lane])
    );
  end

  // ISSUE CYCLE 0
  logic         fire;
  logic         fire_check;
  logic         load_fire;
  issue_t       issue_d;
  check_issue_t check_d;

  assign fire       = issue_i.valid && !hold_i;
  assign fire_check = issue_check_i.valid && !hold_i;
  assign load_fire  = fire && load_pass_i;

  // A verify pass reads its slot as a store would, but sends nothing to the
  // DMA
  always_comb begin
    issue_d = fire ? issue_i : '0;
    if (verify_pass_i) begin
      issue_d.to_store = 1'b0;
    end

    check_d = '0;
    if (fire_check) begin
      check_d.rd_x = issue_check_i.rd_x;
      check_d.rd_y = issue_check_i.rd_y;
      check_d.rd_w = issue_check_i.rd_w;
      check_d.tw = issue_check_i.tw;
      check_d.lane = issue_check_i.lane;
      check_d.wr0 = issue_check_i.wr0;
      check_d.wr1 = issue_check_i.wr1;
      check_d.to_store = issue_check_i.to_store && !verify_pass_i;
    end
  end

  // The check copy is held inverted so that synthesis cannot merge it with
  // the primary copy and remove the comparison.
  // Valid and last act at the issue edge; past it each port has its own valid
  /* verilator lint_off UNUSEDSIGNAL */
  issue_t                      issue_q;
  /* verilator lint_on UNUSEDSIGNAL */
  check_issue_t                check_inv_q;
  coef_t        [NumLanes-1:0] load_value_q;
  residue_t     [NumLanes-1:0] load_residue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q        <= '0;
      check_inv_q    <= '1;
      load_value_q   <= '0;
      load_residue_q <= '0;
    end else begin
      issue_q     <= issue_d;
      check_inv_q <= ~check_d;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        load_value_q[lane]   <= load_fire ? coef_t'(ld_data_i[lane]) : '0;
        load_residue_q[lane] <= load_fire ? load_residue[lane] : '0;
      end
    end
  end

  assign sp_rd_x_o       = issue_q.rd_x;
  assign sp_rd_y_o       = issue_q.rd_y;
  assign sp_rd_w_o       = issue_q.rd_w;
  assign tw_rd_o         = issue_q.tw;
  assign sp_rd_x_check_o = ~check_inv_q.rd_x;
  assign sp_rd_y_check_o = ~check_inv_q.rd_y;
  assign sp_rd_w_check_o = ~check_inv_q.rd_w;
  assign tw_rd_check_o   = ~check_inv_q.tw;

  // Copy mismatch on the fields that are not compared downstream
  logic lane_store_mismatch;
  logic store_mismatch;
  logic credit_mismatch;
  logic mismatch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_q <= 1'b0;
    end else begin
      mismatch_q <= (fire != fire_check)
          || (fire && ((issue_i.last != issue_check_i.last)
          || (issue_i.to_store != issue_check_i.to_store)))
          || lane_store_mismatch || store_mismatch || credit_mismatch;
    end
  end

  assign mismatch_o = mismatch_q;

  // LANE FIELDS TO ReadLatency
  lane_ctrl_t [NumLanes-1:0] lane_q              [1:ReadLatency];
  lane_ctrl_t [NumLanes-1:0] lane_check_inv_q    [1:ReadLatency];
  chk_tap_t                  tap_rd_q            [1:ReadLatency];
  operand_t   [NumLanes-1:0] imm_y_q             [1:ReadLatency];
  logic                      lane_store_q        [1:ReadLatency];
  logic                      lane_store_check_n_q[1:ReadLatency];  // held inverted

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 1; stage <= ReadLatency; stage++) begin
        lane_q[stage]               <= '0;
        lane_check_inv_q[stage]     <= '1;
        tap_rd_q[stage]             <= '0;
        imm_y_q[stage]              <= '0;
        lane_store_q[stage]         <= 1'b0;
        lane_store_check_n_q[stage] <= 1'b1;
      end
    end else begin
      lane_store_check_n_q[1] <= check_inv_q.to_store;
      lane_q[1]               <= issue_q.lane;
      lane_check_inv_q[1]     <= check_inv_q.lane;
      tap_rd_q[1]             <= issue_q.tap_rd;
      lane_store_q[1]         <= issue_q.to_store;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        imm_y_q[1][lane] <= '{
            value: load_value_q[lane],
            residue: load_residue_q[lane],
            poison: 1'b0
        };
      end
      for (int unsigned stage = 2; stage <= ReadLatency; stage++) begin
        lane_q[stage]               <= lane_q[stage-1];
        lane_check_inv_q[stage]     <= lane_check_inv_q[stage-1];
        tap_rd_q[stage]             <= tap_rd_q[stage-1];
        imm_y_q[stage]              <= imm_y_q[stage-1];
        lane_store_q[stage]         <= lane_store_q[stage-1];
        lane_store_check_n_q[stage] <= lane_store_check_n_q[stage-1];
      end

      // Lane 0 takes the parameter generator's words into the registers that
      // drive it, so no select sits between them and the lane
      if (pg_busy_i) begin
        lane_q[ReadLatency][0]           <= pg_lane_ctrl_i;
        lane_check_inv_q[ReadLatency][0] <= ~pg_lane_ctrl_check_i;
        imm_y_q[ReadLatency][0]          <= pg_imm_y_i;
      end
    end
  end

  // WRITE FIELDS TO WriteDelay
  sp_req_t  wr0_q             [1:WriteDelay];
  sp_req_t  wr1_q             [1:WriteDelay];
  sp_req_t  wr0_check_inv_q   [1:WriteDelay];
  sp_req_t  wr1_check_inv_q   [1:WriteDelay];
  chk_tap_t tap_wr_q          [1:WriteDelay];
  logic     to_store_q        [1:WriteDelay];
  logic     to_store_check_n_q[1:WriteDelay];  // held inverted

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 1; stage <= WriteDelay; stage++) begin
        wr0_q[stage]              <= '0;
        wr1_q[stage]              <= '0;
        wr0_check_inv_q[stage]    <= '1;
        wr1_check_inv_q[stage]    <= '1;
        tap_wr_q[stage]           <= '0;
        to_store_q[stage]         <= 1'b0;
        to_store_check_n_q[stage] <= 1'b1;
      end
    end else begin
      to_store_check_n_q[1] <= check_inv_q.to_store;
      wr0_q[1]              <= issue_q.wr0;
      wr1_q[1]              <= issue_q.wr1;
      wr0_check_inv_q[1]    <= check_inv_q.wr0;
      wr1_check_inv_q[1]    <= check_inv_q.wr1;
      tap_wr_q[1]           <= issue_q.tap_wr;
      to_store_q[1]         <= issue_q.to_store;
      for (int unsigned stage = 2; stage <= WriteDelay; stage++) begin
        wr0_q[stage]              <= wr0_q[stage-1];
        wr1_q[stage]              <= wr1_q[stage-1];
        wr0_check_inv_q[stage]    <= wr0_check_inv_q[stage-1];
        wr1_check_inv_q[stage]    <= wr1_check_inv_q[stage-1];
        tap_wr_q[stage]           <= tap_wr_q[stage-1];
        to_store_q[stage]         <= to_store_q[stage-1];
        to_store_check_n_q[stage] <= to_store_check_n_q[stage-1];
      end
    end
  end

  assign sp_wr0_o       = wr0_q[WriteDelay];
  assign sp_wr1_o       = wr1_q[WriteDelay];
  assign sp_wr0_check_o = ~wr0_check_inv_q[WriteDelay];
  assign sp_wr1_check_o = ~wr1_check_inv_q[WriteDelay];
  assign chk_tap_wr_o   = tap_wr_q[WriteDelay];
  assign chk_tap_rd_o   = tap_rd_q[ReadLatency];
  assign st_valid_o     = to_store_q[WriteDelay] && store_enable_i;

  // STORE STEERING CHECK
  // The store flags of both copies meet where they steer data: the operand
  // one and the push into the DMA. A mismatch poisons the store from that
  // group on, so a shifted or foreign group never reaches memory with
  // strobes, and raises the copy detector.
  logic store_poison_q;

  assign lane_store_mismatch = lane_store_q[ReadLatency] == lane_store_check_n_q[ReadLatency];
  assign store_mismatch      = to_store_q[WriteDelay] == to_store_check_n_q[WriteDelay];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_poison_q <= 1'b0;
    end else if (credit_reset_i) begin
      store_poison_q <= 1'b0;
    end else if (store_mismatch) begin
      store_poison_q <= 1'b1;
    end
  end

  assign st_poison_o = store_mismatch || store_poison_q;

  // JOB CONSTANTS
  operand_t r2_q;
  residue_t r2_residue;

  ond_residue #(
      .Width(CoefWidth)
  ) u_r2_residue (
      .value_i  (job_r2_i),
      .residue_o(r2_residue)
  );

  // PARAMETER GENERATOR FORWARDING
  // Lane 0 follows the generator one cycle late; p stays at the last value
  // set so that operations still in the lanes finish with their own modulus.
  // The control, its check copy and y are forwarded in the lane registers
  // above, x is zero outside the generator, and only w keeps a select.
  logic     pg_active_q;
  operand_t pg_imm_x_q;
  operand_t pg_imm_w_q;
  coef_t    lane_p_q;
  coef_t    lane_p_inv_neg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_q             <= '0;
      pg_active_q      <= 1'b0;
      pg_imm_x_q       <= '0;
      pg_imm_w_q       <= '0;
      lane_p_q         <= '0;
      lane_p_inv_neg_q <= '0;
    end else begin
      if (const_load_i) begin
        r2_q <= '{value: job_r2_i, residue: r2_residue, poison: 1'b0};
      end
      pg_active_q <= pg_busy_i;
      pg_imm_x_q  <= pg_busy_i ? pg_imm_x_i : '0;
      pg_imm_w_q  <= pg_imm_w_i;
      if (pg_busy_i) begin
        lane_p_q         <= pg_lane_p_i;
        lane_p_inv_neg_q <= pg_lane_p_inv_neg_i;
      end else if (const_load_i) begin
        lane_p_q         <= job_p_i;
        lane_p_inv_neg_q <= job_p_inv_neg_i;
      end
    end
  end

  assign lane_p_o         = lane_p_q;
  assign lane_p_inv_neg_o = lane_p_inv_neg_q;

  // LANE OUTPUTS
  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_ctrl_o[lane]       = lane_q[ReadLatency][lane];
      lane_ctrl_check_o[lane] = ~lane_check_inv_q[ReadLatency][lane];
      imm_x_o[lane]           = '0;
      imm_y_o[lane]           = imm_y_q[ReadLatency][lane];
      imm_w_o[lane]           = lane_store_q[ReadLatency] ? OperandOne : r2_q;
      imm_w_o[lane].poison    = lane_store_mismatch;
    end
    imm_x_o[0] = pg_imm_x_q;
    if (pg_active_q) begin
      imm_w_o[0] = pg_imm_w_q;
    end
  end

  // STORE CREDITS
  // The count is kept twice, the check copy inverted, and a difference is
  // reported once: the check copy then takes the primary value, so a flip
  // between jobs is not reported again in the next job. Both are reset at
  // every job start and after recovery.
  logic [CreditWidth-1:0] credit_q;
  logic [CreditWidth-1:0] credit_check_n_q;
  logic [CreditWidth-1:0] credit_next;
  logic                   store_issue;
  logic                   store_issue_check;

  assign store_issue       = fire && issue_i.to_store && !verify_pass_i;
  assign store_issue_check = fire_check && issue_check_i.to_store && !verify_pass_i;
  assign st_room_o         = (credit_q != '0) || verify_pass_i;
  assign credit_mismatch   = (credit_q != ~credit_check_n_q) && !credit_reset_i;

  always_comb begin
    credit_next = credit_q;
    if (store_issue && !st_credit_i) begin
      credit_next = credit_q - CreditWidth'(1);
    end else if (st_credit_i && !store_issue) begin
      credit_next = credit_q + CreditWidth'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q         <= CreditWidth'(StoreFifoDepth);
      credit_check_n_q <= ~CreditWidth'(StoreFifoDepth);
    end else if (credit_reset_i) begin
      credit_q         <= CreditWidth'(StoreFifoDepth);
      credit_check_n_q <= ~CreditWidth'(StoreFifoDepth);
    end else begin
      credit_q <= credit_next;
      if (credit_mismatch) begin
        credit_check_n_q <= ~credit_next;
      end else if (store_issue_check && !st_credit_i) begin
        credit_check_n_q <= ~(~credit_check_n_q - CreditWidth'(1));
      end else if (st_credit_i && !store_issue_check) begin
        credit_check_n_q <= ~(~credit_check_n_q + CreditWidth'(1));
      end
    end
  end

  // ASSERTIONS
  `OND_ASSERT(PipeCreditBound, credit_q <= CreditWidth'(StoreFifoDepth))
  `OND_ASSERT(PipeStoreNeedsCredit, store_issue |-> (credit_q != '0))
  `OND_ASSERT(PipeCreditOverflow,
              (st_credit_i && !credit_reset_i) |-> (credit_q < CreditWidth'(StoreFifoDepth)))
  `OND_ASSERT(PipeParamLaneIdle, pg_busy_i |-> !lane_q[ReadLatency-1][0].valid)
  `OND_ASSERT(PipeLoadOnlyInLoadPass, load_fire |-> !issue_i.to_store)
  `OND_ASSERT_KNOWN(PipeIssueKnown, 1'b1, issue_q.valid)
  `OND_ASSERT_KNOWN(PipeStoreValidKnown, 1'b1, st_valid_o)

endmodule
