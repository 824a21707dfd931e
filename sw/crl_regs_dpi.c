// ============================================================================
// crl_regs_dpi.c
// Register header lookups exported to the testbench
// ============================================================================

#include <string.h>

#include "crl_regs.h"

// The simulator may build this file as C++; the exports keep C linkage
#ifdef __cplusplus
extern "C" {
#endif

struct crl_reg_entry {
  const char *name;
  unsigned    offset;
  unsigned    reset;
  int         access;
  unsigned    writable;
};

struct crl_counter_entry {
  const char *name;
  int         index;
};

static const struct crl_reg_entry crl_reg_table[] = {
#define CRL_REG_ENTRY(name, offset, reset, access, writable) \
  {#name, (offset), (reset), (access), (writable)},
  CRL_REG_LIST(CRL_REG_ENTRY)
#undef CRL_REG_ENTRY
};

static const struct crl_counter_entry crl_counter_table[] = {
#define CRL_COUNTER_ENTRY(name, index) {#name, (index)},
  CRL_COUNTER_LIST(CRL_COUNTER_ENTRY)
#undef CRL_COUNTER_ENTRY
};

#define CRL_REG_COUNT ((int)(sizeof(crl_reg_table) / sizeof(crl_reg_table[0])))

static const struct crl_reg_entry *crl_reg_find(const char *name) {
  for (int index = 0; index < CRL_REG_COUNT; index++) {
    if (strcmp(crl_reg_table[index].name, name) == 0) {
      return &crl_reg_table[index];
    }
  }
  return 0;
}

// ----------------------------------------------------------------------------
// Exported functions
// ----------------------------------------------------------------------------

// Unknown names return -1
int crl_reg_offset(const char *name) {
  const struct crl_reg_entry *entry = crl_reg_find(name);
  return entry ? (int)entry->offset : -1;
}

int crl_reg_reset(const char *name) {
  const struct crl_reg_entry *entry = crl_reg_find(name);
  return entry ? (int)entry->reset : 0;
}

int crl_reg_access(const char *name) {
  const struct crl_reg_entry *entry = crl_reg_find(name);
  return entry ? entry->access : -1;
}

int crl_reg_writable(const char *name) {
  const struct crl_reg_entry *entry = crl_reg_find(name);
  return entry ? (int)entry->writable : 0;
}

int crl_reg_count(void) {
  return CRL_REG_COUNT;
}

const char *crl_reg_name(int index) {
  return (index >= 0 && index < CRL_REG_COUNT) ? crl_reg_table[index].name : "";
}

int crl_counter_index(const char *name) {
  for (int index = 0; index < CRL_NUM_COUNTERS; index++) {
    if (strcmp(crl_counter_table[index].name, name) == 0) {
      return crl_counter_table[index].index;
    }
  }
  return -1;
}

int crl_counter_count(void) {
  return CRL_NUM_COUNTERS;
}

#ifdef __cplusplus
}
#endif
