ond_smp_unit_pkg.sv
ond_smp_unit_if.sv
ond_smp_lite_if.sv
