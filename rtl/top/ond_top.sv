// Fault-checked lattice polynomial engine
module ond_top
  import ond_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // AXI4-Lite subordinate
    input  logic  [  LiteAddrWidth-1:0] s_axil_awaddr_i,
    input  logic                        s_axil_awvalid_i,
    output logic                        s_axil_awready_o,
    input  logic  [  LiteDataWidth-1:0] s_axil_wdata_i,
    input  logic  [LiteDataWidth/8-1:0] s_axil_wstrb_i,
    input  logic                        s_axil_wvalid_i,
    output logic                        s_axil_wready_o,
    output logic  [                1:0] s_axil_bresp_o,
    output logic                        s_axil_bvalid_o,
    input  logic                        s_axil_bready_i,
    input  logic  [  LiteAddrWidth-1:0] s_axil_araddr_i,
    input  logic                        s_axil_arvalid_i,
    output logic                        s_axil_arready_o,
    output logic  [  LiteDataWidth-1:0] s_axil_rdata_o,
    output logic  [                1:0] s_axil_rresp_o,
    output logic                        s_axil_rvalid_o,
    input  logic                        s_axil_rready_i,
    // AXI4 manager
    output logic  [     AxiIdWidth-1:0] m_axi_awid_o,
    output addr_t                       m_axi_awaddr_o,
    output logic  [                7:0] m_axi_awlen_o,
    output logic  [                2:0] m_axi_awsize_o,
    output logic  [                1:0] m_axi_awburst_o,
    output logic  [                3:0] m_axi_awcache_o,
    output logic  [                2:0] m_axi_awprot_o,
    output logic                        m_axi_awvalid_o,
    input  logic                        m_axi_awready_i,
    output logic  [   AxiDataWidth-1:0] m_axi_wdata_o,
    output logic  [   AxiStrbWidth-1:0] m_axi_wstrb_o,
    output logic                        m_axi_wlast_o,
    output logic                        m_axi_wvalid_o,
    input  logic                        m_axi_wready_i,
    input  logic  [     AxiIdWidth-1:0] m_axi_bid_i,
    input  logic  [                1:0] m_axi_bresp_i,
    input  logic                        m_axi_bvalid_i,
    output logic                        m_axi_bready_o,
    output logic  [     AxiIdWidth-1:0] m_axi_arid_o,
    output addr_t                       m_axi_araddr_o,
    output logic  [                7:0] m_axi_arlen_o,
    output logic  [                2:0] m_axi_arsize_o,
    output logic  [                1:0] m_axi_arburst_o,
    output logic  [                3:0] m_axi_arcache_o,
    output logic  [                2:0] m_axi_arprot_o,
    output logic                        m_axi_arvalid_o,
    input  logic                        m_axi_arready_i,
    input  logic  [     AxiIdWidth-1:0] m_axi_rid_i,
    input  logic  [   AxiDataWidth-1:0] m_axi_rdata_i,
    input  logic  [                1:0] m_axi_rresp_i,
    input  logic                        m_axi_rlast_i,
    input  logic                        m_axi_rvalid_i,
    output logic                        m_axi_rready_o,
    // entropy
    input  logic                        entropy_valid_i,
    output logic                        entropy_ready_o,
    input  logic  [   EntropyWidth-1:0] entropy_data_i,
    output logic                        irq_o
);

  // HOST TO DMA
  logic                            desc_req_valid;
  logic                            desc_req_ready;
  addr_t                           desc_req_addr;
  logic                            desc_rsp_valid;
  logic         [AxiDataWidth-1:0] desc_rsp_data;
  logic                            desc_rsp_last;
  logic         [             1:0] desc_rsp_resp;
  logic                            rec_req_valid;
  logic                            rec_req_ready;
  addr_t                           rec_req_addr;
  record_t                         rec_req_data;
  logic                            rec_done;
  logic         [             1:0] rec_done_resp;

  // HOST TO SEQUENCER
  logic                            job_valid;
  logic                            job_ready;
  job_t                            job;
  job_parity_t                     job_parity;
  logic                            job_fault;
  logic                            result_valid;
  job_result_t                     result;
  logic                            seq_idle;

  // SEQUENCER TO DMA
  logic                            xfer_req_valid;
  logic                            xfer_req_ready;
  xfer_req_t                       xfer_req;
  logic                            xfer_done;
  xfer_status_e                    xfer_status;
  logic                            ld_valid;
  logic                            ld_ready;
  raw_t         [    NumLanes-1:0] ld_data;
  logic                            st_valid;
  logic                            st_poison_steer;
  logic                            st_credit;
  logic                            dma_abort;
  logic                            dma_idle;
  logic                            dma_err_dup;
  logic                            dma_record_fault;
  coef_t        [    NumLanes-1:0] st_data;
  logic         [    NumLanes-1:0] st_poison;
  residue_t     [    NumLanes-1:0] st_residue;

  // SCRATCHPAD
  sp_req_t                         sp_rd_x;
  sp_req_t                         sp_rd_y;
  sp_req_t                         sp_rd_w;
  sp_req_t                         sp_rd_x_check;
  sp_req_t                         sp_rd_y_check;
  sp_req_t                         sp_rd_w_check;
  operand_t     [    NumLanes-1:0] sp_rd_x_data;
  operand_t     [    NumLanes-1:0] sp_rd_y_data;
  operand_t     [    NumLanes-1:0] sp_rd_w_data;
  sp_req_t                         sp_wr0;
  sp_req_t                         sp_wr1;
  sp_req_t                         sp_wr0_check;
  sp_req_t                         sp_wr1_check;
  logic                            sp_block_writes;
  logic                            sp_scrub_valid;
  logic         [             7:0] sp_scrub_slots;
  logic                            sp_scrub_busy;
  logic                            sp_err_ecc;
  logic         [             7:0] sp_err_ecc_slots;
  logic                            sp_err_counter;
  logic         [ LogNumLanes+2:0] sp_ecc_corrected;

  // TWIDDLE STORE
  tw_req_t                         tw_rd;
  tw_req_t                         tw_rd_check;
  operand_t     [    NumLanes-1:0] tw_rd_data;
  logic                            tw_chk_rd_valid;
  logic                            tw_chk_rd_ready;
  logic                            tw_chk_rd_set;
  table_index_t                    tw_chk_rd_index;
  logic                            tw_chk_rd_data_valid;
  operand_t                        tw_chk_rd_data;
  tw_wr_t                          tw_wr;
  logic                            tw_const_wr_valid;
  param_const_t                    tw_const_wr;
  logic         [     NumSets-1:0] tw_set_validate;
  logic         [     NumSets-1:0] tw_set_invalidate;
  param_const_t [     NumSets-1:0] tw_const;
  logic         [     NumSets-1:0] tw_set_valid;
  logic                            tw_err_ecc;
  logic         [     NumSets-1:0] tw_err_ecc_sets;
  logic                            tw_err_counter;
  logic         [ LogNumLanes+1:0] tw_ecc_corrected;

  // BUTTERFLY ARRAY
  lane_ctrl_t   [    NumLanes-1:0] lane_ctrl;
  lane_ctrl_t   [    NumLanes-1:0] lane_ctrl_check;
  operand_t     [    NumLanes-1:0] imm_x;
  operand_t     [    NumLanes-1:0] imm_y;
  operand_t     [    NumLanes-1:0] imm_w;
  coef_t                           lane_p;
  coef_t                           lane_p_inv_neg;
  logic         [    NumLanes-1:0] lane_valid;
  operand_t     [    NumLanes-1:0] lane_out0;
  operand_t     [    NumLanes-1:0] lane_out1;
  logic                            lane_err_residue;
  logic                            lane_err_counter;

  // PARAMETER GENERATOR
  logic                            pg_abort;
  logic                            pg_start;
  logic                            pg_set;
  param_block_t                    pg_block;
  logic                            pg_busy;
  logic                            pg_done;
  logic                            pg_ok;
  lane_ctrl_t                      pg_lane_ctrl;
  lane_ctrl_t                      pg_lane_ctrl_check;
  operand_t                        pg_imm_x;
  operand_t                        pg_imm_y;
  operand_t                        pg_imm_w;
  coef_t                           pg_lane_p;
  coef_t                           pg_lane_p_inv_neg;
  logic                            pg_set_validate;

  // FAULT CHECKER
  logic                            chk_cmd_valid;
  logic                            chk_cmd_ready;
  chk_cmd_t                        chk_cmd;
  logic                            chk_idle;
  logic                            chk_set;
  coef_t                           chk_p;
  coef_t                           chk_p_inv_neg;
  log_n_t                          chk_log_n;
  chk_tap_t                        chk_tap_rd;
  chk_tap_t                        chk_tap_wr;
  logic                            chk_abort;
  detector_e                       chk_detector;
  logic                            chk_clear;
  logic                            seq_err_parity;
  logic                            seq_err_counter;
  logic                            seq_job_active;
  logic                            chk_entropy_wait;
  logic                            chk_idle_fault;
  logic                            dma_desc_fault;
  logic         [            15:0] progress_limit;

  // REGISTER FILE AND RING MANAGER
  ond_host u_host (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .desc_req_valid_o(desc_req_valid),
      .desc_req_ready_i(desc_req_ready),
      .desc_req_addr_o (desc_req_addr),
      .desc_rsp_valid_i(desc_rsp_valid),
      .desc_rsp_data_i (desc_rsp_data),
      .desc_rsp_last_i (desc_rsp_last),
      .desc_rsp_resp_i (desc_rsp_resp),
      .desc_fault_i    (dma_desc_fault),
      .rec_req_valid_o (rec_req_valid),
      .rec_req_ready_i (rec_req_ready),
      .rec_req_addr_o  (rec_req_addr),
      .rec_req_data_o  (rec_req_data),
      .rec_done_i      (rec_done),
      .rec_done_resp_i (rec_done_resp),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready),
      .job_o           (job),
      .job_parity_o    (job_parity),
      .job_fault_o     (job_fault),
      .result_valid_i  (result_valid),
      .result_i        (result),
      .engine_idle_i   (seq_idle && dma_idle),
      .idle_fault_i    (chk_idle_fault),
      .record_fault_i  (dma_record_fault),
      .progress_limit_o(progress_limit),
      .irq_o           (irq_o)
  );

  // DMA
  logic                            dma_stage_clear;
  logic                            dma_commit;
  logic                            dma_commit_busy;
  logic                            dma_commit_started;
  logic                            dma_commit_done;
  xfer_status_e                    dma_commit_status;
  logic                            dma_commit_partial;
  logic         [             2:0] dma_commit_command;
  logic                            dma_progress;
  logic                            dma_bus_wait;

  ond_dma u_dma (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awcache_o (m_axi_awcache_o),
      .m_axi_awprot_o  (m_axi_awprot_o),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arsize_o  (m_axi_arsize_o),
      .m_axi_arburst_o (m_axi_arburst_o),
      .m_axi_arcache_o (m_axi_arcache_o),
      .m_axi_arprot_o  (m_axi_arprot_o),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .m_axi_rready_o  (m_axi_rready_o),
      .desc_req_valid_i(desc_req_valid),
      .desc_req_ready_o(desc_req_ready),
      .desc_req_addr_i (desc_req_addr),
      .desc_rsp_valid_o(desc_rsp_valid),
      .desc_rsp_data_o (desc_rsp_data),
      .desc_rsp_last_o (desc_rsp_last),
      .desc_rsp_resp_o (desc_rsp_resp),
      .rec_req_valid_i (rec_req_valid),
      .rec_req_ready_o (rec_req_ready),
      .rec_req_addr_i  (rec_req_addr),
      .rec_req_data_i  (rec_req_data),
      .rec_done_o      (rec_done),
      .rec_done_resp_o (rec_done_resp),
      .xfer_req_valid_i(xfer_req_valid),
      .xfer_req_ready_o(xfer_req_ready),
      .xfer_req_i      (xfer_req),
      .xfer_done_o     (xfer_done),
      .xfer_status_o   (xfer_status),
      .ld_valid_o      (ld_valid),
      .ld_ready_i      (ld_ready),
      .ld_data_o       (ld_data),
      .st_valid_i      (st_valid),
      .st_data_i       (st_data),
      .st_poison_i     (st_poison),
      .st_residue_i    (st_residue),
      .st_credit_o     (st_credit),
      .stage_clear_i   (dma_stage_clear),
      .commit_i        (dma_commit),
      .commit_busy_o   (dma_commit_busy),
      .commit_started_o(dma_commit_started),
      .commit_done_o   (dma_commit_done),
      .commit_status_o (dma_commit_status),
      .commit_partial_o(dma_commit_partial),
      .commit_command_o(dma_commit_command),
      .abort_i         (dma_abort),
      .idle_o          (dma_idle),
      .err_dup_o       (dma_err_dup),
      .record_fault_o  (dma_record_fault),
      .desc_fault_o    (dma_desc_fault),
      .progress_o      (dma_progress),
      .bus_wait_o      (dma_bus_wait)
  );

  // Stores take lane output 0 of the cycle that the sequencer marks
  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      st_data[lane] = lane_out0[lane].value;
      st_poison[lane] = lane_out0[lane].poison || st_poison_steer;
      st_residue[lane] = lane_out0[lane].residue;
    end
  end

  // SEQUENCER
  ond_seq u_seq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .job_valid_i         (job_valid),
      .job_ready_o         (job_ready),
      .job_i               (job),
      .job_parity_i        (job_parity),
      .job_fault_i         (job_fault),
      .result_valid_o      (result_valid),
      .result_o            (result),
      .idle_o              (seq_idle),
      .xfer_req_valid_o    (xfer_req_valid),
      .xfer_req_ready_i    (xfer_req_ready),
      .xfer_req_o          (xfer_req),
      .xfer_done_i         (xfer_done),
      .xfer_status_i       (xfer_status),
      .ld_valid_i          (ld_valid),
      .ld_ready_o          (ld_ready),
      .ld_data_i           (ld_data),
      .st_valid_o          (st_valid),
      .st_poison_o         (st_poison_steer),
      .st_credit_i         (st_credit),
      .dma_abort_o         (dma_abort),
      .dma_idle_i          (dma_idle),
      .stage_clear_o       (dma_stage_clear),
      .commit_o            (dma_commit),
      .commit_busy_i       (dma_commit_busy),
      .commit_started_i    (dma_commit_started),
      .commit_done_i       (dma_commit_done),
      .commit_status_i     (dma_commit_status),
      .commit_partial_i    (dma_commit_partial),
      .commit_command_i    (dma_commit_command),
      .dma_progress_i      (dma_progress),
      .dma_bus_wait_i      (dma_bus_wait),
      .sp_rd_x_o           (sp_rd_x),
      .sp_rd_y_o           (sp_rd_y),
      .sp_rd_w_o           (sp_rd_w),
      .sp_rd_x_check_o     (sp_rd_x_check),
      .sp_rd_y_check_o     (sp_rd_y_check),
      .sp_rd_w_check_o     (sp_rd_w_check),
      .sp_wr0_o            (sp_wr0),
      .sp_wr1_o            (sp_wr1),
      .sp_wr0_check_o      (sp_wr0_check),
      .sp_wr1_check_o      (sp_wr1_check),
      .sp_block_writes_o   (sp_block_writes),
      .sp_scrub_valid_o    (sp_scrub_valid),
      .sp_scrub_slots_o    (sp_scrub_slots),
      .sp_scrub_busy_i     (sp_scrub_busy),
      .sp_ecc_slots_i      (sp_err_ecc_slots),
      .sp_ecc_corrected_i  (sp_ecc_corrected),
      .tw_rd_o             (tw_rd),
      .tw_rd_check_o       (tw_rd_check),
      .tw_set_invalidate_o (tw_set_invalidate),
      .tw_const_i          (tw_const),
      .tw_set_valid_i      (tw_set_valid),
      .tw_ecc_sets_i       (tw_err_ecc_sets),
      .tw_ecc_corrected_i  (tw_ecc_corrected),
      .lane_ctrl_o         (lane_ctrl),
      .lane_ctrl_check_o   (lane_ctrl_check),
      .imm_x_o             (imm_x),
      .imm_y_o             (imm_y),
      .imm_w_o             (imm_w),
      .lane_p_o            (lane_p),
      .lane_p_inv_neg_o    (lane_p_inv_neg),
      .lane_valid_i        (lane_valid),
      .lane_out0_i         (lane_out0),
      .lane_out1_i         (lane_out1),
      .pg_abort_o          (pg_abort),
      .pg_start_o          (pg_start),
      .pg_set_o            (pg_set),
      .pg_block_o          (pg_block),
      .pg_busy_i           (pg_busy),
      .pg_done_i           (pg_done),
      .pg_ok_i             (pg_ok),
      .pg_lane_ctrl_i      (pg_lane_ctrl),
      .pg_lane_ctrl_check_i(pg_lane_ctrl_check),
      .pg_imm_x_i          (pg_imm_x),
      .pg_imm_y_i          (pg_imm_y),
      .pg_imm_w_i          (pg_imm_w),
      .pg_lane_p_i         (pg_lane_p),
      .pg_lane_p_inv_neg_i (pg_lane_p_inv_neg),
      .chk_cmd_valid_o     (chk_cmd_valid),
      .chk_cmd_ready_i     (chk_cmd_ready),
      .chk_cmd_o           (chk_cmd),
      .chk_idle_i          (chk_idle),
      .chk_set_o           (chk_set),
      .chk_p_o             (chk_p),
      .chk_p_inv_neg_o     (chk_p_inv_neg),
      .chk_log_n_o         (chk_log_n),
      .chk_tap_rd_o        (chk_tap_rd),
      .chk_tap_wr_o        (chk_tap_wr),
      .chk_abort_i         (chk_abort),
      .chk_detector_i      (chk_detector),
      .chk_clear_o         (chk_clear),
      .chk_step_i          (tw_chk_rd_valid && tw_chk_rd_ready),
      .entropy_wait_i      (chk_entropy_wait),
      .job_active_o        (seq_job_active),
      .progress_limit_i    (progress_limit),
      .err_parity_o        (seq_err_parity),
      .err_counter_o       (seq_err_counter)
  );

  // PARAMETER GENERATOR
  ond_param_gen u_param_gen (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (pg_abort),
      .start_i          (pg_start),
      .set_i            (pg_set),
      .block_i          (pg_block),
      .busy_o           (pg_busy),
      .done_o           (pg_done),
      .ok_o             (pg_ok),
      .lane_ctrl_o      (pg_lane_ctrl),
      .lane_ctrl_check_o(pg_lane_ctrl_check),
      .imm_x_o          (pg_imm_x),
      .imm_y_o          (pg_imm_y),
      .imm_w_o          (pg_imm_w),
      .lane_p_o         (pg_lane_p),
      .lane_p_inv_neg_o (pg_lane_p_inv_neg),
      .lane_valid_i     (lane_valid[0]),
      .lane_out0_i      (lane_out0[0]),
      .lane_out1_i      (lane_out1[0]),
      .tw_wr_o          (tw_wr),
      .const_wr_valid_o (tw_const_wr_valid),
      .const_wr_o       (tw_const_wr),
      .set_validate_o   (pg_set_validate)
  );

  // The generator validates only the set it was started on
  always_comb begin
    for (int unsigned set = 0; set < NumSets; set++) begin
      tw_set_validate[set] = pg_set_validate && (pg_set == 1'(set));
    end
  end

  // SCRATCHPAD
  ond_scratchpad u_scratchpad (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_x_i         (sp_rd_x),
      .rd_y_i         (sp_rd_y),
      .rd_w_i         (sp_rd_w),
      .rd_x_check_i   (sp_rd_x_check),
      .rd_y_check_i   (sp_rd_y_check),
      .rd_w_check_i   (sp_rd_w_check),
      .rd_x_data_o    (sp_rd_x_data),
      .rd_y_data_o    (sp_rd_y_data),
      .rd_w_data_o    (sp_rd_w_data),
      .wr0_i          (sp_wr0),
      .wr1_i          (sp_wr1),
      .wr0_check_i    (sp_wr0_check),
      .wr1_check_i    (sp_wr1_check),
      .wr0_data_i     (lane_out0),
      .wr1_data_i     (lane_out1),
      .block_writes_i (sp_block_writes),
      .scrub_valid_i  (sp_scrub_valid),
      .scrub_slots_i  (sp_scrub_slots),
      .scrub_busy_o   (sp_scrub_busy),
      .err_ecc_o      (sp_err_ecc),
      .err_ecc_slots_o(sp_err_ecc_slots),
      .err_counter_o  (sp_err_counter),
      .ecc_corrected_o(sp_ecc_corrected)
  );

  // TWIDDLE STORE
  ond_twiddle u_twiddle (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .rd_i               (tw_rd),
      .rd_check_i         (tw_rd_check),
      .rd_data_o          (tw_rd_data),
      .chk_rd_valid_i     (tw_chk_rd_valid),
      .chk_rd_ready_o     (tw_chk_rd_ready),
      .chk_rd_set_i       (tw_chk_rd_set),
      .chk_rd_index_i     (tw_chk_rd_index),
      .chk_rd_data_valid_o(tw_chk_rd_data_valid),
      .chk_rd_data_o      (tw_chk_rd_data),
      .wr_i               (tw_wr),
      .const_wr_valid_i   (tw_const_wr_valid),
      .const_wr_set_i     (pg_set),
      .const_wr_i         (tw_const_wr),
      .set_validate_i     (tw_set_validate),
      .set_invalidate_i   (tw_set_invalidate),
      .const_o            (tw_const),
      .set_valid_o        (tw_set_valid),
      .stop_reports_i     (sp_block_writes),
      .err_ecc_o          (tw_err_ecc),
      .err_ecc_sets_o     (tw_err_ecc_sets),
      .err_counter_o      (tw_err_counter),
      .ecc_corrected_o    (tw_ecc_corrected)
  );

  // BUTTERFLY ARRAY
  ond_bfly_array u_bfly_array (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       (lane_ctrl),
      .ctrl_check_i (lane_ctrl_check),
      .group_x_i    (sp_rd_x_data),
      .group_y_i    (sp_rd_y_data),
      .group_w_i    (sp_rd_w_data),
      .twiddle_i    (tw_rd_data),
      .imm_x_i      (imm_x),
      .imm_y_i      (imm_y),
      .imm_w_i      (imm_w),
      .p_i          (lane_p),
      .p_inv_neg_i  (lane_p_inv_neg),
      .out_valid_o  (lane_valid),
      .out0_o       (lane_out0),
      .out1_o       (lane_out1),
      .err_residue_o(lane_err_residue),
      .err_counter_o(lane_err_counter)
  );

  // A valid lane output that carries poison always follows a fault. Most
  // poison comes with a detector of its own, but a flipped poison bit does
  // not, and the scratchpad then drops the write without a word.
  logic lane_poison_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_poison_q <= 1'b0;
    end else begin
      lane_poison_q <= 1'b0;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (lane_valid[lane] && (lane_out0[lane].poison || lane_out1[lane].poison)) begin
          lane_poison_q <= 1'b1;
        end
      end
    end
  end

  // FAULT CHECKER
  ond_checker u_checker (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .entropy_valid_i   (entropy_valid_i),
      .entropy_ready_o   (entropy_ready_o),
      .entropy_wait_o    (chk_entropy_wait),
      .entropy_data_i    (entropy_data_i),
      .cmd_valid_i       (chk_cmd_valid),
      .cmd_ready_o       (chk_cmd_ready),
      .cmd_i             (chk_cmd),
      .idle_o            (chk_idle),
      .set_i             (chk_set),
      .p_i               (chk_p),
      .p_inv_neg_i       (chk_p_inv_neg),
      .log_n_i           (chk_log_n),
      .tw_rd_valid_o     (tw_chk_rd_valid),
      .tw_rd_ready_i     (tw_chk_rd_ready),
      .tw_rd_set_o       (tw_chk_rd_set),
      .tw_rd_index_o     (tw_chk_rd_index),
      .tw_rd_data_valid_i(tw_chk_rd_data_valid),
      .tw_rd_data_i      (tw_chk_rd_data),
      .tap_rd_i          (chk_tap_rd),
      .tap_rd_data0_i    (sp_rd_x_data),
      .tap_rd_data1_i    (sp_rd_y_data),
      .tap_wr_i          (chk_tap_wr),
      .tap_wr_data0_i    (lane_out0),
      .tap_wr_data1_i    (lane_out1),
      .det_scratch_ecc_i (sp_err_ecc),
      .det_twiddle_ecc_i (tw_err_ecc),
      .det_residue_i     (lane_err_residue || lane_poison_q),
      .det_counter_i     (sp_err_counter || tw_err_counter || lane_err_counter || seq_err_counter),
      .det_parity_i      (seq_err_parity),
      .det_dma_i         (dma_err_dup),
      .job_active_i      (seq_job_active),
      .abort_o           (chk_abort),
      .detector_o        (chk_detector),
      .idle_fault_o      (chk_idle_fault),
      .clear_i           (chk_clear)
  );

endmodule
