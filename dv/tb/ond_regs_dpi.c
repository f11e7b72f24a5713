#include <string.h>

#include "../../sw/include/ond_regs.h"

struct name_value {
  const char *name;
  unsigned value;
};

#define ENTRY(name) {#name, name}
#define FIELD(name) {#name, name##_SHIFT}, {#name "_MASK", name##_MASK}

static const struct name_value offsets[] = {
  ENTRY(OND_ID),          ENTRY(OND_BUILD),       ENTRY(OND_CTRL),
  ENTRY(OND_STATUS),      ENTRY(OND_IRQ_STATUS),  ENTRY(OND_IRQ_ENABLE),
  ENTRY(OND_CPL_BASE_LO), ENTRY(OND_CPL_BASE_HI), ENTRY(OND_CPL_SIZE),
  ENTRY(OND_CPL_PROD),    ENTRY(OND_CPL_CONS),    ENTRY(OND_JOB_COUNT),
  ENTRY(OND_FAULT_COUNT), ENTRY(OND_ECC_COUNT),   ENTRY(OND_IDLE_FAULT_COUNT),
  ENTRY(OND_WATCHDOG),
};

/* Ring register offsets for ring 0 */
static const struct name_value ring_offsets[] = {
  {"OND_RING_BASE_LO", OND_RING_BASE_LO(0)}, {"OND_RING_BASE_HI", OND_RING_BASE_HI(0)},
  {"OND_RING_SIZE", OND_RING_SIZE(0)},       {"OND_RING_PROD", OND_RING_PROD(0)},
  {"OND_RING_CONS", OND_RING_CONS(0)},       {"OND_RING_CTRL", OND_RING_CTRL(0)},
  {"OND_RING_MASK", OND_RING_MASK(0)},       {"OND_RING_STATUS", OND_RING_STATUS(0)},
};

/* Single-bit fields and constants, looked up by their macro name */
static const struct name_value constants[] = {
  ENTRY(OND_ID_VALUE),
  ENTRY(OND_WATCHDOG_RESET),
  ENTRY(OND_WATCHDOG_LIMIT_MASK),
  ENTRY(OND_STAGING_BEATS),
  ENTRY(OND_CTRL_STOP),
  ENTRY(OND_CTRL_CLEAR_FATAL),
  ENTRY(OND_STATUS_IDLE),
  ENTRY(OND_STATUS_STOPPED),
  ENTRY(OND_STATUS_FATAL),
  ENTRY(OND_IRQ_RECORD),
  ENTRY(OND_IRQ_HALT),
  ENTRY(OND_IRQ_FATAL),
  ENTRY(OND_CPL_BASE_LO_MASK),
  ENTRY(OND_RING_BASE_LO_MASK),
  ENTRY(OND_SIZE_LOG2_MASK),
  ENTRY(OND_INDEX_MASK),
  ENTRY(OND_RING_CTRL_ENABLE),
  ENTRY(OND_RING_CTRL_HALT_ON_ERROR),
  ENTRY(OND_RING_CTRL_RETRY),
  ENTRY(OND_RING_MASK_RESET),
  ENTRY(OND_RING_STATUS_HALTED),
  ENTRY(OND_RING_STRIDE),
  ENTRY(OND_NUM_RINGS),
  ENTRY(OND_DESC_BYTES),
  ENTRY(OND_RECORD_BYTES),
  ENTRY(OND_ERR_OK),
  ENTRY(OND_ERR_DESCRIPTOR),
  ENTRY(OND_ERR_SLOT),
  ENTRY(OND_ERR_DOMAIN),
  ENTRY(OND_ERR_SET_INVALID),
  ENTRY(OND_ERR_OPERAND),
  ENTRY(OND_ERR_PERMISSION),
  ENTRY(OND_ERR_SLVERR),
  ENTRY(OND_ERR_DECERR),
  ENTRY(OND_ERR_FAULT),
  ENTRY(OND_ERR_FETCH_SLVERR),
  ENTRY(OND_ERR_FETCH_DECERR),
  ENTRY(OND_ERR_PARAM_CHECK),
  ENTRY(OND_ERR_FETCH_FAULT),
  ENTRY(OND_DET_NONE),
  ENTRY(OND_DET_SCRATCH_ECC),
  ENTRY(OND_DET_TWIDDLE_ECC),
  ENTRY(OND_DET_RESIDUE),
  ENTRY(OND_DET_COUNTER),
  ENTRY(OND_DET_PARITY),
  ENTRY(OND_DET_DMA),
  ENTRY(OND_DET_CHECK),
  ENTRY(OND_OP_LOAD),
  ENTRY(OND_OP_STORE),
  ENTRY(OND_OP_NTT),
  ENTRY(OND_OP_INTT),
  ENTRY(OND_OP_PMUL),
  ENTRY(OND_OP_PMAC),
  ENTRY(OND_OP_ADD),
  ENTRY(OND_OP_SUB),
  ENTRY(OND_OP_PARAM),
};

