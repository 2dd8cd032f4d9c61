#include <stdlib.h>
#include <string.h>

#include "nen_model.h"

#define LFSR_MASK 0x3fffu

static unsigned parity(unsigned x) {
  x ^= x >> 8;
  x ^= x >> 4;
  x ^= x >> 2;
  x ^= x >> 1;
  return x & 1u;
}

static int ram_bit(const nen_code_ram_t *ram, unsigned base, unsigned j) {
  uint64_t w = ram->word[(base + j / 64) % NEN_CODE_RAM_WORDS];
  return (int)((w >> (j % 64)) & 1);
}

void nen_code_ca_cfg(int prn, nen_code_cfg_t *cfg) {
  static const int select[32][2] = {
      {2, 6}, {3, 7}, {4, 8}, {5, 9}, {1, 9}, {2, 10}, {1, 8}, {2, 9}, {3, 10}, {2, 3}, {3, 4},
      {5, 6}, {6, 7}, {7, 8}, {8, 9}, {9, 10}, {1, 4}, {2, 5}, {3, 6}, {4, 7}, {5, 8}, {6, 9},
      {1, 3}, {4, 6}, {5, 7}, {6, 8}, {7, 9}, {8, 10}, {1, 6}, {2, 7}, {3, 8}, {4, 9}};
  memset(cfg, 0, sizeof(*cfg));
  cfg->source = NEN_CODE_LFSR;
  cfg->g1_feedback = 0x204;
  cfg->g1_output = 0x200;
  cfg->g1_init = 0x3ff;
  cfg->g2_feedback = 0x3a6;
  cfg->g2_output = (uint16_t)((1u << (select[(prn - 1) & 31][0] - 1)) | (1u << (select[(prn - 1) & 31][1] - 1)));
  cfg->g2_init = 0x3ff;
  cfg->length = 1023;
}

/* one chip of the LFSR pair, steps 1 to 3 of the code chapter; the period end is left to the caller */
static int lfsr_chip(const nen_code_cfg_t *cfg, nen_code_state_t *s) {
  int chip = (int)(parity(s->g1_state & cfg->g1_output) ^ parity(s->g2_state & cfg->g2_output));
  unsigned f1 = parity(s->g1_state & cfg->g1_feedback), f2 = parity(s->g2_state & cfg->g2_feedback);
  s->g1_state = (uint16_t)(((s->g1_state << 1) | f1) & LFSR_MASK);
  s->g2_state = (uint16_t)(((s->g2_state << 1) | f2) & LFSR_MASK);
  s->g1_count++;
  s->g2_count++;
  if (cfg->g1_restart && s->g1_count == cfg->g1_restart) {
    s->g1_state = cfg->g1_init & LFSR_MASK;
    s->g1_count = 0;
  }
  if (cfg->g2_restart && s->g2_count == cfg->g2_restart) {
    s->g2_state = cfg->g2_init & LFSR_MASK;
    s->g2_count = 0;
  }
  return chip;
}

/* Produces count chips (primary xor secondary) from state and leaves the state after the last one. */
int nen_code_fill(const nen_code_cfg_t *cfg, const nen_code_ram_t *ram, nen_code_state_t *s, int count,
                  uint8_t *chips) {
  if (cfg->length == 0) return -1;
  if (!ram && (cfg->source == NEN_CODE_MEMORY || cfg->secondary_length)) return -1;
  for (int n = 0; n < count; n++) {
    int primary;
    if (cfg->source == NEN_CODE_LFSR) primary = lfsr_chip(cfg, s);
    else primary = ram_bit(ram, cfg->memory_base, s->chip);
    int secondary = cfg->secondary_length ? ram_bit(ram, cfg->secondary_base, s->secondary_index) : 0;
    chips[n] = (uint8_t)(primary ^ secondary);

    if (s->chip == cfg->length - 1u) {
      s->g1_state = cfg->g1_init & LFSR_MASK;
      s->g2_state = cfg->g2_init & LFSR_MASK;
      s->g1_count = s->g2_count = 0;
      s->chip = 0;
      s->secondary_index = (cfg->secondary_length && s->secondary_index + 1u < cfg->secondary_length)
                               ? (uint16_t)(s->secondary_index + 1u)
                               : 0;
    } else {
      s->chip++;
    }
  }
  return 0;
}

/* state that produces chip `chip` of a period with secondary index `secondary_index`, stepped from the start */
void nen_code_state_at(const nen_code_cfg_t *cfg, int chip, int secondary_index, nen_code_state_t *s) {
  memset(s, 0, sizeof(*s));
  s->g1_state = cfg->g1_init & LFSR_MASK;
  s->g2_state = cfg->g2_init & LFSR_MASK;
  if (cfg->source == NEN_CODE_LFSR)
    for (int n = 0; n < chip; n++) lfsr_chip(cfg, s);
  s->chip = (uint16_t)chip;
  s->secondary_index = cfg->secondary_length ? (uint16_t)secondary_index : 0;
}

int nen_code_primary(const nen_code_cfg_t *cfg, const nen_code_ram_t *ram, uint8_t *chips) {
  if (cfg->length == 0) return -1;
  if (cfg->source == NEN_CODE_MEMORY) {
    if (!ram) return -1;
    for (unsigned j = 0; j < cfg->length; j++) chips[j] = (uint8_t)ram_bit(ram, cfg->memory_base, j);
    return 0;
  }
  nen_code_state_t s;
  nen_code_state_at(cfg, 0, 0, &s);
  for (unsigned j = 0; j < cfg->length; j++) chips[j] = (uint8_t)lfsr_chip(cfg, &s);
  return 0;
}

int nen_code_secondary(const nen_code_cfg_t *cfg, const nen_code_ram_t *ram, uint8_t *chips) {
  if (!ram) return -1;
  for (unsigned j = 0; j < cfg->secondary_length; j++) chips[j] = (uint8_t)ram_bit(ram, cfg->secondary_base, j);
  return 0;
}
