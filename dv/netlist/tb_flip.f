+define+OND_NETLIST_FLIP
ond_nl_flip.sv
