+incdir+../../../rtl/common
../../../rtl/sampler/ond_smp_pkg.sv
../../../rtl/sampler/ond_smp_and.sv
../../../rtl/sampler/ond_smp_popcount.sv
