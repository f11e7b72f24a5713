[tasks]
counts share_free
data
cover
unbounded share_free

[options]
counts: mode bmc
counts: depth 34
data: mode bmc
data: depth 28
cover: mode cover
cover: depth 60
unbounded: mode prove

[engines]
counts: abc bmc3
data: abc bmc3
cover: smtbmc yices
unbounded: abc pdr

[script]
share_free: read_slang -D SYNTHESIS -D SAMPLER_PROPS_COUNTS_ONLY -I . --top ond_smp_formal ond_prefix_add.sv ond_smp_pkg.sv ond_smp_regs.sv ond_smp_prng_free.sv ond_smp_uniform_free.sv ond_smp_unpack.sv ond_smp_and.sv ond_smp_popcount.sv ond_smp_b2a.sv ond_smp_top.sv ond_smp_props.sv ond_smp_formal.sv
~share_free: read_slang -D SYNTHESIS -I . --top ond_smp_formal ond_prefix_add.sv ond_smp_pkg.sv ond_smp_regs.sv ond_smp_prng_free.sv ond_smp_uniform_free.sv ond_smp_unpack.sv ond_smp_and.sv ond_smp_popcount.sv ond_smp_b2a.sv ond_smp_top.sv ond_smp_props.sv ond_smp_formal.sv
prep -top ond_smp_formal
async2sync
dffunmap

[files]
rtl/common/ond_assert.svh
rtl/common/ond_prefix_add.sv
rtl/sampler/ond_smp_pkg.sv
rtl/sampler/ond_smp_regs.sv
formal/sampler/ond_smp_prng_free.sv
formal/sampler/ond_smp_uniform_free.sv
rtl/sampler/ond_smp_unpack.sv
rtl/sampler/ond_smp_and.sv
rtl/sampler/ond_smp_popcount.sv
rtl/sampler/ond_smp_b2a.sv
rtl/sampler/ond_smp_top.sv
formal/sampler/ond_smp_props.sv
formal/sampler/ond_smp_formal.sv
