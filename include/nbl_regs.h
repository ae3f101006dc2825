/* Kamsack-LDPC registers and memory formats */

#ifndef NBL_REGS_H
#define NBL_REGS_H

#include <stdint.h>

/* Register offsets */
#define NBL_ID 0x000u
#define NBL_CONFIG 0x004u
#define NBL_CTRL 0x008u
#define NBL_STATUS 0x00Cu
#define NBL_INT_STATUS 0x010u
#define NBL_INT_ENABLE 0x014u
#define NBL_ERR_STATUS 0x018u
#define NBL_ERR_POSITION 0x01Cu
#define NBL_SQ_BASE 0x020u
#define NBL_SQ_SIZE 0x024u
#define NBL_SQ_TAIL 0x028u
#define NBL_SQ_HEAD 0x02Cu
#define NBL_CQ_BASE 0x030u
#define NBL_CQ_SIZE 0x034u
#define NBL_CQ_TAIL 0x038u
#define NBL_CQ_HEAD 0x03Cu
#define NBL_CODE_GEOM 0x040u
#define NBL_CODE_ENTRIES 0x044u
#define NBL_CODE_INDEX 0x048u
#define NBL_CODE_DATA 0x04Cu
#define NBL_CODE_COMMIT 0x050u
#define NBL_LOAD_STATUS 0x054u
#define NBL_SLOT_ENTRIES 0x05Cu
#define NBL_SLOT_GEOM(slot) (0x060u + 4u * (uint32_t)(slot))
#define NBL_PIPES 0x070u
#define NBL_BUILD 0x074u

#define NBL_ID_VALUE 0x4E424C12u

/* ID */
#define NBL_ID_BLOCK(v) (((v) >> 8) & 0xFFFFFFu)
#define NBL_ID_MAJOR(v) (((v) >> 4) & 0xFu)
#define NBL_ID_MINOR(v) ((v) & 0xFu)

/* CONFIG */
#define NBL_CONFIG_LANES(v) ((v) & 0xFFu)
#define NBL_CONFIG_NM(v) (((v) >> 8) & 0xFFu)
#define NBL_CONFIG_GF_PMAX(v) (((v) >> 16) & 0xFu)
#define NBL_CONFIG_SLOTS(v) (((v) >> 20) & 0xFu)
#define NBL_CONFIG_JOBS(v) (((v) >> 24) & 0xFFu)

/* SLOT_ENTRIES */
#define NBL_SLOT_ENTRIES_COUNT(v) ((v) & 0x7Fu)

/* PIPES */
#define NBL_PIPES_COUNT(v) ((v) & 0xFu)

/* BUILD */
#define NBL_BUILD_LANES(v) ((v) & 0xFFu)
#define NBL_BUILD_NM(v) (((v) >> 8) & 0xFFu)
#define NBL_BUILD_GF_PMAX(v) (((v) >> 16) & 0xFu)
#define NBL_BUILD_PIPES(v) (((v) >> 20) & 0xFu)

/* CTRL */
#define NBL_CTRL_ENABLE (1u << 0)

/* STATUS */
#define NBL_STATUS_IDLE (1u << 0)
#define NBL_STATUS_HALTED (1u << 1)
#define NBL_STATUS_JOBS(v) (((v) >> 8) & 0xFu)

/* INT_STATUS and INT_ENABLE */
#define NBL_INT_COMPLETION (1u << 0)
#define NBL_INT_ERROR (1u << 1)
#define NBL_INT_LOAD (1u << 2)

/* ERR_STATUS and ERR_POSITION */
#define NBL_ERR_FETCH (1u << 0)
#define NBL_ERR_COMPLETION (1u << 1)
#define NBL_ERR_SQ_INDEX(v) ((v) & 0xFFFFu)
#define NBL_ERR_CQ_INDEX(v) (((v) >> 16) & 0xFFFFu)

/* Ring indices */
#define NBL_RING_INDEX(v) ((v) & 0xFFFFu)
#define NBL_CQ_TAIL_PHASE(v) (((v) >> 16) & 0x1u)
#define NBL_SQ_ALIGN 32u
#define NBL_CQ_ALIGN 16u
#define NBL_RING_SIZE_MIN 2u
#define NBL_RING_SIZE_MAX 65535u