/* Multi-bit fields: NAME gives the shift, NAME_MASK the mask in place */
static const struct name_value fields[] = {
  FIELD(OND_BUILD_LANES),     FIELD(OND_BUILD_MAX_LOG_N), FIELD(OND_BUILD_COEF_WIDTH),
  FIELD(OND_BUILD_SLOTS),     FIELD(OND_BUILD_AXI_BYTES), FIELD(OND_RING_MASK_SLOTS),
  FIELD(OND_RING_MASK_SETS),  FIELD(OND_HDR_TAG),         FIELD(OND_HDR_COUNT),
  FIELD(OND_HDR_SET),         FIELD(OND_CMD_OPCODE),      FIELD(OND_CMD_DST),
  FIELD(OND_CMD_SRC_A),       FIELD(OND_CMD_SRC_B),       FIELD(OND_CMD_WIDTH),
  FIELD(OND_CMD_DOMAIN),      FIELD(OND_CMD_ORDER),       FIELD(OND_CMD_SET),
  FIELD(OND_REC_ERROR),       FIELD(OND_REC_DETECTOR),    FIELD(OND_REC_COMMAND),
  FIELD(OND_REC_PARTIAL),     FIELD(OND_REC_RING),        FIELD(OND_REC_ATTEMPT),
  FIELD(OND_REC_INDEX),       FIELD(OND_REC_TAG),         FIELD(OND_REC_SLOTS),
  FIELD(OND_REC_SETS),        FIELD(OND_REC_ECC),
};

static int find(const struct name_value *table, unsigned count, const char *name) {
  for (unsigned i = 0; i < count; i++) {
    if (strcmp(table[i].name, name) == 0) {
      return (int)table[i].value;
    }
  }
  return -1;
}

#define COUNT(table) (sizeof(table) / sizeof(table[0]))

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Offset of a global register, or -1 for an unknown name */
int ond_reg_offset(const char *name) {
  return find(offsets, COUNT(offsets), name);
}

/* Offset of a ring register of ring r, or -1 */
int ond_ring_reg_offset(const char *name, int ring) {
  int offset = find(ring_offsets, COUNT(ring_offsets), name);
  if (offset < 0 || ring < 0 || ring >= (int)OND_NUM_RINGS) {
    return -1;
  }
  return offset + ring * (int)OND_RING_STRIDE;
}

/* Offset of word w of FATAL_RECORD, or -1 */
int ond_fatal_record_offset(int word) {
  if (word < 0 || word > 3) {
    return -1;
  }
  return (int)OND_FATAL_RECORD(word);
}

/* A single-bit field, a code or a constant, or -1 */
int ond_reg_constant(const char *name) {
  int value = find(constants, COUNT(constants), name);
  return value == -1 ? find(fields, COUNT(fields), name) : value;
}

/* Shift of a multi-bit field, or -1 */
int ond_field_shift(const char *name) {
  return find(fields, COUNT(fields), name);
}

/* Mask of a multi-bit field in place; 0 for an unknown name */
int ond_field_mask(const char *name) {
  char mask_name[64];
  size_t length = strlen(name);
  if (length + sizeof("_MASK") > sizeof(mask_name)) {
    return 0;
  }
  memcpy(mask_name, name, length);
  memcpy(mask_name + length, "_MASK", sizeof("_MASK"));
  int mask = find(fields, COUNT(fields), mask_name);
  return mask == -1 ? 0 : mask;
}

#ifdef __cplusplus
}
#endif
