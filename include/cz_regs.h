#ifndef CZ_REGS_H
#define CZ_REGS_H

#include <stdint.h>

/* Register offsets (bytes) */
#define CZ_REG_ID              0x000u
#define CZ_REG_STATUS          0x004u
#define CZ_REG_CMD_PUSH        0x010u
#define CZ_REG_CMD_SPACE       0x014u
#define CZ_REG_IRQ_STATUS      0x020u
#define CZ_REG_IRQ_ENABLE      0x024u
#define CZ_REG_FENCE           0x028u
#define CZ_REG_CMD_ERR_INFO    0x030u
#define CZ_REG_CMD_ERR_COUNT   0x034u
#define CZ_REG_AXI_ERR_INFO    0x040u
#define CZ_REG_AXI_ERR_ADDR_LO 0x044u
#define CZ_REG_AXI_ERR_ADDR_HI 0x048u
#define CZ_REG_AXI_ERR_COUNT   0x04Cu
#define CZ_REG_QUERY_DONE      0x050u
#define CZ_REG_PWR_STATUS      0x060u
#define CZ_REG_PERF(i)         (0x100u + 4u * (uint32_t)(i))
#define CZ_REG_PERF_CLEAR      0x1FCu

#define CZ_ID_VALUE            0x435A4801u

/* STATUS */
#define CZ_STATUS_BUSY         (1u << 0)
#define CZ_STATUS_FIFO_EMPTY   (1u << 1)
#define CZ_STATUS_FIFO_FULL    (1u << 2)
#define CZ_STATUS_QUIESCED     (1u << 3)
#define CZ_STATUS_SURFACE      (1u << 4)
#define CZ_STATUS_CTX_SHIFT    8u
#define CZ_STATUS_CTX_MASK     (0xFFu << CZ_STATUS_CTX_SHIFT)

/* PWR_STATUS */
#define CZ_PWR_BANK_SHIFT      0u
#define CZ_PWR_BANK_MASK       (0xFFu << CZ_PWR_BANK_SHIFT)
#define CZ_PWR_UNIT_SHIFT      8u
#define CZ_PWR_UNIT_MASK       (0xFFu << CZ_PWR_UNIT_SHIFT)
#define CZ_PWR_CMD             (1u << 8)
#define CZ_PWR_META            (1u << 9)
#define CZ_PWR_HIZ             (1u << 10)
#define CZ_PWR_TILE            (1u << 11)
#define CZ_PWR_JOIN            (1u << 12)
#define CZ_PWR_DS              (1u << 13)
#define CZ_PWR_CLEAR           (1u << 14)
#define CZ_PWR_AXI             (1u << 15)

/* IRQ_STATUS and IRQ_ENABLE */
#define CZ_IRQ_FENCE           (1u << 0)
#define CZ_IRQ_AXI_ERR         (1u << 1)
#define CZ_IRQ_CMD_ERR         (1u << 2)
#define CZ_IRQ_QUERY           (1u << 3)

/* CMD_ERR_INFO */
#define CZ_CMD_ERR_OPCODE(v)   ((v) & 0xFFu)
#define CZ_CMD_ERR_CODE(v)     (((v) >> 8) & 0xFu)
#define CZ_CMD_ERR_VALID       (1u << 31)

#define CZ_CERR_NONE           0u
#define CZ_CERR_OPCODE         1u
#define CZ_CERR_RESERVED       2u
#define CZ_CERR_FIELD          3u
#define CZ_CERR_NO_SURFACE     4u
#define CZ_CERR_UNSUPPORTED    5u
#define CZ_CERR_OVERFLOW       6u

/* AXI_ERR_INFO */
#define CZ_AXI_ERR_STREAM(v)   ((v) & 0xFu)
#define CZ_AXI_ERR_WRITE       (1u << 4)
#define CZ_AXI_ERR_RESP(v)     (((v) >> 5) & 0x3u)
#define CZ_AXI_ERR_VALID       (1u << 31)

#define CZ_STREAM_TILE         0u
#define CZ_STREAM_META         1u
#define CZ_STREAM_CLEAR        2u
#define CZ_STREAM_QUERY        3u

/* Performance counters */
#define CZ_PERF_TILES_IN       0u
#define CZ_PERF_TILES_REJECT   1u
#define CZ_PERF_TILES_ACCEPT   2u
#define CZ_PERF_TILES_FINE     3u
#define CZ_PERF_PACKETS        4u
#define CZ_PERF_SAMPLES_TEST   5u
#define CZ_PERF_SAMPLES_PASS   6u
#define CZ_PERF_QUADS_LATE     7u
#define CZ_PERF_BUSY_CYCLES    8u
#define CZ_PERF_STALL_CYCLES   9u
#define CZ_PERF_RD_BYTES_TILE  10u
#define CZ_PERF_WR_BYTES_TILE  11u
#define CZ_PERF_RD_BYTES_META  12u
#define CZ_PERF_WR_BYTES_META  13u
#define CZ_PERF_RD_BYTES_CLR   14u
#define CZ_PERF_WR_BYTES_CLR   15u
#define CZ_PERF_WR_BYTES_QRY   16u
#define CZ_PERF_COUNT          17u

