#include <string.h>

#include "atl_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  const char *name;
  int index;
  const char *macro;
  long long offset;
  long long spec_offset;
  const char *spec_access;
  long long spec_reset;
  int spec_count;
} reg_row_t;

typedef struct {
  const char *reg;
  const char *name;
  int index;
  const char *macro;
  unsigned long long mask;
  int has_shift;
  int shift;
  int spec_lsb;
  int spec_width;
} field_row_t;

typedef struct {
  const char *macro;
  long long value;
  long long spec;
} value_row_t;

/* Rows written at build time from every macro of the header and the register map */
#include "atl_regs_table.inc"

#define ROWS(table) ((int)(sizeof(table) / sizeof(table[0])))
#define REG(row, member, none) ((row) >= 0 && (row) < ROWS(regs) ? regs[row].member : (none))
#define FIELD(row, member, none) ((row) >= 0 && (row) < ROWS(fields) ? fields[row].member : (none))
#define VALUE(row, member, none) ((row) >= 0 && (row) < ROWS(values) ? values[row].member : (none))

/* REGISTERS */
int atl_hdr_reg_num(void) { return ROWS(regs); }
const char *atl_hdr_reg_name(int row) { return REG(row, name, ""); }
int atl_hdr_reg_index(int row) { return REG(row, index, -1); }
const char *atl_hdr_reg_macro(int row) { return REG(row, macro, ""); }
long long atl_hdr_reg_offset(int row) { return REG(row, offset, -1); }
long long atl_spec_reg_offset(int row) { return REG(row, spec_offset, -1); }
const char *atl_spec_reg_access(int row) { return REG(row, spec_access, ""); }
long long atl_spec_reg_reset(int row) { return REG(row, spec_reset, -1); }
int atl_spec_reg_count(int row) { return REG(row, spec_count, 0); }

int atl_hdr_find_reg(const char *name, int index) {
  int row;
  for (row = 0; row < ROWS(regs); row++) {
    if (regs[row].index == index && strcmp(regs[row].name, name) == 0) return row;
  }
  return -1;
}

/* FIELDS */
int atl_hdr_field_num(void) { return ROWS(fields); }
const char *atl_hdr_field_reg(int row) { return FIELD(row, reg, ""); }
const char *atl_hdr_field_name(int row) { return FIELD(row, name, ""); }
int atl_hdr_field_index(int row) { return FIELD(row, index, -1); }
const char *atl_hdr_field_macro(int row) { return FIELD(row, macro, ""); }
long long atl_hdr_field_mask(int row) { return (long long)FIELD(row, mask, 0); }
int atl_spec_field_lsb(int row) { return FIELD(row, spec_lsb, -1); }
int atl_spec_field_width(int row) { return FIELD(row, spec_width, -1); }

/* A field without a shift macro starts at the lowest bit of its mask */
int atl_hdr_field_lsb(int row) {
  int lsb = 0;
  if (row < 0 || row >= ROWS(fields)) return -1;
  if (fields[row].has_shift) return fields[row].shift;
  while (lsb < 64 && !((fields[row].mask >> lsb) & 1u)) lsb++;
  return lsb;
}

int atl_hdr_field_width(int row) {
  unsigned long long mask;
  int width = 0;
  if (row < 0 || row >= ROWS(fields)) return -1;
  for (mask = fields[row].mask; mask != 0; mask >>= 1) width += (int)(mask & 1u);
  return width;
}

int atl_hdr_find_field(const char *reg, const char *name, int index) {
  int row;
  for (row = 0; row < ROWS(fields); row++) {
    if (fields[row].index == index && strcmp(fields[row].reg, reg) == 0 &&
        strcmp(fields[row].name, name) == 0) {
      return row;
    }
  }
  return -1;
}

/* VALUES */
int atl_hdr_value_num(void) { return ROWS(values); }
const char *atl_hdr_value_macro(int row) { return VALUE(row, macro, ""); }
long long atl_hdr_value(int row) { return VALUE(row, value, -1); }
long long atl_spec_value(int row) { return VALUE(row, spec, -1); }

/* Names go without the ATL_ prefix, and unknown names return -1, which no value takes */
long long atl_hdr_const(const char *name) {
  int row;
  for (row = 0; row < ROWS(values); row++) {
    if (strcmp(values[row].macro + 4, name) == 0) return values[row].value;
  }
  return -1;
}

#ifdef __cplusplus
}
#endif
