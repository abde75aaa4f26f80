#include <string.h>
#include "svdpi.h"
#include "../../../include/cz_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

struct cz_named { const char *name; unsigned value; };

static const struct cz_named cz_values[] = {
  {"RegId", CZ_REG_ID}, {"RegStatus", CZ_REG_STATUS}, {"RegCmdPush", CZ_REG_CMD_PUSH},
  {"RegCmdSpace", CZ_REG_CMD_SPACE}, {"RegIrqStatus", CZ_REG_IRQ_STATUS},
  {"RegIrqEnable", CZ_REG_IRQ_ENABLE}, {"RegFence", CZ_REG_FENCE},
  {"RegCmdErrInfo", CZ_REG_CMD_ERR_INFO}, {"RegCmdErrCount", CZ_REG_CMD_ERR_COUNT},
  {"RegAxiErrInfo", CZ_REG_AXI_ERR_INFO}, {"RegAxiErrAddrLo", CZ_REG_AXI_ERR_ADDR_LO},
  {"RegAxiErrAddrHi", CZ_REG_AXI_ERR_ADDR_HI}, {"RegAxiErrCount", CZ_REG_AXI_ERR_COUNT},
  {"RegQueryDone", CZ_REG_QUERY_DONE}, {"RegPwrStatus", CZ_REG_PWR_STATUS},
  {"RegPerfBase", CZ_REG_PERF(0)}, {"RegPerfClear", CZ_REG_PERF_CLEAR},
  {"IdValue", CZ_ID_VALUE}, {"CmdFifoDepth", CZ_CMD_FIFO_DEPTH},
  {"IrqFence", 0}, {"IrqAxiErr", 1}, {"IrqCmdErr", 2}, {"IrqQuery", 3},
  {"IrqFenceBit", CZ_IRQ_FENCE}, {"IrqAxiErrBit", CZ_IRQ_AXI_ERR},
  {"IrqCmdErrBit", CZ_IRQ_CMD_ERR}, {"IrqQueryBit", CZ_IRQ_QUERY},
  {"PwrBankShift", CZ_PWR_BANK_SHIFT}, {"PwrUnitShift", CZ_PWR_UNIT_SHIFT},
  {"PwrBankMask", CZ_PWR_BANK_MASK}, {"PwrUnitMask", CZ_PWR_UNIT_MASK},
  {"PWR_CMD", CZ_PWR_CMD}, {"PWR_META", CZ_PWR_META}, {"PWR_HIZ", CZ_PWR_HIZ},
  {"PWR_TILE", CZ_PWR_TILE}, {"PWR_JOIN", CZ_PWR_JOIN}, {"PWR_DS", CZ_PWR_DS},
  {"PWR_CLEAR", CZ_PWR_CLEAR}, {"PWR_AXI", CZ_PWR_AXI},
  {"CERR_OPCODE", CZ_CERR_OPCODE}, {"CERR_RESERVED", CZ_CERR_RESERVED},
  {"CERR_FIELD", CZ_CERR_FIELD}, {"CERR_NO_SURFACE", CZ_CERR_NO_SURFACE},
  {"CERR_UNSUPPORTED", CZ_CERR_UNSUPPORTED}, {"CERR_OVERFLOW", CZ_CERR_OVERFLOW},
  {"STR_TILE", CZ_STREAM_TILE}, {"STR_META", CZ_STREAM_META},
  {"STR_CLEAR", CZ_STREAM_CLEAR}, {"STR_QUERY", CZ_STREAM_QUERY},
  {"PERF_TILES_IN", CZ_PERF_TILES_IN}, {"PERF_TILES_REJECT", CZ_PERF_TILES_REJECT},
  {"PERF_TILES_ACCEPT", CZ_PERF_TILES_ACCEPT}, {"PERF_TILES_FINE", CZ_PERF_TILES_FINE},
  {"PERF_PACKETS", CZ_PERF_PACKETS}, {"PERF_SAMPLES_TEST", CZ_PERF_SAMPLES_TEST},
  {"PERF_SAMPLES_PASS", CZ_PERF_SAMPLES_PASS}, {"PERF_QUADS_LATE", CZ_PERF_QUADS_LATE},
  {"PERF_BUSY_CYCLES", CZ_PERF_BUSY_CYCLES}, {"PERF_STALL_CYCLES", CZ_PERF_STALL_CYCLES},
  {"PERF_RD_BYTES_TILE", CZ_PERF_RD_BYTES_TILE}, {"PERF_WR_BYTES_TILE", CZ_PERF_WR_BYTES_TILE},
  {"PERF_RD_BYTES_META", CZ_PERF_RD_BYTES_META}, {"PERF_WR_BYTES_META", CZ_PERF_WR_BYTES_META},
  {"PERF_RD_BYTES_CLR", CZ_PERF_RD_BYTES_CLR}, {"PERF_WR_BYTES_CLR", CZ_PERF_WR_BYTES_CLR},
  {"PERF_WR_BYTES_QRY", CZ_PERF_WR_BYTES_QRY}, {"NumPerf", CZ_PERF_COUNT},
  {"OP_NOP", CZ_OP_NOP}, {"OP_SET_DEPTH_SURFACE", CZ_OP_SET_DEPTH_SURFACE},
  {"OP_CLEAR_DEPTH", CZ_OP_CLEAR_DEPTH}, {"OP_SET_DEPTH_STATE", CZ_OP_SET_DEPTH_STATE},
  {"OP_DRAW_BEGIN", CZ_OP_DRAW_BEGIN}, {"OP_DECOMPRESS", CZ_OP_DECOMPRESS},
  {"OP_RESUMMARIZE", CZ_OP_RESUMMARIZE}, {"OP_QUERY_BEGIN", CZ_OP_QUERY_BEGIN},
  {"OP_QUERY_END", CZ_OP_QUERY_END}, {"OP_FLUSH", CZ_OP_FLUSH},
  {"LenNop", CZ_LEN_NOP}, {"LenSetDepthSurface", CZ_LEN_SET_DEPTH_SURFACE},
  {"LenClearDepth", CZ_LEN_CLEAR_DEPTH}, {"LenSetDepthState", CZ_LEN_SET_DEPTH_STATE},
  {"LenDrawBegin", CZ_LEN_DRAW_BEGIN}, {"LenDecompress", CZ_LEN_DECOMPRESS},
  {"LenResummarize", CZ_LEN_RESUMMARIZE}, {"LenQueryBegin", CZ_LEN_QUERY_BEGIN},
  {"LenQueryEnd", CZ_LEN_QUERY_END}, {"LenFlush", CZ_LEN_FLUSH},
  {"CMP_NEVER", CZ_CMP_NEVER}, {"CMP_LESS", CZ_CMP_LESS}, {"CMP_EQUAL", CZ_CMP_EQUAL},
  {"CMP_LEQUAL", CZ_CMP_LEQUAL}, {"CMP_GREATER", CZ_CMP_GREATER},
  {"CMP_NOTEQUAL", CZ_CMP_NOTEQUAL}, {"CMP_GEQUAL", CZ_CMP_GEQUAL},
  {"CMP_ALWAYS", CZ_CMP_ALWAYS},
  {"SOP_KEEP", CZ_SOP_KEEP}, {"SOP_ZERO", CZ_SOP_ZERO}, {"SOP_REPLACE", CZ_SOP_REPLACE},
  {"SOP_INCR_SAT", CZ_SOP_INCR_SAT}, {"SOP_DECR_SAT", CZ_SOP_DECR_SAT},
  {"SOP_INVERT", CZ_SOP_INVERT}, {"SOP_INCR_WRAP", CZ_SOP_INCR_WRAP},
  {"SOP_DECR_WRAP", CZ_SOP_DECR_WRAP},
  {"BLK_CLEARED", CZ_BLK_CLEARED}, {"BLK_QUARTER", CZ_BLK_QUARTER},
  {"BLK_HALF", CZ_BLK_HALF}, {"BLK_RAW", CZ_BLK_RAW},
  {"FieldStateDepthWrite", CZ_STATE_DEPTH_WRITE}, {"FieldStateBounds", CZ_STATE_BOUNDS},
  {"FieldStateClamp", CZ_STATE_CLAMP}, {"FieldStateStencil", CZ_STATE_STENCIL},
  {"FieldDrawLateZ", CZ_DRAW_LATE_Z}, {"FieldDrawExport", CZ_DRAW_DEPTH_EXPORT},
};

int cz_header_lookup(const char *name, unsigned *value) {
  for (unsigned i = 0; i < sizeof(cz_values) / sizeof(cz_values[0]); i++) {
    if (strcmp(cz_values[i].name, name) == 0) {
      *value = cz_values[i].value;
      return 1;
    }
  }
  return 0;
}

/* Metadata field extraction through the header macros */
unsigned cz_header_meta_field(unsigned long long entry, int field, int block) {
  switch (field) {
    case 0: return CZ_META_ZMIN(entry);
    case 1: return CZ_META_ZMAX(entry);
    case 2: return CZ_META_STATE(entry, block);
    default: return CZ_META_STENCIL_CLEARED(entry);
  }
}

#ifdef __cplusplus
}
#endif
