#include "kernel.h"

#define WORDS  512
#define COPIES 8

static uint64_t source[WORDS];
static uint64_t target[WORDS];

static void copy(uint64_t *restrict to, const uint64_t *restrict from, int words)
{
  for (int i = 0; i < words; i += 4) {
    uint64_t a = from[i];
    uint64_t b = from[i + 1];
    uint64_t c = from[i + 2];
    uint64_t d = from[i + 3];
    to[i] = a;
    to[i + 1] = b;
    to[i + 2] = c;
    to[i + 3] = d;
  }
}

int main(void)
{
  uint64_t state = 5;

  for (int i = 0; i < WORDS; i++) {
    source[i] = kernel_random(&state);
  }
  for (int n = 0; n < COPIES; n++) {
    copy(target, source, WORDS);
    source[n] ^= target[WORDS - 1 - n];
  }
  for (int i = COPIES; i < WORDS - COPIES; i++) {
    if (target[i] != source[i]) {
      return 1;
    }
  }
  return 0;
}