/* Command FIFO */
#define CZ_CMD_FIFO_DEPTH      64u

/* Opcodes, header bits [31:24] */
#define CZ_OP_NOP               0x00u
#define CZ_OP_SET_DEPTH_SURFACE 0x01u
#define CZ_OP_CLEAR_DEPTH       0x02u
#define CZ_OP_SET_DEPTH_STATE   0x03u
#define CZ_OP_DRAW_BEGIN        0x04u
#define CZ_OP_DECOMPRESS        0x05u
#define CZ_OP_RESUMMARIZE       0x06u
#define CZ_OP_QUERY_BEGIN       0x07u
#define CZ_OP_QUERY_END         0x08u
#define CZ_OP_FLUSH             0x09u
#define CZ_CMD_HEADER(op, fields) (((uint32_t)(op) << 24) | ((uint32_t)(fields) & 0xFFFFFFu))

/* Words per command */
#define CZ_LEN_NOP               1u
#define CZ_LEN_SET_DEPTH_SURFACE 7u
#define CZ_LEN_CLEAR_DEPTH       2u
#define CZ_LEN_SET_DEPTH_STATE   9u
#define CZ_LEN_DRAW_BEGIN        1u
#define CZ_LEN_DECOMPRESS        1u
#define CZ_LEN_RESUMMARIZE       1u
#define CZ_LEN_QUERY_BEGIN       1u
#define CZ_LEN_QUERY_END         2u
#define CZ_LEN_FLUSH             2u

/* SET_DEPTH_SURFACE */
#define CZ_SURF_LAYERS(n)      (((uint32_t)(n) - 1u) & 0xFFu)
#define CZ_SURF_MSAA(log2m)    (((uint32_t)(log2m) & 0x3u) << 8)
#define CZ_SURF_FMT_D24        (0u << 10)
#define CZ_SURF_FMT_D32F       (1u << 10)
#define CZ_SURF_BASE(addr)     ((uint32_t)(((uint64_t)(addr) >> 12) & 0x0FFFFFFFu))
#define CZ_SURF_SIZE(w, h)     (((uint32_t)(w) & 0x1FFFu) | (((uint32_t)(h) & 0x1FFFu) << 16))

/* CLEAR_DEPTH */
#define CZ_CLEAR_DEPTH_EN      (1u << 0)
#define CZ_CLEAR_STENCIL_EN    (1u << 1)
#define CZ_CLEAR_STENCIL(v)    (((uint32_t)(v) & 0xFFu) << 8)

/* SET_DEPTH_STATE */
#define CZ_STATE_FUNC(f)       ((uint32_t)(f) & 0x7u)
#define CZ_STATE_DEPTH_WRITE   (1u << 3)
#define CZ_STATE_BOUNDS        (1u << 4)
#define CZ_STATE_CLAMP         (1u << 5)
#define CZ_STATE_STENCIL       (1u << 6)
#define CZ_STENCIL_FACE(func, fail, zfail, pass, ref) \
  (((uint32_t)(func) & 0x7u) | (((uint32_t)(fail) & 0x7u) << 3) | \
   (((uint32_t)(zfail) & 0x7u) << 6) | (((uint32_t)(pass) & 0x7u) << 9) | \
   (((uint32_t)(ref) & 0xFFu) << 16))
#define CZ_STENCIL_MASKS(read, write) (((uint32_t)(read) & 0xFFu) | (((uint32_t)(write) & 0xFFu) << 8))

/* DRAW_BEGIN */
#define CZ_DRAW_ID(id)         ((uint32_t)(id) & 0xFFu)
#define CZ_DRAW_LATE_Z         (1u << 8)
#define CZ_DRAW_DEPTH_EXPORT   (1u << 9)

/* Compare functions */
#define CZ_CMP_NEVER           0u
#define CZ_CMP_LESS            1u
#define CZ_CMP_EQUAL           2u
#define CZ_CMP_LEQUAL          3u
#define CZ_CMP_GREATER         4u
#define CZ_CMP_NOTEQUAL        5u
#define CZ_CMP_GEQUAL          6u
#define CZ_CMP_ALWAYS          7u

/* Stencil operations */
#define CZ_SOP_KEEP            0u
#define CZ_SOP_ZERO            1u
#define CZ_SOP_REPLACE         2u
#define CZ_SOP_INCR_SAT        3u
#define CZ_SOP_DECR_SAT        4u
#define CZ_SOP_INVERT          5u
#define CZ_SOP_INCR_WRAP       6u
#define CZ_SOP_DECR_WRAP       7u

/* Metadata entry */
#define CZ_META_ZMIN(e)        ((uint32_t)((e) & 0xFFFFFFu))
#define CZ_META_ZMAX(e)        ((uint32_t)(((e) >> 24) & 0xFFFFFFu))
#define CZ_META_STATE(e, s)    ((uint32_t)(((e) >> (48 + 2 * (s))) & 0x3u))
#define CZ_META_STENCIL_CLEARED(e) ((uint32_t)(((e) >> 56) & 0x1u))
#define CZ_BLK_CLEARED         0u
#define CZ_BLK_QUARTER         1u
#define CZ_BLK_HALF            2u
#define CZ_BLK_RAW             3u

#endif
