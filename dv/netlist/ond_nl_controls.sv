// Control outputs of the netlist must be known from the edge that releases reset
module ond_nl_controls
  import ond_tb_pkg::*;
#(
    parameter int unsigned Width = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [Width-1:0] controls_i
);

  u64_t cycle = 0;
  int unsigned releases = 0;
  bit reset_seen = 0;  // set from the first edge in reset
  bit in_reset = 0;

  always @(posedge clk_i) begin
    cycle++;
    if (reset_seen && in_reset && rst_ni === 1'b1) begin
      releases++;
      ond_tb_report::check(!$isunknown(controls_i), $sformatf(
                           "control outputs %b at the reset release of cycle %0d", controls_i,
                           cycle));
      $display("RESULT: control outputs %b at the reset release of cycle %0d", controls_i,
               cycle);
    end
    in_reset <= rst_ni !== 1'b1;
    if (rst_ni === 1'b0) reset_seen <= 1'b1;
  end

  // CHECKS
  // Reset is asynchronous, so the outputs must be known from the second edge
  // in reset onward, not only after the release.
  ControlsKnown :
  assert property (@(posedge clk_i) reset_seen |-> !$isunknown(controls_i))
  else $error("control outputs %b unknown at cycle %0d", controls_i, cycle);

  // A run that never released reset has checked nothing
  final begin
    if (releases == 0) $error("reset was never released");
  end

endmodule

bind tb_top ond_nl_controls #(
    .Width(12)
) u_netlist_controls (
    .clk_i     (clk),
    .rst_ni    (tb_if.rst_n),
    .controls_i({
      tb_if.s_axil_awready,
      tb_if.s_axil_wready,
      tb_if.s_axil_bvalid,
      tb_if.s_axil_arready,
      tb_if.s_axil_rvalid,
      tb_if.irq,
      m_axi_awvalid,
      m_axi_wvalid,
      m_axi_bready,
      m_axi_arvalid,
      m_axi_rready,
      entropy_ready
    })
);
