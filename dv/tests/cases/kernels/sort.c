#include "kernel.h"

#define KEYS 256

static uint64_t keys[KEYS];

int main(void)
{
  uint64_t state = 7;
  uint64_t sum = 0;

  for (int i = 0; i < KEYS; i++) {
    keys[i] = kernel_random(&state) & 0xffff;
    sum += keys[i];
  }

  // Shell sort, gaps from Ciura's sequence
  static const int gaps[] = {132, 57, 23, 10, 4, 1};
  for (unsigned g = 0; g < sizeof(gaps) / sizeof(gaps[0]); g++) {
    int gap = gaps[g];
    for (int i = gap; i < KEYS; i++) {
      uint64_t key = keys[i];
      int j = i;
      while (j >= gap && keys[j - gap] > key) {
        keys[j] = keys[j - gap];
        j -= gap;
      }
      keys[j] = key;
    }
  }

  for (int i = 1; i < KEYS; i++) {
    if (keys[i - 1] > keys[i]) {
      return 1;
    }
    sum -= keys[i];
  }
  return (sum - keys[0]) != 0 ? 2 : 0;
}
