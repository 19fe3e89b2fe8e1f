#include <string.h>

#include "../../sw/gv_msm_regs.h"

struct reg_entry {
  const char *name;
  unsigned value;
};

static const struct reg_entry reg_table[] = {
    {"ID", GV_REG_ID},
    {"VERSION", GV_REG_VERSION},
    {"PARAM0", GV_REG_PARAM0},
    {"PARAM1", GV_REG_PARAM1},
    {"CTRL", GV_REG_CTRL},
    {"STATUS", GV_REG_STATUS},
    {"DRING_BASE_LO", GV_REG_DRING_BASE_LO},
    {"DRING_BASE_HI", GV_REG_DRING_BASE_HI},
    {"CRING_BASE_LO", GV_REG_CRING_BASE_LO},
    {"CRING_BASE_HI", GV_REG_CRING_BASE_HI},
    {"RING_LOG2", GV_REG_RING_LOG2},
    {"RING_HEAD", GV_REG_RING_HEAD},
    {"RING_TAIL", GV_REG_RING_TAIL},
    {"IRQ_STATUS", GV_REG_IRQ_STATUS},
    {"IRQ_ENABLE", GV_REG_IRQ_ENABLE},
    {"CNT_ECC_CORR", GV_REG_CNT_ECC_CORR},
    {"CNT_ECC_UNCORR", GV_REG_CNT_ECC_UNCORR},
    {"CNT_RETRY", GV_REG_CNT_RETRY},
    {"CNT_PFAULT", GV_REG_CNT_PFAULT},
    {"CNT_RECHECK", GV_REG_CNT_RECHECK},
    {"PERF_BUSY_LO", GV_REG_PERF_BUSY_LO},
    {"PERF_ADDS_LO", GV_REG_PERF_ADDS_LO},
    {"PERF_BATCHES", GV_REG_PERF_BATCHES},
    {"PERF_SLOTS_LO", GV_REG_PERF_SLOTS_LO},
    {"PERF_SLOTS_HI", GV_REG_PERF_SLOTS_HI},
    {"ID_VALUE", GV_ID_VALUE},
    {"VERSION_VALUE", GV_VERSION_VALUE},
    {"PARAM0_FIELD_BITS_SHIFT", GV_PARAM0_FIELD_BITS_SHIFT},
    {"PARAM0_FIELD_BITS_MASK", GV_PARAM0_FIELD_BITS_MASK},
    {"PARAM0_WINDOW_BITS_SHIFT", GV_PARAM0_WINDOW_BITS_SHIFT},
    {"PARAM0_WINDOW_BITS_MASK", GV_PARAM0_WINDOW_BITS_MASK},
    {"PARAM0_NUM_WINDOWS_SHIFT", GV_PARAM0_NUM_WINDOWS_SHIFT},
    {"PARAM0_NUM_WINDOWS_MASK", GV_PARAM0_NUM_WINDOWS_MASK},
    {"PARAM1_BATCH_MAX_SHIFT", GV_PARAM1_BATCH_MAX_SHIFT},
    {"PARAM1_BATCH_MAX_MASK", GV_PARAM1_BATCH_MAX_MASK},
    {"PARAM1_SCALAR_BITS_SHIFT", GV_PARAM1_SCALAR_BITS_SHIFT},
    {"PARAM1_SCALAR_BITS_MASK", GV_PARAM1_SCALAR_BITS_MASK},
    {"CTRL_ENABLE", GV_CTRL_ENABLE},
    {"CTRL_ABORT", GV_CTRL_ABORT},
    {"STATUS_BUSY", GV_STATUS_BUSY},
    {"STATUS_PFAULT", GV_STATUS_PFAULT},
    {"STATUS_WERR", GV_STATUS_WERR},
    {"STATUS_HALTED", GV_STATUS_HALTED},
    {"IRQ_DONE", GV_IRQ_DONE},
    {"IRQ_ERROR", GV_IRQ_ERROR},
    {"IRQ_PFAULT", GV_IRQ_PFAULT},
    {"IRQ_WERR", GV_IRQ_WERR},
    {"REC_BYTES", GV_REC_BYTES},
    {"DESC_BYTES", GV_DESC_BYTES},
    {"ST_OK", GV_ST_OK},
    {"ST_PERM_FAULT", GV_ST_PERM_FAULT},
    {"REC_RETRIES", GV_REC_RETRIES},
};

#ifdef __cplusplus
extern "C" unsigned int gv_tb_reg(const char *name);
#endif

/* Unknown names return all ones, which the testbench refuses. */
unsigned int gv_tb_reg(const char *name) {
  for (unsigned i = 0; i < sizeof(reg_table) / sizeof(reg_table[0]); i++) {
    if (strcmp(reg_table[i].name, name) == 0) return reg_table[i].value;
  }
  return 0xFFFFFFFFu;
}
