ond_host_props.sv
ond_host_bind.sv
