/* Register map of the C header for the testbench */

#include <string.h>

#include "../../sw/oph_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

struct oph_name_value {
  const char *name;
  long value;
};

/* Plain registers */
static const struct oph_name_value oph_registers[] = {
    {"ID", OPH_ID},
    {"VERSION", OPH_VERSION},
    {"GEOMETRY", OPH_GEOMETRY},
    {"LATENCY", OPH_LATENCY},
    {"CTRL", OPH_CTRL},
    {"STATUS", OPH_STATUS},
    {"LOAD_ADDR_LO", OPH_LOAD_ADDR_LO},
    {"LOAD_ADDR_HI", OPH_LOAD_ADDR_HI},
    {"LOAD_CTRL", OPH_LOAD_CTRL},
    {"LOAD_STATUS", OPH_LOAD_STATUS},
    {"LOAD_CRC", OPH_LOAD_CRC},
    {"LOAD_CYCLES", OPH_LOAD_CYCLES},
    {"IRQ_STATUS", OPH_IRQ_STATUS},
    {"IRQ_ENABLE", OPH_IRQ_ENABLE},
    {"UE_STATUS", OPH_UE_STATUS},
    {"UE_WHERE", OPH_UE_WHERE},
    {"UE_SEQ", OPH_UE_SEQ},
    {"COUNT_CLEAR", OPH_COUNT_CLEAR},
    {"NEXT_SEQ", OPH_NEXT_SEQ},
    {"SWAP_SEQ", OPH_SWAP_SEQ},
    {"SWAP_CTRL", OPH_SWAP_CTRL},
    {"SWAP_STATUS", OPH_SWAP_STATUS},
    {"SWAP_LAST_SEQ", OPH_SWAP_LAST_SEQ},
    {"SCRUB_CTRL", OPH_SCRUB_CTRL},
    {"SCRUB_STATUS", OPH_SCRUB_STATUS},
    {"ECC_INJECT_WHERE", OPH_ECC_INJECT_WHERE},
    {"ECC_INJECT_BITS", OPH_ECC_INJECT_BITS},
    {"ECC_INJECT_CTRL", OPH_ECC_INJECT_CTRL},
    {"ECC_INJECT_STATUS", OPH_ECC_INJECT_STATUS},
    {"CE_STATUS", OPH_CE_STATUS},
    {"CE_WHERE", OPH_CE_WHERE},
    {"CE_SEQ", OPH_CE_SEQ},
    {"SCRUB_LOG_STATUS", OPH_SCRUB_LOG_STATUS},
    {"SCRUB_LOG_WHERE", OPH_SCRUB_LOG_WHERE},
    {"FENCE_CTRL", OPH_FENCE_CTRL},
    {"FENCE_STATUS", OPH_FENCE_STATUS},
    {"COPY_STATUS", OPH_COPY_STATUS},
    {"HIST_CTRL", OPH_HIST_CTRL},
    {"HIST_STATUS", OPH_HIST_STATUS},
    {"HIST_EVENTS", OPH_HIST_EVENTS},
    {"HIST_PAGE", OPH_HIST_PAGE},
};

