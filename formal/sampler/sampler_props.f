ond_smp_props.sv
ond_smp_bind.sv
