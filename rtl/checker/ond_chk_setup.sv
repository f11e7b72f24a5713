// Reads the powers of r that the evaluation lanes need from the F segment of the table
`include "ond_assert.svh"

module ond_chk_setup
  import ond_pkg::*;
#(
    parameter int unsigned RingDepth = 16
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    // job parameters
    input  logic                         start_i,
    input  pos_t                         secret_i,            // t
    input  logic                         set_i,
    input  log_n_t                       log_n_i,
    input  coef_t                        p_i,
    // table reads
    output logic                         tw_rd_valid_o,
    input  logic                         tw_rd_ready_i,
    output logic                         tw_rd_set_o,
    output table_index_t                 tw_rd_index_o,
    input  logic                         tw_rd_data_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The residue of a table word is not rechecked here. A double ECC error
    // poisons the word, a word not below p is refused, and any other wrong
    // power fails the first compare.
    input  operand_t                     tw_rd_data_i,
    // verilator lint_on UNUSEDSIGNAL
    // powers of r, all in Montgomery form
    output logic                         ready_o,
    output logic                         busy_o,
    output logic                         poison_o,
    output coef_t                        step_o,              // r^-16B
    output coef_t                        one_o,               // r^0
    output coef_t        [RingDepth-1:0] chain_factor_o,      // -r^(Bj-16B)
    output coef_t        [ NumLanes-1:0] lane_factor_o,       // r^l
    output coef_t        [ NumLanes-1:0] layer_factor_o       // -r^(n/2+l)
);

  localparam int unsigned NumConsts = RingDepth + 1 + 2 * NumLanes;
  localparam int unsigned ConstIdWidth = $clog2(NumConsts + 1);
  localparam int unsigned ExpWidth = MaxLogN + 1;
  localparam int unsigned StepIndex = RingDepth;
  localparam int unsigned LaneIndex = RingDepth + 1;
  localparam int unsigned LayerIndex = RingDepth + 1 + NumLanes;
  localparam int unsigned ChainShift = $clog2(RingDepth) + LogNumLanes;
  localparam int unsigned OutstandingWidth = 6;

  typedef logic [ExpWidth-1:0] exponent_t;
  typedef logic [ConstIdWidth-1:0] const_id_t;

  // EXPONENT SEQUENCE
  // Constant q is psi^x with x taken mod 2n. The exponents walk in steps of
  // B(2t+1) over the chain factors and of 2t+1 over the lane factors, and
  // the same walk is repeated on the response side to place each word.
  pos_t      secret_q;
  pos_t      secret;
  exponent_t odd;
  exponent_t two_n_mask;
  exponent_t n_exp;
  exponent_t base_chain;
  exponent_t base_step;
  exponent_t base_layer;

  assign secret     = start_i ? secret_i : secret_q;
  assign odd        = exponent_t'({secret, 1'b1});
  assign two_n_mask = (exponent_t'(1) << (log_n_i + log_n_t'(1))) - exponent_t'(1);
  assign n_exp      = exponent_t'(1) << log_n_i;
  assign base_chain = (n_exp - (odd << ChainShift)) & two_n_mask;
  assign base_step  = (exponent_t'(0) - (odd << ChainShift)) & two_n_mask;
  assign base_layer = ((odd << (log_n_i - log_n_t'(1))) + n_exp) & two_n_mask;

  function automatic exponent_t exponent_after(const_id_t next, exponent_t current);
    exponent_t next_exponent;
    if (next < const_id_t'(StepIndex)) begin
      next_exponent = current + (odd << LogNumLanes);
    end else if (next == const_id_t'(StepIndex)) begin
      next_exponent = base_step;
    end else if (next == const_id_t'(LaneIndex)) begin
      next_exponent = '0;
    end else if (next == const_id_t'(LayerIndex)) begin
      next_exponent = base_layer;
    end else begin
      next_exponent = current + odd;
    end
    return next_exponent & two_n_mask;
  endfunction

  // ISSUE
  logic                             active_q;
  const_id_t                        issue_id_q;
  exponent_t                        issue_exp_q;
  logic      [OutstandingWidth-1:0] outstanding_q;
  logic                             issue_fire;
  pos_t                             issue_pos;

  assign tw_rd_valid_o = active_q && (issue_id_q != const_id_t'(NumConsts));
  assign tw_rd_set_o   = set_i;
  assign issue_pos     = pos_t'(issue_exp_q) & ((pos_t'(1) << log_n_i) - pos_t'(1));
  assign tw_rd_index_o = table_index_t'(bit_reverse(issue_pos, log_n_i));
  assign issue_fire    = tw_rd_valid_o && tw_rd_ready_i;

  // RESPONSES
  const_id_t                 response_id_q;
  exponent_t                 response_exp_q;
  logic                      negate;
  coef_t                     word;
  coef_t                     value;
  coef_t     [NumConsts-1:0] consts_q;
  logic                      take;

  assign take   = tw_rd_data_valid_i && active_q;
  assign negate = (response_exp_q & n_exp) != '0;
  assign word   = tw_rd_data_i.value;
  assign value  = (negate && word != '0) ? p_i - word : word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      secret_q       <= '0;
      issue_id_q     <= '0;
      issue_exp_q    <= '0;
      response_id_q  <= '0;
      response_exp_q <= '0;
      outstanding_q  <= '0;
      consts_q       <= '0;
      ready_o        <= 1'b0;
      poison_o       <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingWidth'(issue_fire)
                       - OutstandingWidth'(tw_rd_data_valid_i);
      poison_o <= take && (tw_rd_data_i.poison || (word >= p_i));
      if (flush_i) begin
        active_q <= 1'b0;
        ready_o  <= 1'b0;
      end else if (start_i) begin
        active_q       <= 1'b1;
        ready_o        <= 1'b0;
        secret_q       <= secret_i;
        issue_id_q     <= '0;
        issue_exp_q    <= base_chain;
        response_id_q  <= '0;
        response_exp_q <= base_chain;
      end else begin
        if (issue_fire) begin
          issue_id_q  <= issue_id_q + const_id_t'(1);
          issue_exp_q <= exponent_after(issue_id_q + const_id_t'(1), issue_exp_q);
        end
        if (take) begin
          for (int unsigned index = 0; index < NumConsts; index++) begin
            if (response_id_q == const_id_t'(index)) begin
              consts_q[index] <= value;
            end
          end
          response_id_q  <= response_id_q + const_id_t'(1);
          response_exp_q <= exponent_after(response_id_q + const_id_t'(1), response_exp_q);
          if (response_id_q == const_id_t'(NumConsts - 1)) begin
            active_q <= 1'b0;
            ready_o  <= 1'b1;
          end
        end
      end
    end
  end

  assign busy_o         = active_q || (outstanding_q != '0);

  // CONSTANTS OUT
  assign chain_factor_o = consts_q[RingDepth-1:0];
  assign step_o         = consts_q[StepIndex];
  assign one_o          = consts_q[LaneIndex];
  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_factor_o[lane]  = consts_q[LaneIndex+lane];
      layer_factor_o[lane] = consts_q[LayerIndex+lane];
    end
  end

  // ASSERTIONS
  `OND_ASSERT(SetupStartWhenFree, start_i |-> !busy_o)
  `OND_ASSERT(SetupNoStrayData, tw_rd_data_valid_i |-> outstanding_q != '0)
  `OND_ASSERT_HANDSHAKE(SetupReadHandshake, tw_rd_valid_o, tw_rd_ready_i, {tw_rd_set_o,
                                                                           tw_rd_index_o})
  `OND_ASSERT_KNOWN(SetupReadKnown, tw_rd_valid_o, tw_rd_index_o)

endmodule
