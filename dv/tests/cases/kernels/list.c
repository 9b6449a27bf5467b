#include "kernel.h"

#define NODES  512
#define PASSES 8

struct node {
  struct node *next;
  uint64_t     value;
};

static struct node nodes[NODES];
static uint16_t order[NODES];

int main(void)
{
  uint64_t state = 3;
  uint64_t expected = 0;
  uint64_t total = 0;

  // Link the nodes in a shuffled order
  for (int i = 0; i < NODES; i++) {
    order[i] = (uint16_t)i;
  }
  for (int i = NODES - 1; i > 0; i--) {
    int j = (int)(kernel_random(&state) % (uint64_t)(i + 1));
    uint16_t swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  }
  for (int i = 0; i < NODES; i++) {
    struct node *node = &nodes[order[i]];
    node->next = (i + 1 < NODES) ? &nodes[order[i + 1]] : 0;
    node->value = (uint64_t)i * 3 + 1;
    expected += node->value;
  }

  for (int pass = 0; pass < PASSES; pass++) {
    for (struct node *node = &nodes[order[0]]; node != 0; node = node->next) {
      total += node->value;
    }
  }
  return total == expected * PASSES ? 0 : 1;
}
