/* Register header view for the header check */

#include "../../../sw/yd_pf_regs.h"

struct yd_header_reg {
  const char *name;
  unsigned int offset;
  unsigned int reset;
  unsigned int bits;
};

#define YD_HEADER_ENTRY(name, offset, reset, bits) {#name, (offset), (reset), (bits)},

static const struct yd_header_reg yd_header_regs[] = {YD_PF_REG_LIST(YD_HEADER_ENTRY)};

#define YD_HEADER_COUNT ((int)(sizeof(yd_header_regs) / sizeof(yd_header_regs[0])))

/* Verilator builds this file as C++, so give the imports C linkage */
#ifdef __cplusplus
extern "C" {
#endif

int yd_header_reg_count(void);
const char *yd_header_reg_name(int index);
int yd_header_reg_offset(int index);
int yd_header_reg_reset(int index);
int yd_header_reg_bits(int index);
int yd_header_counter_first(void);
int yd_header_counter_last(void);

int yd_header_reg_count(void) { return YD_HEADER_COUNT; }

static int valid_index(int index) { return index >= 0 && index < YD_HEADER_COUNT; }

const char *yd_header_reg_name(int index) {
  return valid_index(index) ? yd_header_regs[index].name : "";
}

int yd_header_reg_offset(int index) {
  return valid_index(index) ? (int)yd_header_regs[index].offset : -1;
}

int yd_header_reg_reset(int index) {
  return valid_index(index) ? (int)yd_header_regs[index].reset : 0;
}

int yd_header_reg_bits(int index) {
  return valid_index(index) ? (int)yd_header_regs[index].bits : 0;
}

int yd_header_counter_first(void) { return (int)YD_PF_COUNTER_FIRST_OFFSET; }

int yd_header_counter_last(void) { return (int)YD_PF_COUNTER_LAST_OFFSET; }

#ifdef __cplusplus
}
#endif
