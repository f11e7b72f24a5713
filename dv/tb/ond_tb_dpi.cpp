// C linkage for the register accessors when a C++ compiler builds them
#include <cstring>

extern "C" {
int ond_reg_offset(const char *name);
int ond_ring_reg_offset(const char *name, int ring);
int ond_fatal_record_offset(int word);
int ond_reg_constant(const char *name);
int ond_field_shift(const char *name);
int ond_field_mask(const char *name);
}

#include "ond_regs_dpi.c"
