#include <string.h>

#include "atl_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define REG_ROWS 256
#define FIELD_ROWS 512

typedef struct {
  const char *name;
  int index;
  long long offset;
} reg_row_t;

typedef struct {
  const char *reg;
  const char *name;
  int index;
  int lsb;
  unsigned long long mask;
} field_row_t;

typedef struct {
  const char *name;
  unsigned long long mask;
} named_mask_t;

typedef struct {
  const char *name;
  long long value;
} named_value_t;

static reg_row_t regs[REG_ROWS];
static field_row_t fields[FIELD_ROWS];
static int reg_count;
static int field_count;
static int table_full;
static int loaded;

static const named_mask_t causes[] = {
    {"SLOT_DONE", ATL_IRQ_SLOT_DONE},         {"DCI_FOUND", ATL_IRQ_DCI_FOUND},
    {"STATUS_AVAIL", ATL_IRQ_STATUS_AVAIL},   {"STREAM_ERR", ATL_IRQ_STREAM_ERR},
    {"TABLE_OVERRUN", ATL_IRQ_TABLE_OVERRUN}, {"HALF_REFUSED", ATL_IRQ_HALF_REFUSED},
    {"DESC_ERR", ATL_IRQ_DESC_ERR},           {"RESULT_ERR", ATL_IRQ_RESULT_ERR},
    {"FIFO_OVERFLOW", ATL_IRQ_FIFO_OVERFLOW}, {"BUDGET", ATL_IRQ_BUDGET},
};

static const named_value_t counters[] = {
    {"CNT_STREAM_ERR", ATL_CNT_STREAM_ERR},       {"CNT_START_REFUSED", ATL_CNT_START_REFUSED},
    {"CNT_HALF_REFUSED", ATL_CNT_HALF_REFUSED},   {"CNT_TABLE_OVERRUN", ATL_CNT_TABLE_OVERRUN},
    {"CNT_DESC_ERR", ATL_CNT_DESC_ERR},           {"CNT_INVALID", ATL_CNT_INVALID},
    {"CNT_LLR_MISSING", ATL_CNT_LLR_MISSING},     {"CNT_RESULT_ERR", ATL_CNT_RESULT_ERR},
    {"CNT_FIFO_OVERFLOW", ATL_CNT_FIFO_OVERFLOW}, {"CNT_BUDGET", ATL_CNT_BUDGET},
    {"CNT_ESCALATED", ATL_CNT_ESCALATED},         {"CNT_DCI_FOUND", ATL_CNT_DCI_FOUND},
    {"CNT_SLOTS_DONE", ATL_CNT_SLOTS_DONE},
};

static const named_value_t constants[] = {
    {"ID_VALUE", ATL_ID_VALUE},       {"RNTI_NUM", ATL_RNTI_NUM},
    {"CORESET_NUM", ATL_CORESET_NUM}, {"AL_NUM", ATL_AL_NUM},
    {"SS_NUM", ATL_SS_NUM},           {"TABLE_MAX", ATL_TABLE_MAX},
    {"STATUS_FIFO_DEPTH", ATL_STATUS_FIFO_DEPTH}, {"IRQ_ALL", ATL_IRQ_ALL},
};

#define ROWS(table) ((int)(sizeof(table) / sizeof(table[0])))

static void add_reg(const char *name, int index, long long offset) {
  if (reg_count == REG_ROWS) {
    table_full = 1;
    return;
  }
  regs[reg_count].name = name;
  regs[reg_count].index = index;
  regs[reg_count].offset = offset;
  reg_count++;
}

static void add_field(const char *reg, const char *name, int index, int lsb,
                      unsigned long long mask) {
  if (field_count == FIELD_ROWS) {
    table_full = 1;
    return;
  }
  fields[field_count].reg = reg;
  fields[field_count].name = name;
  fields[field_count].index = index;
  fields[field_count].lsb = lsb;
  fields[field_count].mask = mask;
  field_count++;
}

/* One-bit fields and plain masks carry no shift of their own */
static void add_bits(const char *reg, const char *name, unsigned long long mask) {
  int lsb = 0;
  while (lsb < 64 && !((mask >> lsb) & 1u)) lsb++;
  add_field(reg, name, 0, lsb, mask);
}

