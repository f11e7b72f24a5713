#include <string.h>

#include "../../../sw/include/ond_regs.h"

struct name_value {
  const char *name;
  unsigned value;
};

#define ENTRY(name) {#name, name}

static const struct name_value fault_names[] = {
  ENTRY(OND_WATCHDOG),
  ENTRY(OND_WATCHDOG_RESET),
  ENTRY(OND_WATCHDOG_LIMIT_MASK),
  ENTRY(OND_IDLE_FAULT_COUNT),
};

/* Offset or value of a watchdog or idle fault name, or -1 */
int ond_fault_reg(const char *name) {
  for (unsigned i = 0; i < sizeof fault_names / sizeof fault_names[0]; i++) {
    if (strcmp(fault_names[i].name, name) == 0) {
      return (int)fault_names[i].value;
    }
  }
  return -1;
}
