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
    {"PERR_STATUS", OPH_PERR_STATUS},
    {"PERR_WHERE", OPH_PERR_WHERE},
    {"PERR_SEQ", OPH_PERR_SEQ},
    {"COUNT_CLEAR", OPH_COUNT_CLEAR},
    {"NEXT_SEQ", OPH_NEXT_SEQ},
    {"SWAP_SEQ", OPH_SWAP_SEQ},
    {"SWAP_CTRL", OPH_SWAP_CTRL},
    {"SWAP_STATUS", OPH_SWAP_STATUS},
    {"SWAP_LAST_SEQ", OPH_SWAP_LAST_SEQ},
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
    {"PERR_STATUS.VALID", OPH_PERR_STATUS_VALID},
    {"PERR_STATUS.OVERFLOW", OPH_PERR_STATUS_OVERFLOW},
    {"PERR_WHERE.ENGINE", OPH_PERR_WHERE_ENGINE_MASK},
    {"PERR_WHERE.BANK", OPH_PERR_WHERE_BANK_MASK},
    {"PERR_WHERE.LANE", OPH_PERR_WHERE_LANE_MASK},
    {"PERR_WHERE.MEMORY", OPH_PERR_WHERE_MEMORY_MASK},
    {"PERR_WHERE.ADDRESS", OPH_PERR_WHERE_ADDRESS_MASK},
    {"IRQ.LOAD_DONE", OPH_IRQ_LOAD_DONE},
    {"IRQ.LOAD_ERR", OPH_IRQ_LOAD_ERR},
    {"IRQ.PARITY", OPH_IRQ_PARITY},
    {"IRQ.REC_DROP", OPH_IRQ_REC_DROP},
    {"IRQ.OVERRUN", OPH_IRQ_OVERRUN},
    {"IRQ.FRAMING", OPH_IRQ_FRAMING},
    {"IRQ.REJECT", OPH_IRQ_REJECT},
    {"IRQ.SWAP_DONE", OPH_IRQ_SWAP_DONE},
    {"IRQ.SWAP_ERR", OPH_IRQ_SWAP_ERR},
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

/* Indexed registers: counters, class enables, codes and thresholds */
int oph_reg_at(const char *name, int i, int j) {
  if (strcmp(name, "COUNTER") == 0) return (int)OPH_COUNT(i);
  if (strcmp(name, "CLASS_EN") == 0) return (int)OPH_CLASS_EN(i);
  if (strcmp(name, "CODE") == 0) return (int)OPH_CODE(i);
  if (strcmp(name, "THRESH") == 0) return (int)OPH_THRESH(i, j);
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