/* CODE_GEOM and SLOT_GEOM */
#define NBL_GEOM(p, z, rows, cols) \
  (((uint32_t)(p) & 0xFu) | (((uint32_t)(z) & 0x3Fu) << 8) | (((uint32_t)(rows) & 0xFu) << 16) | \
   (((uint32_t)(cols) & 0x3Fu) << 24))
#define NBL_GEOM_P(v) ((v) & 0xFu)
#define NBL_GEOM_Z(v) (((v) >> 8) & 0x3Fu)
#define NBL_GEOM_ROWS(v) (((v) >> 16) & 0xFu)
#define NBL_GEOM_COLS(v) (((v) >> 24) & 0x3Fu)
#define NBL_GEOM_VALID (1u << 31)

/* CODE_DATA entry word */
#define NBL_ENTRY(row, column, exponent, shift) \
  (((uint32_t)(shift) & 0x3Fu) | (((uint32_t)(exponent) & 0xFFu) << 8) | \
   (((uint32_t)(column) & 0x1Fu) << 16) | (((uint32_t)(row) & 0x7u) << 24))
/* Largest table of the interface; a build may hold fewer, read NBL_SLOT_ENTRIES */
#define NBL_CODE_ENTRIES_MAX 96u

/* LOAD_STATUS */
#define NBL_LOAD_STATE(v) ((v) & 0x3u)
#define NBL_LOAD_REASON(v) (((v) >> 4) & 0xFu)
#define NBL_LOAD_SLOT(v) (((v) >> 8) & 0x3u)
#define NBL_LOAD_INDEX(v) (((v) >> 16) & 0x7Fu)

enum nbl_load_state {
  NBL_LOAD_IDLE = 0,
  NBL_LOAD_BUSY = 1,
  NBL_LOAD_OK = 2,
  NBL_LOAD_BAD_CODE = 3
};

enum nbl_load_reason {
  NBL_REASON_NONE = 0,
  NBL_REASON_SLOT_IN_USE = 1,
  NBL_REASON_FIELD = 2,
  NBL_REASON_CIRCULANT = 3,
  NBL_REASON_SHAPE = 4,
  NBL_REASON_LENGTH = 5,
  NBL_REASON_ENTRIES = 6,
  NBL_REASON_CHECK_ROWS = 7,
  NBL_REASON_EDGES = 8,
  NBL_REASON_RANGE = 9,
  NBL_REASON_ORDER = 10,
  NBL_REASON_DUPLICATE = 11,
  NBL_REASON_PARITY = 12,
  NBL_REASON_DIAGONAL = 13,
  NBL_REASON_SLOT = 14
};

/* Operations and statuses */
enum nbl_op {
  NBL_OP_DECODE = 0,
  NBL_OP_ENCODE = 1
};

enum nbl_status {
  NBL_STATUS_OK = 0,
  NBL_STATUS_MAX_ITER = 1,
  NBL_STATUS_AXI_ERR = 2,
  NBL_STATUS_BAD_CODE = 3
};

/* Descriptor, 32 bytes, little-endian */
#define NBL_DESC_SLOT(slot) ((uint8_t)((slot) & 0x3u))
#define NBL_DESC_COMBINE (1u << 2)
#define NBL_DESC_ET (1u << 3)

struct nbl_desc {
  uint8_t op;
  uint8_t flags;
  uint8_t max_iter;
  uint8_t punct_cols;
  uint16_t tag;
  uint16_t short_syms;
  uint32_t in_addr;
  uint32_t harq_addr;
  uint32_t out_addr;
  uint32_t reserved[3];
};

/* Completion record, 16 bytes, little-endian */
#define NBL_CPL_STATUS(status_byte) ((status_byte) & 0x3u)
#define NBL_CPL_PHASE(phase_byte) ((phase_byte) & 0x1u)

struct nbl_cpl {
  uint16_t tag;
  uint8_t status;
  uint8_t iterations;
  uint16_t changed;
  uint16_t reserved0;
  uint8_t phase;
  uint8_t reserved1[7];
};

#endif
