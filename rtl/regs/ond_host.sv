// Register file, command rings, completion ring and interrupt
module ond_host
  import ond_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // AXI4-Lite subordinate
    input  logic        [  LiteAddrWidth-1:0] s_axil_awaddr_i,
    input  logic                              s_axil_awvalid_i,
    output logic                              s_axil_awready_o,
    input  logic        [  LiteDataWidth-1:0] s_axil_wdata_i,
    input  logic        [LiteDataWidth/8-1:0] s_axil_wstrb_i,
    input  logic                              s_axil_wvalid_i,
    output logic                              s_axil_wready_o,
    output logic        [                1:0] s_axil_bresp_o,
    output logic                              s_axil_bvalid_o,
    input  logic                              s_axil_bready_i,
    input  logic        [  LiteAddrWidth-1:0] s_axil_araddr_i,
    input  logic                              s_axil_arvalid_i,
    output logic                              s_axil_arready_o,
    output logic        [  LiteDataWidth-1:0] s_axil_rdata_o,
    output logic        [                1:0] s_axil_rresp_o,
    output logic                              s_axil_rvalid_o,
    input  logic                              s_axil_rready_i,
    // descriptor fetch
    output logic                              desc_req_valid_o,
    input  logic                              desc_req_ready_i,
    output addr_t                             desc_req_addr_o,
    input  logic                              desc_rsp_valid_i,
    input  logic        [   AxiDataWidth-1:0] desc_rsp_data_i,
    input  logic                              desc_rsp_last_i,
    input  logic        [                1:0] desc_rsp_resp_i,
    input  logic                              desc_fault_i,
    // completion record writes
    output logic                              rec_req_valid_o,
    input  logic                              rec_req_ready_i,
    output addr_t                             rec_req_addr_o,
    output record_t                           rec_req_data_o,
    input  logic                              rec_done_i,
    input  logic        [                1:0] rec_done_resp_i,
    // jobs and their results
    output logic                              job_valid_o,
    input  logic                              job_ready_i,
    output job_t                              job_o,
    output job_parity_t                       job_parity_o,
    output logic                              job_fault_o,
    input  logic                              result_valid_i,
    input  job_result_t                       result_i,
    // engine state for the idle status
    input  logic                              engine_idle_i,
    // faults charged to no job and the progress bound
    input  logic                              idle_fault_i,
    input  logic                              record_fault_i,
    output logic        [               15:0] progress_limit_o,
    output logic                              irq_o
);

  localparam int unsigned SizeWidth = 4;
  localparam int unsigned IndexWidth = 16;

  `include "ond_assert.svh"

  // RING REGISTERS
  addr_t   [  NumRings-1:0]                 ring_base;
  logic    [  NumRings-1:0][ SizeWidth-1:0] ring_size;
  logic    [  NumRings-1:0][IndexWidth-1:0] ring_prod;
  logic    [  NumRings-1:0]                 ring_enable;
  logic    [  NumRings-1:0]                 ring_halt_on_error;
  logic    [  NumRings-1:0]                 ring_retry;
  logic    [  NumRings-1:0][           7:0] ring_slot_mask;
  logic    [  NumRings-1:0][   NumSets-1:0] ring_set_mask;
  logic    [  NumRings-1:0]                 ring_discard;
  logic    [  NumRings-1:0]                 ring_halt_clear;
  logic    [  NumRings-1:0][IndexWidth-1:0] ring_cons;
  logic    [  NumRings-1:0]                 ring_halted;

  // GLOBAL CONTROL
  logic                                     stop;
  logic                                     clear_fatal;
  addr_t                                    cpl_base;
  logic    [ SizeWidth-1:0]                 cpl_size;
  logic    [IndexWidth-1:0]                 cpl_cons;
  logic    [IndexWidth-1:0]                 cpl_prod;
  logic                                     fatal;
  record_t                                  fatal_record;
  logic                                     record_written;
  logic                                     halt_event;
  logic                                     fatal_event;
  logic                                     busy;
  logic                                     fetch_fault;

  ond_host_regs u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .s_axil_awaddr_i     (s_axil_awaddr_i),
      .s_axil_awvalid_i    (s_axil_awvalid_i),
      .s_axil_awready_o    (s_axil_awready_o),
      .s_axil_wdata_i      (s_axil_wdata_i),
      .s_axil_wstrb_i      (s_axil_wstrb_i),
      .s_axil_wvalid_i     (s_axil_wvalid_i),
      .s_axil_wready_o     (s_axil_wready_o),
      .s_axil_bresp_o      (s_axil_bresp_o),
      .s_axil_bvalid_o     (s_axil_bvalid_o),
      .s_axil_bready_i     (s_axil_bready_i),
      .s_axil_araddr_i     (s_axil_araddr_i),
      .s_axil_arvalid_i    (s_axil_arvalid_i),
      .s_axil_arready_o    (s_axil_arready_o),
      .s_axil_rdata_o      (s_axil_rdata_o),
      .s_axil_rresp_o      (s_axil_rresp_o),
      .s_axil_rvalid_o     (s_axil_rvalid_o),
      .s_axil_rready_i     (s_axil_rready_i),
      .ring_base_o         (ring_base),
      .ring_size_o         (ring_size),
      .ring_prod_o         (ring_prod),
      .ring_enable_o       (ring_enable),
      .ring_halt_on_error_o(ring_halt_on_error),
      .ring_retry_o        (ring_retry),
      .ring_slot_mask_o    (ring_slot_mask),
      .ring_set_mask_o     (ring_set_mask),
      .ring_discard_o      (ring_discard),
      .ring_halt_clear_o   (ring_halt_clear),
      .ring_cons_i         (ring_cons),
      .ring_halted_i       (ring_halted),
      .stop_o              (stop),
      .clear_fatal_o       (clear_fatal),
      .cpl_base_o          (cpl_base),
      .cpl_size_o          (cpl_size),
      .cpl_cons_o          (cpl_cons),
      .cpl_prod_i          (cpl_prod),
      .fatal_i             (fatal),
      .fatal_record_i      (fatal_record),
      .record_written_i    (record_written),
      .halt_event_i        (halt_event),
      .fatal_event_i       (fatal_event),
      .result_fault_i      (result_valid_i && (result_i.error == ErrFault)),
      .result_ecc_i        (result_valid_i ? result_i.ecc_corrected : 16'd0),
      .idle_fault_i        (idle_fault_i),
      .record_fault_i      (record_fault_i),
      .fetch_fault_i       (fetch_fault),
      .idle_i              (engine_idle_i && !busy),
      .progress_limit_o    (progress_limit_o),
      .irq_o               (irq_o)
  );

  ond_ring_mgr #(
      .RingCount (NumRings),
      .IndexWidth(IndexWidth)
  ) u_ring_mgr (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ring_base_i         (ring_base),
      .ring_size_i         (ring_size),
      .ring_prod_i         (ring_prod),
      .ring_enable_i       (ring_enable),
      .ring_halt_on_error_i(ring_halt_on_error),
      .ring_retry_i        (ring_retry),
      .ring_slot_mask_i    (ring_slot_mask),
      .ring_set_mask_i     (ring_set_mask),
      .ring_discard_i      (ring_discard),
      .ring_halt_clear_i   (ring_halt_clear),
      .ring_cons_o         (ring_cons),
      .ring_halted_o       (ring_halted),
      .stop_i              (stop),
      .clear_fatal_i       (clear_fatal),
      .cpl_base_i          (cpl_base),
      .cpl_size_i          (cpl_size),
      .cpl_cons_i          (cpl_cons),
      .cpl_prod_o          (cpl_prod),
      .fatal_o             (fatal),
      .fatal_record_o      (fatal_record),
      .record_written_o    (record_written),
      .halt_event_o        (halt_event),
      .fatal_event_o       (fatal_event),
      .busy_o              (busy),
      .fetch_fault_o       (fetch_fault),
      .desc_req_valid_o    (desc_req_valid_o),
      .desc_req_ready_i    (desc_req_ready_i),
      .desc_req_addr_o     (desc_req_addr_o),
      .desc_rsp_valid_i    (desc_rsp_valid_i),
      .desc_rsp_data_i     (desc_rsp_data_i),
      .desc_rsp_last_i     (desc_rsp_last_i),
      .desc_rsp_resp_i     (desc_rsp_resp_i),
      .desc_fault_i        (desc_fault_i),
      .rec_req_valid_o     (rec_req_valid_o),
      .rec_req_ready_i     (rec_req_ready_i),
      .rec_req_addr_o      (rec_req_addr_o),
      .rec_req_data_o      (rec_req_data_o),
      .rec_done_i          (rec_done_i),
      .rec_done_resp_i     (rec_done_resp_i),
      .job_valid_o         (job_valid_o),
      .job_ready_i         (job_ready_i),
      .job_o               (job_o),
      .job_parity_o        (job_parity_o),
      .job_fault_o         (job_fault_o),
      .result_valid_i      (result_valid_i),
      .result_i            (result_i)
  );

  // ASSERTIONS
  `OND_ASSERT_KNOWN(IrqKnown, 1'b1, irq_o)
  `OND_ASSERT_KNOWN(JobValidKnown, 1'b1, job_valid_o)

endmodule
