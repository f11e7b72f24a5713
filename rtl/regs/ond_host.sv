// Register file, command rings, completion ring and interrupt
module ond_host
  import ond_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  // AXI4-Lite subordinate
  input  logic [LiteAddrWidth-1:0]     s_axil_awaddr_i,
  input  logic                         s_axil_awvalid_i,
  output logic                         s_axil_awready_o,
  input  logic [LiteDataWidth-1:0]     s_axil_wdata_i,
  input  logic [LiteDataWidth/8-1:0]   s_axil_wstrb_i,
  input  logic                         s_axil_wvalid_i,
  output logic                         s_axil_wready_o,
  output logic [1:0]                   s_axil_bresp_o,
  output logic                         s_axil_bvalid_o,
  input  logic                         s_axil_bready_i,
  input  logic [LiteAddrWidth-1:0]     s_axil_araddr_i,
  input  logic                         s_axil_arvalid_i,
  output logic                         s_axil_arready_o,
  output logic [LiteDataWidth-1:0]     s_axil_rdata_o,
  output logic [1:0]                   s_axil_rresp_o,
  output logic                         s_axil_rvalid_o,
  input  logic                         s_axil_rready_i,
  // descriptor fetch
  output logic                         desc_req_valid_o,
  input  logic                         desc_req_ready_i,
  output addr_t                        desc_req_addr_o,
  input  logic                         desc_rsp_valid_i,
  input  logic [AxiDataWidth-1:0]      desc_rsp_data_i,
  input  logic                         desc_rsp_last_i,
  input  logic [1:0]                   desc_rsp_resp_i,
  // completion record writes
  output logic                         rec_req_valid_o,
  input  logic                         rec_req_ready_i,
  output addr_t                        rec_req_addr_o,
  output record_t                      rec_req_data_o,
  input  logic                         rec_done_i,
  input  logic [1:0]                   rec_done_resp_i,
  // jobs and their results
  output logic                         job_valid_o,
  input  logic                         job_ready_i,
  output job_t                         job_o,
  input  logic                         result_valid_i,
  input  job_result_t                  result_i,
  // engine state for the idle status
  input  logic                         engine_idle_i,
  output logic                         irq_o
);
endmodule
