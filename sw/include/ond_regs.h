#ifndef OND_REGS_H
#define OND_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */
#define OND_ID                 0x000u
#define OND_BUILD              0x004u
#define OND_CTRL               0x008u
#define OND_STATUS             0x00Cu
#define OND_IRQ_STATUS         0x010u
#define OND_IRQ_ENABLE         0x014u
#define OND_CPL_BASE_LO        0x020u
#define OND_CPL_BASE_HI        0x024u
#define OND_CPL_SIZE           0x028u
#define OND_CPL_PROD           0x02Cu
#define OND_CPL_CONS           0x030u
#define OND_JOB_COUNT          0x040u
#define OND_FAULT_COUNT        0x044u
#define OND_ECC_COUNT          0x048u
#define OND_IDLE_FAULT_COUNT   0x04Cu
#define OND_FATAL_RECORD(w)    (0x050u + 4u * (unsigned)(w))
#define OND_WATCHDOG           0x060u

#define OND_ID_VALUE           0x4F4E5454u

/* RING REGISTERS */
#define OND_NUM_RINGS          4u
#define OND_RING_STRIDE        0x20u
#define OND_RING(r)            (0x100u + OND_RING_STRIDE * (unsigned)(r))
#define OND_RING_BASE_LO(r)    (OND_RING(r) + 0x00u)
#define OND_RING_BASE_HI(r)    (OND_RING(r) + 0x04u)
#define OND_RING_SIZE(r)       (OND_RING(r) + 0x08u)
#define OND_RING_PROD(r)       (OND_RING(r) + 0x0Cu)
#define OND_RING_CONS(r)       (OND_RING(r) + 0x10u)
#define OND_RING_CTRL(r)       (OND_RING(r) + 0x14u)
#define OND_RING_MASK(r)       (OND_RING(r) + 0x18u)
#define OND_RING_STATUS(r)     (OND_RING(r) + 0x1Cu)

/* BUILD */
#define OND_BUILD_LANES_SHIFT      0u
#define OND_BUILD_LANES_MASK       0x0000000Fu
#define OND_BUILD_MAX_LOG_N_SHIFT  4u
#define OND_BUILD_MAX_LOG_N_MASK   0x000000F0u
#define OND_BUILD_COEF_WIDTH_SHIFT 8u
#define OND_BUILD_COEF_WIDTH_MASK  0x0000FF00u
#define OND_BUILD_SLOTS_SHIFT      16u
#define OND_BUILD_SLOTS_MASK       0x000F0000u
#define OND_BUILD_AXI_BYTES_SHIFT  20u
#define OND_BUILD_AXI_BYTES_MASK   0x0FF00000u

/* WATCHDOG */
#define OND_WATCHDOG_LIMIT_MASK    0x0000FFFFu
#define OND_WATCHDOG_RESET         0x00000400u

/* STAGING */
#define OND_STAGING_BEATS          263u

/* CTRL */
#define OND_CTRL_STOP              (1u << 0)
#define OND_CTRL_CLEAR_FATAL       (1u << 1)

/* STATUS */
#define OND_STATUS_IDLE            (1u << 0)
#define OND_STATUS_STOPPED         (1u << 1)
#define OND_STATUS_FATAL           (1u << 2)

/* IRQ_STATUS and IRQ_ENABLE */
#define OND_IRQ_RECORD             (1u << 0)
#define OND_IRQ_HALT               (1u << 1)
#define OND_IRQ_FATAL              (1u << 2)

/* Base and size fields */
#define OND_CPL_BASE_LO_MASK       0xFFFFFFF0u
#define OND_RING_BASE_LO_MASK      0xFFFFFF80u
#define OND_SIZE_LOG2_MASK         0x0000000Fu
#define OND_INDEX_MASK             0x0000FFFFu

/* RING_CTRL */
#define OND_RING_CTRL_ENABLE        (1u << 0)
#define OND_RING_CTRL_HALT_ON_ERROR (1u << 1)
#define OND_RING_CTRL_RETRY         (1u << 2)

/* RING_MASK */
#define OND_RING_MASK_SLOTS_SHIFT  0u
#define OND_RING_MASK_SLOTS_MASK   0x000000FFu
#define OND_RING_MASK_SETS_SHIFT   8u
#define OND_RING_MASK_SETS_MASK    0x00000300u
#define OND_RING_MASK_RESET        0x000003FFu

/* RING_STATUS */
#define OND_RING_STATUS_HALTED     (1u << 0)

/* DESCRIPTOR */
#define OND_DESC_BYTES             128u
#define OND_DESC_MAX_COMMANDS      7u
#define OND_DESC_COMMAND_OFFSET(c) (16u + 16u * (unsigned)(c))

#define OND_HDR_TAG_SHIFT          0u
#define OND_HDR_TAG_MASK           0x0000FFFFu
#define OND_HDR_COUNT_SHIFT        16u
#define OND_HDR_COUNT_MASK         0x00070000u
#define OND_HDR_SET_SHIFT          20u
#define OND_HDR_SET_MASK           0x00100000u

/* COMMAND WORD 0 */
#define OND_CMD_OPCODE_SHIFT       0u
#define OND_CMD_OPCODE_MASK        0x0000000Fu
#define OND_CMD_DST_SHIFT          4u
#define OND_CMD_DST_MASK           0x00000070u
#define OND_CMD_SRC_A_SHIFT        8u
#define OND_CMD_SRC_A_MASK         0x00000700u
#define OND_CMD_SRC_B_SHIFT        12u
#define OND_CMD_SRC_B_MASK         0x00007000u
#define OND_CMD_WIDTH_SHIFT        16u
#define OND_CMD_WIDTH_MASK         0x003F0000u
#define OND_CMD_DOMAIN_SHIFT       24u
#define OND_CMD_DOMAIN_MASK        0x01000000u
#define OND_CMD_ORDER_SHIFT        25u
#define OND_CMD_ORDER_MASK         0x02000000u
#define OND_CMD_SET_SHIFT          28u
#define OND_CMD_SET_MASK           0x10000000u

