`verilator_config
// The sampler's units share one package and each uses only part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/sampler/ond_smp_pkg.sv"
// Every unit takes the whole configuration word and reads only its own fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sampler/ond_smp_*.sv" -match "*'cfg_i'*"
