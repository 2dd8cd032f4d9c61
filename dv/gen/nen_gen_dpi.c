#include <stdio.h>
#include <stdlib.h>

#include "nen_gen.h"

#define CHUNK 4096

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  nen_gen_t *gen;
  nen_gen_cfg_t cfg;
  uint8_t buf[CHUNK];
  int next;
} dpi_gen_t;

void *nen_gen_dpi_open(const char *args) {
  dpi_gen_t *d = (dpi_gen_t *)calloc(1, sizeof(*d));
  char err[256];
  nen_gen_cfg_default(&d->cfg);
  if (nen_gen_parse_string(&d->cfg, args, err, sizeof err)) {
    fprintf(stderr, "nen_gen: %s\n", err);
    nen_gen_cfg_free(&d->cfg);
    free(d);
    return NULL;
  }
  d->gen = nen_gen_new(&d->cfg);
  d->next = CHUNK;
  return d;
}

unsigned char nen_gen_dpi_next(void *handle) {
  dpi_gen_t *d = (dpi_gen_t *)handle;
  if (d->next == CHUNK) {
    nen_gen_run(d->gen, d->buf, CHUNK, NULL);
    d->next = 0;
  }
  return d->buf[d->next++];
}

void nen_gen_dpi_close(void *handle) {
  dpi_gen_t *d = (dpi_gen_t *)handle;
  if (!d) return;
  nen_gen_free(d->gen);
  nen_gen_cfg_free(&d->cfg);
  free(d);
}

double nen_gen_dpi_code_phase(void *handle, int signal, long long sample) {
  dpi_gen_t *d = (dpi_gen_t *)handle;
  return nen_gen_code_phase(d->gen, signal, (uint64_t)sample);
}

double nen_gen_dpi_carrier_phase(void *handle, int signal, long long sample) {
  dpi_gen_t *d = (dpi_gen_t *)handle;
  return nen_gen_carrier_phase(d->gen, signal, (uint64_t)sample);
}

#ifdef __cplusplus
}
#endif
