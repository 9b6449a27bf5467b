#ifndef KERNEL_H
#define KERNEL_H

#include <stdint.h>

static inline uint64_t kernel_random(uint64_t *state)
{
  *state = *state * 6364136223846793005ull + 1442695040888963407ull;
  return *state >> 11;
}

#endif
