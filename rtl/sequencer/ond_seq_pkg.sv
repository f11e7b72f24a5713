// Types shared by the sequencer's control and its address generators
package ond_seq_pkg;

  import ond_pkg::*;

  // One pass is the issue stream of one command
  typedef enum logic [2:0] {
    PassLoad      = 3'd0,  // y = load stream, w = immediate R^2, write dst
    PassStore     = 3'd1,  // y = src_a, w = immediate 1, lane output 0 to the DMA
    PassNtt       = 3'd2,  // lg n merged CT layers, src_a to dst
    PassIntt      = 3'd3,  // lg n GS layers and the final pass, src_a to dst
    PassPointwise = 3'd4   // PMUL, PMAC, ADD, SUB over n positions
  } pass_kind_e;

  typedef struct packed {
    pass_kind_e kind;
    lane_mode_e mode;       // PassPointwise: LaneMul, LaneMac, LaneAdd, LaneSub
    slot_id_t   dst;
    slot_id_t   src_a;
    slot_id_t   src_b;
    domain_e    domain;     // domain of the data the pass reads or loads
    logic       reverse;    // NTT data moved in natural order
    log_n_t     log_n;
    logic       set;
    logic       tap_rd_en;  // tap the reads of the first layer or of the sources
    logic       tap_wr_en;  // tap the writes of the last layer or of the result
  } pass_t;

  // Everything the pipeline needs for one issue cycle. Read requests act at
  // issue, lane fields ReadLatency later, write fields WriteDelay later.
  typedef struct packed {
    logic                        valid;
    logic                        last;
    sp_req_t                     rd_x;
    sp_req_t                     rd_y;
    sp_req_t                     rd_w;
    tw_req_t                     tw;
    lane_ctrl_t [NumLanes-1:0]   lane;
    chk_tap_t                    tap_rd;
    sp_req_t                     wr0;
    sp_req_t                     wr1;
    chk_tap_t                    tap_wr;
    logic                        to_store;
  } issue_t;

endpackage