/* Field masks in register position */
static const struct oph_name_value oph_fields[] = {
    {"CTRL.HOLD", OPH_CTRL_HOLD},
    {"STATUS.MODEL_VALID", OPH_STATUS_MODEL_VALID},
    {"STATUS.LOAD_BUSY", OPH_STATUS_LOAD_BUSY},
    {"STATUS.INGEST_CLOSED", OPH_STATUS_INGEST_CLOSED},
    {"STATUS.ACTIVE_BANK", OPH_STATUS_ACTIVE_BANK},
    {"STATUS.BANK_VALID", OPH_STATUS_BANK_VALID_MASK},
    {"LOAD_CTRL.START", OPH_LOAD_CTRL_START},
    {"LOAD_CTRL.SHADOW", OPH_LOAD_CTRL_SHADOW},
    {"LOAD_STATUS.ERR_CODE", OPH_LOAD_STATUS_ERR_CODE_MASK},
    {"LOAD_STATUS.DONE", OPH_LOAD_STATUS_DONE},
    {"LOAD_STATUS.ERROR", OPH_LOAD_STATUS_ERROR},
    {"LOAD_STATUS.BANK", OPH_LOAD_STATUS_BANK},
    {"LOAD_STATUS.START_IGNORED", OPH_LOAD_STATUS_START_IGNORED},
    {"LOAD_STATUS.RB_FAIL", OPH_LOAD_STATUS_RB_FAIL_MASK},
    {"UE_STATUS.VALID", OPH_UE_STATUS_VALID},
    {"UE_STATUS.OVERFLOW", OPH_UE_STATUS_OVERFLOW},
    {"UE_STATUS.SYNDROME", OPH_UE_STATUS_SYNDROME_MASK},
    {"UE_WHERE.ENGINE", OPH_WHERE_ENGINE_MASK},
    {"UE_WHERE.BANK", OPH_WHERE_BANK_MASK},
    {"UE_WHERE.LANE", OPH_WHERE_LANE_MASK},
    {"UE_WHERE.MEMORY", OPH_WHERE_MEMORY_MASK},
    {"UE_WHERE.ADDRESS", OPH_WHERE_ADDRESS_MASK},
    {"CE_STATUS.VALID", OPH_LOG_STATUS_VALID},
    {"CE_STATUS.OVERFLOW", OPH_LOG_STATUS_OVERFLOW},
    {"CE_STATUS.SYNDROME", OPH_LOG_STATUS_SYNDROME_MASK},
    {"SCRUB_LOG_STATUS.VALID", OPH_LOG_STATUS_VALID},
    {"SCRUB_LOG_STATUS.OVERFLOW", OPH_LOG_STATUS_OVERFLOW},
    {"SCRUB_LOG_STATUS.UE", OPH_LOG_STATUS_UE},
    {"SCRUB_LOG_STATUS.SYNDROME", OPH_LOG_STATUS_SYNDROME_MASK},
    {"SCRUB_CTRL.ENABLE", OPH_SCRUB_CTRL_ENABLE},
    {"SCRUB_CTRL.INTERVAL", OPH_SCRUB_CTRL_INTERVAL_MASK},
    {"SCRUB_STATUS.BANK_UE", OPH_SCRUB_STATUS_BANK_UE_MASK},
    {"ECC_INJECT_BITS.FIRST", OPH_ECC_INJECT_BITS_FIRST_MASK},
    {"ECC_INJECT_BITS.SECOND", OPH_ECC_INJECT_BITS_SECOND_MASK},
    {"ECC_INJECT_BITS.TWO", OPH_ECC_INJECT_BITS_TWO},
    {"ECC_INJECT_CTRL.GO", OPH_ECC_INJECT_CTRL_GO},
    {"ECC_INJECT_CTRL.CANCEL", OPH_ECC_INJECT_CTRL_CANCEL},
    {"ECC_INJECT_STATUS.STATE", OPH_ECC_INJECT_STATUS_STATE_MASK},
    {"IRQ.LOAD_DONE", OPH_IRQ_LOAD_DONE},
    {"IRQ.LOAD_ERR", OPH_IRQ_LOAD_ERR},
    {"IRQ.ECC_UE", OPH_IRQ_ECC_UE},
    {"IRQ.ECC_CE", OPH_IRQ_ECC_CE},
    {"IRQ.REC_DROP", OPH_IRQ_REC_DROP},
    {"IRQ.OVERRUN", OPH_IRQ_OVERRUN},
    {"IRQ.FRAMING", OPH_IRQ_FRAMING},
    {"IRQ.REJECT", OPH_IRQ_REJECT},
    {"IRQ.SWAP_DONE", OPH_IRQ_SWAP_DONE},
    {"IRQ.SWAP_ERR", OPH_IRQ_SWAP_ERR},
    {"IRQ.FENCE", OPH_IRQ_FENCE},
    {"IRQ.FENCE_ERR", OPH_IRQ_FENCE_ERR},
    {"FENCE_CTRL.FENCE", OPH_FENCE_CTRL_FENCE_MASK},
    {"FENCE_CTRL.AUTO", OPH_FENCE_CTRL_AUTO},
    {"FENCE_STATUS.FENCED", OPH_FENCE_STATUS_FENCED_MASK},
    {"FENCE_STATUS.BUSY", OPH_FENCE_STATUS_BUSY_MASK},
    {"FENCE_STATUS.HALF_RATE", OPH_FENCE_STATUS_HALF_RATE},
    {"FENCE_STATUS.REFUSED", OPH_FENCE_STATUS_REFUSED},
    {"FENCE_STATUS.AUTO_FENCED", OPH_FENCE_STATUS_AUTO_FENCED},
    {"FENCE_STATUS.AUTO_ENGINE", OPH_FENCE_STATUS_AUTO_ENGINE},
    {"COPY_STATUS.COPY_VALID", OPH_COPY_STATUS_COPY_VALID_MASK},
    {"COPY_STATUS.BANK_UE", OPH_COPY_STATUS_BANK_UE_MASK},
    {"HIST_CTRL.ENABLE", OPH_HIST_CTRL_ENABLE},
    {"HIST_CTRL.MODE", OPH_HIST_CTRL_MODE_ALL},
    {"HIST_CTRL.BANKS", OPH_HIST_CTRL_BANKS_MASK},
    {"HIST_CTRL.CLEAR", OPH_HIST_CTRL_CLEAR},
    {"HIST_STATUS.CLEARING", OPH_HIST_STATUS_CLEARING},
    {"HIST_STATUS.SATURATED", OPH_HIST_STATUS_SATURATED},
    {"HIST_PAGE.CLASS", OPH_HIST_PAGE_CLASS_MASK},
    {"HIST_PAGE.REGION", OPH_HIST_PAGE_REGION_MASK},
    {"SWAP_CTRL.ARM", OPH_SWAP_CTRL_ARM},
    {"SWAP_CTRL.CANCEL", OPH_SWAP_CTRL_CANCEL},
    {"SWAP_STATUS.ARMED", OPH_SWAP_STATUS_ARMED},
    {"SWAP_STATUS.DONE", OPH_SWAP_STATUS_DONE},
    {"SWAP_STATUS.REFUSED", OPH_SWAP_STATUS_REFUSED},
    {"THRESH.VALUE", OPH_THRESH_MASK},
    {"LATENCY.L", OPH_LATENCY_L_MASK},
};

