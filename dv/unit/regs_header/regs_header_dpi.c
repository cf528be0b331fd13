/* Register header view for the header check */

#include "../../../sw/yd_pf_regs.h"

struct yd_header_reg {
  const char *name;
  unsigned int offset;
  unsigned int reset;
  unsigned int bits;
  unsigned int access;
};

struct yd_header_named {
  const char *name;
  unsigned int value;
};

struct yd_header_field {
  const char *name;
  unsigned int shift;
  unsigned int mask;
};

#define YD_HEADER_ENTRY(name, offset, reset, bits, access) \
  {#name, (offset), (reset), (bits), (access)},
#define YD_HEADER_COUNTER(name, index) {#name, (index)},
#define YD_HEADER_FIELD(reg, field) \
  {#reg "." #field, YD_PF_##reg##_##field##_SHIFT, YD_PF_##reg##_##field##_MASK},

static const struct yd_header_reg yd_header_regs[] = {YD_PF_REG_LIST(YD_HEADER_ENTRY)};
static const struct yd_header_named yd_header_counters[] = {
    YD_PF_COUNTER_LIST(YD_HEADER_COUNTER)};

/* Every field the header defines, in the order of the package check */
static const struct yd_header_field yd_header_fields[] = {
    YD_HEADER_FIELD(ID, VERSION)
    YD_HEADER_FIELD(ID, PRODUCT)
    YD_HEADER_FIELD(CTRL, ENGINE_EN)
    YD_HEADER_FIELD(CTRL, BYPASS)
    YD_HEADER_FIELD(CTRL, FLUSH_EN)
    YD_HEADER_FIELD(CTRL, CLOCK_FORCE)
    YD_HEADER_FIELD(THRESH, PB)
    YD_HEADER_FIELD(THRESH, DB)
    YD_HEADER_FIELD(DEGREE, CONS)
    YD_HEADER_FIELD(EPOCH, LEN)
    YD_HEADER_FIELD(DEAD, THRESHOLD)
    YD_HEADER_FIELD(CONGESTION, CLAMP0)
    YD_HEADER_FIELD(CONGESTION, CLAMP1)
    YD_HEADER_FIELD(CONGESTION, CLAMP2)
    YD_HEADER_FIELD(CONGESTION, CLAMP3)
    YD_HEADER_FIELD(CONGESTION, LLC)
    YD_HEADER_FIELD(THROTTLE, WINDOW)
    YD_HEADER_FIELD(THROTTLE, UNUSED)
    YD_HEADER_FIELD(STATUS, MD_TAG_ERROR)
    YD_HEADER_FIELD(STATUS, FLUSH_ACTIVE)
    YD_HEADER_FIELD(COUNTER_CTRL, CLEAR)
    YD_HEADER_FIELD(PARITY_STATUS, TABLES)
    YD_HEADER_FIELD(PARITY_ERROR, INDEX)
    YD_HEADER_FIELD(PARITY_ERROR, TABLE)
    YD_HEADER_FIELD(PARITY_ERROR, COUNT)
    YD_HEADER_FIELD(PARITY_IRQ_EN, TABLES)
    YD_HEADER_FIELD(PARITY_INJECT, TABLE)
    YD_HEADER_FIELD(PARITY_INJECT, ARMED)
    YD_HEADER_FIELD(THROTTLE_STATE, ISSUED)
    YD_HEADER_FIELD(THROTTLE_STATE, UNUSED)
    YD_HEADER_FIELD(THROTTLE_STATE, LATE)
    YD_HEADER_FIELD(THROTTLE_STATE, CAP)};

#define YD_COUNT_OF(array) ((int)(sizeof(array) / sizeof((array)[0])))

/* Verilator builds this file as C++, so give the imports C linkage */
#ifdef __cplusplus
extern "C" {
#endif

int yd_header_reg_count(void);
const char *yd_header_reg_name(int index);
int yd_header_reg_offset(int index);
int yd_header_reg_reset(int index);
int yd_header_reg_bits(int index);
int yd_header_reg_access(int index);
int yd_header_counter_count(void);
const char *yd_header_counter_name(int index);
int yd_header_counter_index(int index);
int yd_header_field_count(void);
const char *yd_header_field_name(int index);
int yd_header_field_shift(int index);
int yd_header_field_mask(int index);
int yd_header_window(int item);
int yd_header_throttle_state_offset(int engine);
int yd_header_counter_lo_offset(int counter);
int yd_header_counter_hi_offset(int counter);
int yd_header_par_table(int index);

static int valid_reg(int index) { return index >= 0 && index < YD_COUNT_OF(yd_header_regs); }

static int valid_counter(int index) {
  return index >= 0 && index < YD_COUNT_OF(yd_header_counters);
}

static int valid_field(int index) { return index >= 0 && index < YD_COUNT_OF(yd_header_fields); }

int yd_header_reg_count(void) { return YD_COUNT_OF(yd_header_regs); }

const char *yd_header_reg_name(int index) {
  return valid_reg(index) ? yd_header_regs[index].name : "";
}

int yd_header_reg_offset(int index) {
  return valid_reg(index) ? (int)yd_header_regs[index].offset : -1;
}

int yd_header_reg_reset(int index) {
  return valid_reg(index) ? (int)yd_header_regs[index].reset : 0;
}

int yd_header_reg_bits(int index) {
  return valid_reg(index) ? (int)yd_header_regs[index].bits : 0;
}

int yd_header_reg_access(int index) {
  return valid_reg(index) ? (int)yd_header_regs[index].access : -1;
}

int yd_header_counter_count(void) { return YD_COUNT_OF(yd_header_counters); }

const char *yd_header_counter_name(int index) {
  return valid_counter(index) ? yd_header_counters[index].name : "";
}

int yd_header_counter_index(int index) {
  return valid_counter(index) ? (int)yd_header_counters[index].value : -1;
}

int yd_header_field_count(void) { return YD_COUNT_OF(yd_header_fields); }

const char *yd_header_field_name(int index) {
  return valid_field(index) ? yd_header_fields[index].name : "";
}

int yd_header_field_shift(int index) {
  return valid_field(index) ? (int)yd_header_fields[index].shift : -1;
}

int yd_header_field_mask(int index) {
  return valid_field(index) ? (int)yd_header_fields[index].mask : 0;
}

/* Counter window figures, in the order the test asks for them */
int yd_header_window(int item) {
  switch (item) {
    case 0: return (int)YD_PF_COUNTER_FIRST_OFFSET;
    case 1: return (int)YD_PF_COUNTER_LAST_OFFSET;
    case 2: return (int)YD_PF_COUNTER_STRIDE;
    case 3: return (int)YD_PF_COUNTER_HI_OFFSET;
    case 4: return (int)YD_PF_COUNTER_NUM;
    case 5: return (int)YD_PF_COUNTER_BITS;
    case 6: return (int)YD_PF_COUNTER_LO_MASK;
    case 7: return (int)YD_PF_COUNTER_HI_MASK;
    case 8: return (int)YD_PF_COUNTER_RESET;
    case 9: return (int)YD_PF_ACCESS_RO;
    default: return -1;
  }
}

int yd_header_throttle_state_offset(int engine) {
  return (int)YD_PF_THROTTLE_STATE_OFFSET((unsigned int)engine);
}

int yd_header_counter_lo_offset(int counter) {
  return (int)YD_PF_COUNTER_LO_OFFSET_OF((unsigned int)counter);
}

int yd_header_counter_hi_offset(int counter) {
  return (int)YD_PF_COUNTER_HI_OFFSET_OF((unsigned int)counter);
}

/* Parity table numbers in enum order, -1 past the last */
int yd_header_par_table(int index) {
  static const unsigned int tables[] = {
      YD_PF_PAR_ALLOC_STATE,     YD_PF_PAR_SAMPLE_COUNTS, YD_PF_PAR_DEMAND_STATE,
      YD_PF_PAR_SAMPLE_QUEUE,    YD_PF_PAR_SANDBOX_WAYS,  YD_PF_PAR_SANDBOX_PLRU,
      YD_PF_PAR_SPATIAL_WORDS,   YD_PF_PAR_SPATIAL_PATTERN, YD_PF_PAR_STREAM_WORDS,
      YD_PF_PAR_STRIDE_TABLE,    YD_PF_PAR_STRIDE_WAIT,   YD_PF_PAR_TEMPORAL_PREV,
      YD_PF_PAR_TEMPORAL_WALK,   YD_PF_PAR_MD_LINES,      YD_PF_PAR_MD_SLOTS,
      YD_PF_PAR_MD_MAP,          YD_PF_PAR_QUEUE_PAYLOAD, YD_PF_PAR_QUEUE_RELEASE,
      YD_PF_PAR_EVENT_COUNTERS};
  if (index == -1) return (int)YD_PF_PAR_TABLES;
  return (index >= 0 && index < YD_COUNT_OF(tables)) ? (int)tables[index] : -1;
}

#ifdef __cplusplus
}
#endif