static void load(void) {
  int i;

  if (loaded) return;
  loaded = 1;

  /* REGISTERS */
  add_reg("ID", 0, ATL_ID);
  add_reg("CTRL", 0, ATL_CTRL);
  add_reg("STATUS", 0, ATL_STATUS);
  add_reg("SLOT_START", 0, ATL_SLOT_START);
  add_reg("IRQ_STATUS", 0, ATL_IRQ_STATUS);
  add_reg("IRQ_ENABLE", 0, ATL_IRQ_ENABLE);
  add_reg("STATUS_POP", 0, ATL_STATUS_POP);
  add_reg("NS_TABLE_ADDR_LO", 0, ATL_NS_TABLE_ADDR_LO);
  add_reg("NS_TABLE_ADDR_HI", 0, ATL_NS_TABLE_ADDR_HI);
  add_reg("NS_TABLE_COUNT", 0, ATL_NS_TABLE_COUNT);
  add_reg("NS_RESULT_ADDR_LO", 0, ATL_NS_RESULT_ADDR_LO);
  add_reg("NS_RESULT_ADDR_HI", 0, ATL_NS_RESULT_ADDR_HI);
  add_reg("NS_SLOT_CFG", 0, ATL_NS_SLOT_CFG);
  add_reg("NS_BUDGET", 0, ATL_NS_BUDGET);
  add_reg("NS_SS_LSIZE", 0, ATL_NS_SS_LSIZE);
  for (i = 0; i < (int)ATL_AL_NUM; i++) add_reg("NS_ESC_THRESHOLD", i, ATL_NS_ESC_THRESHOLD(i));
  for (i = 0; i < (int)ATL_RNTI_NUM; i++) add_reg("NS_RNTI", i, ATL_NS_RNTI(i));
  for (i = 0; i < (int)ATL_CORESET_NUM; i++) {
    add_reg("NS_CORESET_GEOM", i, ATL_NS_CORESET_GEOM(i));
    add_reg("NS_CORESET_SHIFT", i, ATL_NS_CORESET_SHIFT(i));
  }
  for (i = 0; i < ROWS(counters); i++) add_reg(counters[i].name, 0, counters[i].value);

  /* CTRL AND STATUS */
  add_bits("CTRL", "POLICY_DENY", ATL_CTRL_POLICY_DENY);
  add_field("STATUS", "CTX_BUSY", 0, ATL_STATUS_CTX_BUSY_SHIFT, ATL_STATUS_CTX_BUSY_MASK);
  add_field("STATUS", "HALF_SEALED", 0, ATL_STATUS_HALF_SEALED_SHIFT,
            ATL_STATUS_HALF_SEALED_MASK);
  add_bits("STATUS", "DEC_BUSY", ATL_STATUS_DEC_BUSY);
  add_field("STATUS", "FIFO_LEVEL", 0, ATL_STATUS_FIFO_LEVEL_SHIFT, ATL_STATUS_FIFO_LEVEL_MASK);
  add_field("STATUS", "SEQ", 0, ATL_STATUS_SEQ_SHIFT, ATL_STATUS_SEQ_MASK);
  add_bits("SLOT_START", "GO", ATL_SLOT_START_GO);

  /* INTERRUPT CAUSES */
  for (i = 0; i < ROWS(causes); i++) {
    add_bits("IRQ_STATUS", causes[i].name, causes[i].mask);
    add_bits("IRQ_ENABLE", causes[i].name, causes[i].mask);
  }

  /* STATUS WORD */
  add_field("STATUS_POP", "ENTRY", 0, ATL_SW_ENTRY_SHIFT, ATL_SW_ENTRY_MASK);
  add_field("STATUS_POP", "STATUS", 0, ATL_SW_STATUS_SHIFT, ATL_SW_STATUS_MASK);
  add_field("STATUS_POP", "RNTI_IDX", 0, ATL_SW_RNTI_IDX_SHIFT, ATL_SW_RNTI_IDX_MASK);
  add_field("STATUS_POP", "SEQ", 0, ATL_SW_SEQ_SHIFT, ATL_SW_SEQ_MASK);
  add_bits("STATUS_POP", "VALID", ATL_SW_VALID);

  /* NEXT-SLOT FIELDS */
  add_bits("NS_TABLE_ADDR_HI", "ADDR", ATL_NS_ADDR_HI_MASK);
  add_bits("NS_RESULT_ADDR_HI", "ADDR", ATL_NS_ADDR_HI_MASK);
  add_bits("NS_TABLE_COUNT", "COUNT", ATL_NS_TABLE_COUNT_MASK);
  add_bits("NS_SLOT_CFG", "HALF", ATL_NS_SLOT_CFG_HALF);
  add_bits("NS_SLOT_CFG", "ET", ATL_NS_SLOT_CFG_ET);
  add_bits("NS_SLOT_CFG", "ESC", ATL_NS_SLOT_CFG_ESC);
  add_bits("NS_BUDGET", "BUDGET", ATL_NS_BUDGET_MASK);
  for (i = 0; i < (int)ATL_SS_NUM; i++) {
    add_field("NS_SS_LSIZE", "LSIZE", i, ATL_NS_SS_LSIZE_SHIFT(i), ATL_NS_SS_LSIZE_MASK(i));
  }
  add_bits("NS_ESC_THRESHOLD", "L2", ATL_NS_ESC_THRESHOLD_MASK);
  add_field("NS_ESC_THRESHOLD", "L4", 0, ATL_NS_ESC_THRESHOLD_L4_SHIFT,
            ATL_NS_ESC_THRESHOLD_L4_MASK);
  add_field("NS_RNTI", "VALUE", 0, ATL_NS_RNTI_VALUE_SHIFT, ATL_NS_RNTI_VALUE_MASK);
  add_field("NS_RNTI", "EXPECTED", 0, ATL_NS_RNTI_EXPECTED_SHIFT, ATL_NS_RNTI_EXPECTED_MASK);
  add_field("NS_CORESET_GEOM", "STORE_BASE", 0, ATL_GEOM_STORE_BASE_SHIFT,
            ATL_GEOM_STORE_BASE_MASK);
  add_field("NS_CORESET_GEOM", "CCE_COUNT", 0, ATL_GEOM_CCE_COUNT_SHIFT, ATL_GEOM_CCE_COUNT_MASK);
  add_field("NS_CORESET_GEOM", "DURATION", 0, ATL_GEOM_DURATION_SHIFT, ATL_GEOM_DURATION_MASK);
  add_field("NS_CORESET_GEOM", "BUNDLE", 0, ATL_GEOM_BUNDLE_SHIFT, ATL_GEOM_BUNDLE_MASK);
  add_bits("NS_CORESET_GEOM", "INTERLEAVED", ATL_GEOM_INTERLEAVED);
  add_field("NS_CORESET_GEOM", "R", 0, ATL_GEOM_R_SHIFT, ATL_GEOM_R_MASK);
  add_bits("NS_CORESET_SHIFT", "SHIFT", ATL_CORESET_SHIFT_MASK);

  /* COUNTERS */
  for (i = 0; i < ROWS(counters); i++) add_bits(counters[i].name, "COUNT", ATL_CNT_MASK);
}

