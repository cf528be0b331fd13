// Index gather from a large table

#include "kernel.h"

#define INDICES (16 * 1024)
#define TABLE_WORDS (128 * 1024)

int index_list[INDICES] __attribute__((aligned(64)));
long table[TABLE_WORDS] __attribute__((aligned(4096)));

int main(void) {
  unsigned long state = 7;
  long sum = 0;

  // Draw the indices
  for (int i = 0; i < INDICES; i++) {
    index_list[i] = (int)(next_random(&state) % TABLE_WORDS);
  }

  // Gather through them
  for (int i = 0; i < INDICES; i++) {
    sum += table[index_list[i]];
  }
  keep(sum);
  return 0;
}
