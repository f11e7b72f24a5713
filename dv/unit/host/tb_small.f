+incdir+../../../rtl/common
../../../rtl/cfg/small/ond_cfg_pkg.sv
../../../rtl/pkg/ond_pkg.sv
../../../rtl/regs/ond_ring_handover.sv
../../../rtl/regs/ond_ring_scrub.sv
../../../rtl/regs/ond_ring_mgr.sv
../../../rtl/regs/ond_host_regs.sv
../../../rtl/regs/ond_host.sv
../../../formal/ring/ond_host_props.sv
../../../formal/ring/ond_host_bind.sv
../../tb/ond_regs_dpi.c
ond_host_dpi.c
tb_host.sv