static long oph_lookup(const struct oph_name_value *table, size_t size, const char *name,
                       long missing) {
  for (size_t i = 0; i < size; i++) {
    if (strcmp(table[i].name, name) == 0) return table[i].value;
  }
  return missing;
}

int oph_reg(const char *name) {
  return (int)oph_lookup(oph_registers, sizeof oph_registers / sizeof oph_registers[0], name,
                         -1);
}

/* Indexed registers: counters, scrub positions and sweeps, class enables, codes and thresholds */
int oph_reg_at(const char *name, int i, int j) {
  if (strcmp(name, "COUNTER") == 0) return (int)OPH_COUNT(i);
  if (strcmp(name, "SCRUB_POSITION") == 0) return (int)OPH_SCRUB_POSITION(i);
  if (strcmp(name, "SCRUB_SWEEPS") == 0) return (int)OPH_SCRUB_SWEEPS(i);
  if (strcmp(name, "CLASS_EN") == 0) return (int)OPH_CLASS_EN(i);
  if (strcmp(name, "CODE") == 0) return (int)OPH_CODE(i);
  if (strcmp(name, "THRESH") == 0) return (int)OPH_THRESH(i, j);
  if (strcmp(name, "HIST_BASE") == 0) return (int)OPH_HIST_BASE(i);
  if (strcmp(name, "HIST_SHIFT") == 0) return (int)OPH_HIST_SHIFT(i);
  if (strcmp(name, "HIST_BIN") == 0) return (int)OPH_HIST_BIN(i);
  return -1;
}

/* Decision registers of bank b */
int oph_bank_reg_at(const char *name, int b, int i, int j) {
  if (strcmp(name, "CLASS_EN") == 0) return (int)OPH_CLASS_EN_BANK(b, i);
  if (strcmp(name, "CODE") == 0) return (int)OPH_CODE_BANK(b, i);
  if (strcmp(name, "THRESH") == 0) return (int)OPH_THRESH_BANK(b, i, j);
  return -1;
}

int oph_field(const char *name) {
  return (int)oph_lookup(oph_fields, sizeof oph_fields / sizeof oph_fields[0], name, 0);
}

#ifdef __cplusplus
}
#endif
