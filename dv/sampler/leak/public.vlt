`verilator_config
// Only the registers and the data inputs are made public, so the rest of the
// model keeps its optimizations.
public_flat_rw -module "*" -var "*_q"
public_flat_rw -module "ond_smp_top" -var "in_share0_i"
public_flat_rw -module "ond_smp_top" -var "in_share1_i"
