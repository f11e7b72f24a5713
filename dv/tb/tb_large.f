-F ../../rtl/ond_large.f
-F ../../rtl/ond_macros.f
-F tb_common.f
