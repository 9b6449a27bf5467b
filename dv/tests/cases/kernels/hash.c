#include "kernel.h"

#define SLOTS 1024
#define KEYS  600

static uint64_t table_key[SLOTS];
static uint32_t table_value[SLOTS];

static uint32_t slot_of(uint64_t key)
{
  key ^= key >> 29;
  key *= 0xbf58476d1ce4e5b9ull;
  key ^= key >> 32;
  return (uint32_t)key & (SLOTS - 1);
}

int main(void)
{
  uint64_t state = 11;
  uint32_t found = 0;

  for (int i = 0; i < KEYS; i++) {
    uint64_t key = kernel_random(&state) | 1;
    uint32_t slot = slot_of(key);
    while (table_key[slot] != 0 && table_key[slot] != key) {
      slot = (slot + 1) & (SLOTS - 1);
    }
    table_key[slot] = key;
    table_value[slot] = (uint32_t)i;
  }

  state = 11;
  for (int i = 0; i < KEYS; i++) {
    uint64_t key = kernel_random(&state) | 1;
    uint32_t slot = slot_of(key);
    while (table_key[slot] != key) {
      if (table_key[slot] == 0) {
        return 1;
      }
      slot = (slot + 1) & (SLOTS - 1);
    }
    found += table_value[slot] == (uint32_t)i;
  }
  return found == KEYS ? 0 : 2;
}
