/* Register table entry and the accessors that nen_reg_walk.svh imports through DPI. */
#ifndef NEN_REG_TABLE_H
#define NEN_REG_TABLE_H

#include <stdint.h>

typedef struct {
  const char *name;
  uint32_t offset;
  uint32_t access;
  uint32_t reset;
  uint32_t mask;
} nen_reg_entry_t;

/* prefix_name to prefix_mask of entry i; each table defines its own prefix_count */
#define NEN_REG_TABLE_ACCESSORS(prefix, table)                          \
  const char *prefix##_name(int i) { return table[i].name; }            \
  unsigned prefix##_offset(int i) { return table[i].offset; }           \
  unsigned prefix##_access(int i) { return table[i].access; }           \
  unsigned prefix##_reset(int i) { return table[i].reset; }             \
  unsigned prefix##_mask(int i) { return table[i].mask; }

#endif
