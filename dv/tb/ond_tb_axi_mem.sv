// AXI4 subordinate memory model over the testbench's sparse memory
module ond_tb_axi_mem
  import ond_tb_pkg::*;
#(
    parameter int unsigned DataWidth = 64,
    parameter int unsigned IdWidth   = 4
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [    IdWidth-1:0] awid_i,
    input  logic [           63:0] awaddr_i,
    input  logic [            7:0] awlen_i,
    input  logic [            2:0] awsize_i,
    input  logic [            1:0] awburst_i,
    input  logic                   awvalid_i,
    output logic                   awready_o,
    input  logic [  DataWidth-1:0] wdata_i,
    input  logic [DataWidth/8-1:0] wstrb_i,
    input  logic                   wlast_i,
    input  logic                   wvalid_i,
    output logic                   wready_o,
    output logic [    IdWidth-1:0] bid_o,
    output logic [            1:0] bresp_o,
    output logic                   bvalid_o,
    input  logic                   bready_i,
    input  logic [    IdWidth-1:0] arid_i,
    input  logic [           63:0] araddr_i,
    input  logic [            7:0] arlen_i,
    input  logic [            2:0] arsize_i,
    input  logic [            1:0] arburst_i,
    input  logic                   arvalid_i,
    output logic                   arready_o,
    output logic [    IdWidth-1:0] rid_o,
    output logic [  DataWidth-1:0] rdata_o,
    output logic [            1:0] rresp_o,
    output logic                   rlast_o,
    output logic                   rvalid_o,
    input  logic                   rready_i
);

  localparam int unsigned Bytes = DataWidth / 8;

  typedef struct {
    u64_t addr;
    int unsigned length;
    int unsigned id;
    u64_t due;
    int unsigned beat;
    int unsigned resp;
  } burst_t;

  // Burst limits, far above what the manager may keep outstanding
  int unsigned max_reads = 16;
  int unsigned max_writes = 16;

  ond_tb_rng rng = new(1);
  ond_tb_mem mem;

  burst_t reads[$];
  burst_t writes[$];
  burst_t responses[$];
  u64_t cycle = 0;

  function automatic u64_t beat_addr(burst_t burst);
    return (burst.addr & ~u64_t'(Bytes - 1)) + u64_t'(burst.beat) * Bytes;
  endfunction

  function automatic void drive_read_beat(burst_t burst);
    u64_t base = beat_addr(burst);
    for (int i = 0; i < Bytes; i++) rdata_o[8*i+:8] <= mem.read8(base + u64_t'(i));
    rid_o <= burst.id[IdWidth-1:0];
    rresp_o <= 2'(mem.response(base, Bytes));
    rlast_o <= (burst.beat == burst.length - 1);
    rvalid_o <= 1'b1;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (mem == null) mem = ond_tb_mem::get();
    if (!rst_ni) begin
      rng = new(seed_of("memory", ond_tb_knobs::seed));
      reads.delete();
      writes.delete();
      responses.delete();
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
      rvalid_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
      rlast_o <= 1'b0;
    end else begin
      burst_t burst;
      cycle++;

      // CHANNEL STALL
      if (ond_tb_knobs::stall_channel != ChannelNone) begin
        bit handshake;
        bit waiting;
        case (ond_tb_knobs::stall_channel)
          ChannelAw: begin
            handshake = awvalid_i && awready_o;
            waiting   = awvalid_i;
          end
          ChannelW: begin
            handshake = wvalid_i && wready_o;
            waiting   = wvalid_i;
          end
          ChannelB: begin
            handshake = bvalid_o && bready_i;
            waiting   = responses.size() != 0;
          end
          ChannelAr: begin
            handshake = arvalid_i && arready_o;
            waiting   = arvalid_i;
          end
          default: begin
            handshake = rvalid_o && rready_i;
            waiting   = reads.size() != 0;
          end
        endcase
        if (ond_tb_knobs::stalling(ond_tb_knobs::stall_channel)) begin
          if (waiting) ond_tb_knobs::stall_waiting_cycles++;
          if (waiting || !ond_tb_knobs::stall_on_wait) ond_tb_knobs::stall_left--;
          if (ond_tb_knobs::stall_left == 0) ond_tb_knobs::stall_done = 1;
        end else if (handshake && ond_tb_knobs::stall_left != 0) begin
          ond_tb_knobs::stall_handshakes++;
        end
      end

      // READ ADDRESS
      if (arvalid_i && arready_o) begin
        burst.addr = araddr_i;
        burst.length = int'(arlen_i) + 1;
        burst.id = int'(arid_i);
        burst.due = cycle + u64_t'(ond_tb_knobs::read_latency);
        burst.beat = 0;
        burst.resp = RespOkay;
        reads.push_back(burst);
      end
      arready_o <= (reads.size() < max_reads) && rng.chance(
          ond_tb_knobs::ready_percent
      ) && !ond_tb_knobs::stalling(
          ChannelAr
      );

      // READ DATA
      if (rvalid_o && rready_i) begin
        reads[0].beat++;
        if (reads[0].beat == reads[0].length) void'(reads.pop_front());
        rvalid_o <= 1'b0;
      end
      if (!rvalid_o || rready_i) begin
        if (reads.size() != 0 && reads[0].due <= cycle && rng.chance(
                ond_tb_knobs::valid_percent
            ) && !ond_tb_knobs::stalling(
                ChannelR
            )) begin
          drive_read_beat(reads[0]);
        end else begin
          rvalid_o <= 1'b0;
        end
      end

      // WRITE ADDRESS
      if (awvalid_i && awready_o) begin
        burst.addr = awaddr_i;
        burst.length = int'(awlen_i) + 1;
        burst.id = int'(awid_i);
        burst.due = 0;
        burst.beat = 0;
        burst.resp =
            mem.response(awaddr_i & ~u64_t'(Bytes - 1), u64_t'(Bytes) * (u64_t'(awlen_i) + 1));
        writes.push_back(burst);
      end
      awready_o <= (writes.size() < max_writes) && rng.chance(
          ond_tb_knobs::ready_percent
      ) && !ond_tb_knobs::stalling(
          ChannelAw
      );

      // WRITE DATA
      // Beats wait for their address, which the protocol allows a subordinate.
      if (wvalid_i && wready_o && writes.size() != 0) begin
        u64_t base;
        base = beat_addr(writes[0]);
        if (writes[0].resp == RespOkay) begin
          for (int i = 0; i < Bytes; i++) begin
            if (wstrb_i[i]) mem.dut_write(base + u64_t'(i), wdata_i[8*i+:8]);
          end
        end
        writes[0].beat++;
        if (wlast_i != (writes[0].beat == writes[0].length)) begin
          $display("FAIL: WLAST %0b on beat %0d of a %0d-beat burst at %h", wlast_i,
                   writes[0].beat, writes[0].length, writes[0].addr);
          ond_tb_report::failed++;
        end
        if (writes[0].beat == writes[0].length) begin
          mem_burst_log_t entry;
          entry.addr  = writes[0].addr;
          entry.cycle = cycle;
          entry.resp  = writes[0].resp;
          mem.write_bursts.push_back(entry);
          writes[0].due = cycle + u64_t'(ond_tb_knobs::write_latency);
          responses.push_back(writes[0]);
          void'(writes.pop_front());
        end
      end
      wready_o <= (writes.size() != 0 || (awvalid_i && awready_o)) && rng.chance(
          ond_tb_knobs::ready_percent
      ) && !ond_tb_knobs::stalling(
          ChannelW
      );

      // WRITE RESPONSE
      if (bvalid_o && bready_i) begin
        void'(responses.pop_front());
        bvalid_o <= 1'b0;
      end
      if (!bvalid_o || bready_i) begin
        if (responses.size() != 0 && responses[0].due <= cycle && rng.chance(
                ond_tb_knobs::valid_percent
            ) && !ond_tb_knobs::stalling(
                ChannelB
            )) begin
          bid_o <= responses[0].id[IdWidth-1:0];
          bresp_o <= 2'(responses[0].resp);
          bvalid_o <= 1'b1;
        end else begin
          bvalid_o <= 1'b0;
        end
      end
    end
  end

endmodule