/* A full table reports no rows, so that the testbench fails instead of walking part of it */
int atl_hdr_reg_num(void) {
  load();
  return table_full ? -1 : reg_count;
}

const char *atl_hdr_reg_name(int row) {
  load();
  return row >= 0 && row < reg_count ? regs[row].name : "";
}

int atl_hdr_reg_index(int row) {
  load();
  return row >= 0 && row < reg_count ? regs[row].index : -1;
}

long long atl_hdr_reg_offset(int row) {
  load();
  return row >= 0 && row < reg_count ? regs[row].offset : -1;
}

int atl_hdr_find_reg(const char *name, int index) {
  int row;
  load();
  for (row = 0; row < reg_count; row++) {
    if (regs[row].index == index && strcmp(regs[row].name, name) == 0) return row;
  }
  return -1;
}

int atl_hdr_field_num(void) {
  load();
  return table_full ? -1 : field_count;
}

const char *atl_hdr_field_reg(int row) {
  load();
  return row >= 0 && row < field_count ? fields[row].reg : "";
}

const char *atl_hdr_field_name(int row) {
  load();
  return row >= 0 && row < field_count ? fields[row].name : "";
}

int atl_hdr_field_index(int row) {
  load();
  return row >= 0 && row < field_count ? fields[row].index : -1;
}

int atl_hdr_field_lsb(int row) {
  load();
  return row >= 0 && row < field_count ? fields[row].lsb : -1;
}

int atl_hdr_field_width(int row) {
  unsigned long long mask;
  int width = 0;
  load();
  if (row < 0 || row >= field_count) return -1;
  for (mask = fields[row].mask; mask != 0; mask >>= 1) width += (int)(mask & 1u);
  return width;
}

long long atl_hdr_field_mask(int row) {
  load();
  return row >= 0 && row < field_count ? (long long)fields[row].mask : 0;
}

int atl_hdr_find_field(const char *reg, const char *name, int index) {
  int row;
  load();
  for (row = 0; row < field_count; row++) {
    if (fields[row].index == index && strcmp(fields[row].reg, reg) == 0 &&
        strcmp(fields[row].name, name) == 0) {
      return row;
    }
  }
  return -1;
}

/* Unknown names return -1, which no constant of the header takes */
long long atl_hdr_const(const char *name) {
  int row;
  for (row = 0; row < ROWS(constants); row++) {
    if (strcmp(constants[row].name, name) == 0) return constants[row].value;
  }
  return -1;
}

#ifdef __cplusplus
}
#endif
