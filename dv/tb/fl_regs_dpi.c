/* Register map as software sees it, for the register tests */
#include <string.h>

#include "../../include/fl_amo_regs.h"

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

struct fl_reg_entry {
  const char *name;
  unsigned offset;
};

static const struct fl_reg_entry fl_regs[] = {
  {"ID", FL_AMO_ID_OFFSET},
  {"VERSION", FL_AMO_VERSION_OFFSET},
  {"FEATURES", FL_AMO_FEATURES_OFFSET},
  {"CTRL", FL_AMO_CTRL_OFFSET},
  {"FTZ", FL_AMO_FTZ_OFFSET},
  {"DRAIN_FLAGS", FL_AMO_DRAIN_FLAGS_OFFSET},
  {"STICKY_SEL", FL_AMO_STICKY_SEL_OFFSET},
  {"STICKY", FL_AMO_STICKY_OFFSET},
  {"ERR_STATUS", FL_AMO_ERR_STATUS_OFFSET},
  {"ERR_INFO", FL_AMO_ERR_INFO_OFFSET},
  {"ERR_LINE_LO", FL_AMO_ERR_LINE_LO_OFFSET},
  {"ERR_LINE_HI", FL_AMO_ERR_LINE_HI_OFFSET},
  {"ERR_COUNT", FL_AMO_ERR_COUNT_OFFSET},
  {"IRQ_ENABLE", FL_AMO_IRQ_ENABLE_OFFSET},
  {"CNT_COMMIT", FL_AMO_CNT_COMMIT_OFFSET},
  {"CNT_RETRY", FL_AMO_CNT_RETRY_OFFSET},
  {"CNT_ACQUIRE", FL_AMO_CNT_ACQUIRE_OFFSET},
  {"CNT_RECALL", FL_AMO_CNT_RECALL_OFFSET},
  {"CNT_EVICT", FL_AMO_CNT_EVICT_OFFSET},
  {"CNT_NOTICE", FL_AMO_CNT_NOTICE_OFFSET},
  {"CNT_DRAIN", FL_AMO_CNT_DRAIN_OFFSET},
  {"CNT_BAR_WAKE", FL_AMO_CNT_BAR_WAKE_OFFSET},
  {"CNT_MON_WAKE", FL_AMO_CNT_MON_WAKE_OFFSET},
  {"CNT_BROADCAST", FL_AMO_CNT_BROADCAST_OFFSET},
};

/* Offset of a register by name, or -1 when the header does not define it */
int fl_reg_offset(const char *name) {
  for (unsigned i = 0; i < sizeof(fl_regs) / sizeof(fl_regs[0]); i++)
    if (strcmp(fl_regs[i].name, name) == 0) return (int)fl_regs[i].offset;
  return -1;
}

/* Identification and reset values the header promises */
unsigned fl_reg_id_value(void) { return FL_AMO_ID_VALUE; }
unsigned fl_reg_version_value(void) { return FL_AMO_VERSION_VALUE; }
unsigned fl_reg_ctrl_reset(void) { return FL_AMO_CTRL_RESET; }

#ifdef __cplusplus
}
#endif
