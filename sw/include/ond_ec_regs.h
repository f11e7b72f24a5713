#ifndef OND_EC_REGS_H
#define OND_EC_REGS_H

#include <stdint.h>

/* REGISTERS */
#define OND_EC_ID                 0x000u
#define OND_EC_CTRL               0x004u
#define OND_EC_COMMAND            0x008u
#define OND_EC_STATUS             0x00Cu
#define OND_EC_FAULT_CAUSE        0x010u
#define OND_EC_OP_COUNT           0x014u
#define OND_EC_FAULT_COUNT        0x018u
#define OND_EC_IRQ_STATUS         0x01Cu
#define OND_EC_IRQ_ENABLE         0x020u

#define OND_EC_ID_VALUE           0x45430101u

/* WINDOWS, twelve little-endian words each */
#define OND_EC_WINDOW_WORDS       12u
#define OND_EC_SCALAR(w)          (0x100u + 4u * (unsigned)(w))
#define OND_EC_POINT_X(w)         (0x140u + 4u * (unsigned)(w))
#define OND_EC_POINT_Y(w)         (0x180u + 4u * (unsigned)(w))
#define OND_EC_RESULT_X(w)        (0x1C0u + 4u * (unsigned)(w))
#define OND_EC_RESULT_Y(w)        (0x200u + 4u * (unsigned)(w))

/* CTRL */
#define OND_EC_CTRL_START         (1u << 0)
#define OND_EC_CTRL_ABORT         (1u << 1)
#define OND_EC_CTRL_CLEAR         (1u << 2)
#define OND_EC_CTRL_RETRY_EN      (1u << 3)

/* COMMAND */
#define OND_EC_CURVE_SHIFT        0u
#define OND_EC_CURVE_MASK         0x0000000Fu
#define OND_EC_OPERATION_SHIFT    8u
#define OND_EC_OPERATION_MASK     0x00000F00u
#define OND_EC_CURVE_P256         0u
#define OND_EC_CURVE_P384         1u
#define OND_EC_CURVE_X25519       2u
#define OND_EC_OP_KEYGEN          0u
#define OND_EC_OP_ECDH            1u

/* STATUS */
#define OND_EC_STATUS_BUSY        (1u << 0)
#define OND_EC_STATUS_DONE        (1u << 1)
#define OND_EC_STATUS_SUCCESS     (1u << 2)
#define OND_EC_STATUS_ERROR_SHIFT 4u
#define OND_EC_STATUS_ERROR_MASK  0x000000F0u
#define OND_EC_STATUS_ATTEMPT_SHIFT 8u
#define OND_EC_STATUS_ATTEMPT_MASK  0x00000300u
#define OND_EC_STATUS_READY       (1u << 12)

/* STATUS ERROR */
#define OND_EC_ERR_NONE           0u
#define OND_EC_ERR_BAD_COMMAND    1u
#define OND_EC_ERR_BAD_SCALAR     2u
#define OND_EC_ERR_BAD_POINT      3u
#define OND_EC_ERR_ZERO_RESULT    4u
#define OND_EC_ERR_FAULT          5u
#define OND_EC_ERR_ABORTED        6u

/* FAULT_CAUSE */
#define OND_EC_CAUSE_FIRST_MASK   0x0000000Fu
#define OND_EC_CAUSE_SEEN_SHIFT   16u
#define OND_EC_CAUSE_SEEN_MASK    0x7FFF0000u
#define OND_EC_CAUSE_MUL          1u
#define OND_EC_CAUSE_ADD          2u
#define OND_EC_CAUSE_LOAD         3u
#define OND_EC_CAUSE_ECC          4u
#define OND_EC_CAUSE_WRITE_ADDR   5u
#define OND_EC_CAUSE_SEQUENCER    6u
#define OND_EC_CAUSE_SCALAR       7u
#define OND_EC_CAUSE_COHERENCE    8u
#define OND_EC_CAUSE_INVERSE      9u
#define OND_EC_CAUSE_OUTPUT       10u
#define OND_EC_CAUSE_CONVERSION   11u
#define OND_EC_CAUSE_READBACK     12u
#define OND_EC_CAUSE_WATCHDOG     13u
#define OND_EC_CAUSE_ENTROPY      14u

/* IRQ_STATUS and IRQ_ENABLE */
#define OND_EC_IRQ_DONE           (1u << 0)
#define OND_EC_IRQ_ERROR          (1u << 1)

#endif