#define OND_OP_LOAD                0x1u
#define OND_OP_STORE               0x2u
#define OND_OP_NTT                 0x3u
#define OND_OP_INTT                0x4u
#define OND_OP_PMUL                0x5u
#define OND_OP_PMAC                0x6u
#define OND_OP_ADD                 0x7u
#define OND_OP_SUB                 0x8u
#define OND_OP_PARAM               0x9u

#define OND_DOMAIN_COEF            0u
#define OND_DOMAIN_NTT             1u
#define OND_ORDER_NATURAL          0u
#define OND_ORDER_REVERSED         1u

#define OND_CMD_WORD(op, dst, src_a, src_b, width, domain, order, set)   \
  ((((uint32_t)(op) << OND_CMD_OPCODE_SHIFT) & OND_CMD_OPCODE_MASK) |    \
   (((uint32_t)(dst) << OND_CMD_DST_SHIFT) & OND_CMD_DST_MASK) |         \
   (((uint32_t)(src_a) << OND_CMD_SRC_A_SHIFT) & OND_CMD_SRC_A_MASK) |   \
   (((uint32_t)(src_b) << OND_CMD_SRC_B_SHIFT) & OND_CMD_SRC_B_MASK) |   \
   (((uint32_t)(width) << OND_CMD_WIDTH_SHIFT) & OND_CMD_WIDTH_MASK) |   \
   (((uint32_t)(domain) << OND_CMD_DOMAIN_SHIFT) & OND_CMD_DOMAIN_MASK) | \
   (((uint32_t)(order) << OND_CMD_ORDER_SHIFT) & OND_CMD_ORDER_MASK) |   \
   (((uint32_t)(set) << OND_CMD_SET_SHIFT) & OND_CMD_SET_MASK))

/* PARAM block words */
#define OND_PARAM_P                0u
#define OND_PARAM_PSI              1u
#define OND_PARAM_LOG_N            2u
#define OND_PARAM_P_INV_NEG        3u

struct ond_command {
  uint32_t word0;
  uint32_t reserved;
  uint32_t addr_lo;
  uint32_t addr_hi;
};

struct ond_descriptor {
  uint32_t header;
  uint32_t reserved[3];
  struct ond_command command[OND_DESC_MAX_COMMANDS];
};

/* COMPLETION RECORD */
#define OND_RECORD_BYTES           16u

#define OND_REC_ERROR_SHIFT        0u
#define OND_REC_ERROR_MASK         0x000000FFu
#define OND_REC_DETECTOR_SHIFT     8u
#define OND_REC_DETECTOR_MASK      0x00000F00u
#define OND_REC_COMMAND_SHIFT      12u
#define OND_REC_COMMAND_MASK       0x00007000u
#define OND_REC_PARTIAL_SHIFT      15u
#define OND_REC_PARTIAL_MASK       0x00008000u
#define OND_REC_RING_SHIFT         16u
#define OND_REC_RING_MASK          0x00030000u
#define OND_REC_ATTEMPT_SHIFT      18u
#define OND_REC_ATTEMPT_MASK       0x00040000u

#define OND_REC_INDEX_SHIFT        0u
#define OND_REC_INDEX_MASK         0x0000FFFFu
#define OND_REC_TAG_SHIFT          16u
#define OND_REC_TAG_MASK           0xFFFF0000u

#define OND_REC_SLOTS_SHIFT        0u
#define OND_REC_SLOTS_MASK         0x000000FFu
#define OND_REC_SETS_SHIFT         8u
#define OND_REC_SETS_MASK          0x00000300u
#define OND_REC_ECC_SHIFT          16u
#define OND_REC_ECC_MASK           0xFFFF0000u

#define OND_FIELD(value, name) \
  (((uint32_t)(value) & name##_MASK) >> name##_SHIFT)

struct ond_record {
  uint32_t status;  /* error, detector, command, partial, ring, attempt */
  uint32_t id;      /* index and tag */
  uint32_t scrub;   /* slots, sets and corrected ECC errors */
  uint32_t cycles;
};

/* ERROR CODES */
#define OND_ERR_OK                 0x00u
#define OND_ERR_DESCRIPTOR         0x01u
#define OND_ERR_SLOT               0x02u
#define OND_ERR_DOMAIN             0x03u
#define OND_ERR_SET_INVALID        0x04u
#define OND_ERR_OPERAND            0x05u
#define OND_ERR_PERMISSION         0x06u
#define OND_ERR_SLVERR             0x07u
#define OND_ERR_DECERR             0x08u
#define OND_ERR_FAULT              0x09u
#define OND_ERR_FETCH_SLVERR       0x0Au
#define OND_ERR_FETCH_DECERR       0x0Bu
#define OND_ERR_PARAM_CHECK        0x0Cu
#define OND_ERR_FETCH_FAULT        0x0Du

/* DETECTOR CODES */
#define OND_DET_NONE               0u
#define OND_DET_SCRATCH_ECC        1u
#define OND_DET_TWIDDLE_ECC        2u
#define OND_DET_RESIDUE            3u
#define OND_DET_COUNTER            4u
#define OND_DET_PARITY             5u
#define OND_DET_DMA                6u
#define OND_DET_CHECK              7u
#define OND_DET_PROGRESS           8u

#endif /* OND_REGS_H */
