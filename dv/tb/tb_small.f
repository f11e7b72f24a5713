-F ../../rtl/ond_small.f
-F ../../rtl/ond_macros.f
-F tb_common.f
