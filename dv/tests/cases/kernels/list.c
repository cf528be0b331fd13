// Repeated traversal of a linked list spread over many pages

#include "kernel.h"

#define NODES 1024
#define PAGE_WORDS 512
#define ROUNDS 8

struct node {
  struct node *next;
  long value;
  long pad[6];
};

// One 4 KB page per node, so every node lies in a page of its own
struct node pool[NODES][PAGE_WORDS / 8] __attribute__((aligned(4096)));
int order[NODES];

int main(void) {
  unsigned long state = 11;
  struct node *head;
  long sum = 0;

  // Shuffle the page order
  for (int i = 0; i < NODES; i++) {
    order[i] = i;
  }
  for (int i = NODES - 1; i > 0; i--) {
    int j = (int)(next_random(&state) % (unsigned long)(i + 1));
    int swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  }

  // Link the nodes, each at its own line within its page
  for (int i = 0; i < NODES; i++) {
    struct node *here = &pool[order[i]][(i * 7) % (PAGE_WORDS / 8)];
    here->value = i;
    here->next = i + 1 < NODES ? &pool[order[i + 1]][((i + 1) * 7) % (PAGE_WORDS / 8)] : 0;
  }
  head = &pool[order[0]][0];

  // Walk the list again and again
  for (int round = 0; round < ROUNDS; round++) {
    for (struct node *walk = head; walk != 0; walk = walk->next) {
      sum += walk->value;
    }
  }
  keep(sum);
  return 0;
}
