[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 40

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -I . --top ond_ring_formal ond_cfg_pkg.sv ond_pkg.sv ond_ring_handover.sv ond_ring_scrub.sv ond_ring_mgr.sv ond_host_props.sv ond_host_bind.sv ond_ring_formal.sv
prep -top ond_ring_formal
async2sync
dffunmap

[files]
rtl/common/ond_assert.svh
rtl/cfg/small/ond_cfg_pkg.sv
rtl/pkg/ond_pkg.sv
rtl/regs/ond_ring_handover.sv
rtl/regs/ond_ring_scrub.sv
rtl/regs/ond_ring_mgr.sv
formal/ring/ond_host_props.sv
formal/ring/ond_host_bind.sv
formal/ring/ond_ring_formal.sv
