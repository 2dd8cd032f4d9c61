#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "nen_gen.h"

static void usage(void) {
  fprintf(stderr,
          "usage: nen_gen -o FILE -n SAMPLES [--analog FILE] [--truth FILE] [--seed N] [--ppm X]\n"
          "               [--if HZ] [--rate SPS] [--sigma S] [--gain G | --agc target=R,block=N,alpha=A]\n"
          "               [--no-agc] [--floor]\n"
          "               [--ca prn=P,cn0=DB,dopp=HZ,drate=HZ_S,jerk=HZ_S2,code=CHIPS,phase=CYC,\n"
          "                     bits=0101|0xHEX|random:N,ppb=N,sec=0101,sub=0xMASK,chiprate=R,carrier=HZ]\n"
          "               [--mem file=CHIPS_FILE|chips=0101,...same keys...]\n"
          "               [--cw freq=HZ,jn=DB] [--pulse freq=HZ,jn=DB,period=S,width=S,start=S]\n"
          "Writes one byte per sample, I in bits 3:0 and Q in bits 7:4, two's complement.\n"
          "The truth file holds one line per millisecond: sample, then code phase and carrier\n"
          "phase of each signal.\n");
}

int main(int argc, char **argv) {
  const char *out_path = NULL, *analog_path = NULL, *truth_path = NULL;
  long long samples = -1;
  char **rest = calloc((size_t)argc, sizeof(char *));
  int rest_count = 0;

  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "-h") || !strcmp(argv[i], "--help")) {
      usage();
      return 0;
    }
    if (i + 1 < argc && !strcmp(argv[i], "-o")) out_path = argv[++i];
    else if (i + 1 < argc && !strcmp(argv[i], "-n")) samples = atoll(argv[++i]);
    else if (i + 1 < argc && !strcmp(argv[i], "--analog")) analog_path = argv[++i];
    else if (i + 1 < argc && !strcmp(argv[i], "--truth")) truth_path = argv[++i];
    else rest[rest_count++] = argv[i];
  }
  if (!out_path || samples < 0) {
    usage();
    return 2;
  }

  nen_gen_cfg_t cfg;
  char err[256];
  nen_gen_cfg_default(&cfg);
  if (nen_gen_parse_args(&cfg, rest_count, rest, err, sizeof err)) {
    fprintf(stderr, "nen_gen: %s\n", err);
    return 2;
  }

  FILE *out = fopen(out_path, "wb");
  FILE *analog = analog_path ? fopen(analog_path, "wb") : NULL;
  FILE *truth = truth_path ? fopen(truth_path, "w") : NULL;
  if (!out || (analog_path && !analog) || (truth_path && !truth)) {
    fprintf(stderr, "nen_gen: cannot open an output file\n");
    return 1;
  }

  nen_gen_t *gen = nen_gen_new(&cfg);
  const size_t chunk = 48000;
  uint8_t *buf = malloc(chunk);
  float *abuf = analog ? malloc(2 * chunk * sizeof(float)) : NULL;
  for (long long done = 0; done < samples;) {
    size_t n = (size_t)(samples - done) < chunk ? (size_t)(samples - done) : chunk;
    if (truth) {
      fprintf(truth, "%lld", done);
      for (int s = 0; s < cfg.signal_count; s++)
        fprintf(truth, " %.9f %.9f", nen_gen_code_phase(gen, s, (uint64_t)done),
                nen_gen_carrier_phase(gen, s, (uint64_t)done));
      fputc('\n', truth);
    }
    nen_gen_run(gen, buf, n, abuf);
    fwrite(buf, 1, n, out);
    if (analog) fwrite(abuf, sizeof(float), 2 * n, analog);
    done += (long long)n;
  }

  fclose(out);
  if (analog) fclose(analog);
  if (truth) fclose(truth);
  free(buf);
  free(abuf);
  free(rest);
  nen_gen_free(gen);
  nen_gen_cfg_free(&cfg);
  return 0;
}
