// Control outputs of the sampler's netlist must be known from the edge that releases reset
bind tb_smp ond_nl_controls #(
    .Width(9)
) u_netlist_controls (
    .clk_i(clk),
    .rst_ni(tb_if.rst_n),
    .controls_i({
      tb_if.s_axil_awready,
      tb_if.s_axil_wready,
      tb_if.s_axil_bvalid,
      tb_if.s_axil_arready,
      tb_if.s_axil_rvalid,
      tb_if.in_ready,
      tb_if.out_valid,
      entropy_ready,
      tb_if.irq
    })
);
