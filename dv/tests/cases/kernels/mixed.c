// One loop that interleaves a copy, a column walk, a gather and a list walk

#include "kernel.h"

#define STEPS (8 * 1024)
#define COPY_WORDS (8 * 1024)
#define ROWS 64
#define COLUMNS 128
#define TABLE_WORDS (64 * 1024)
#define NODES 256
#define PAGE_LINES 64

struct node {
  struct node *next;
  long value;
  long pad[6];
};

long source[COPY_WORDS] HUGE_PAGES;
long target[COPY_WORDS] HUGE_PAGES;
long matrix[ROWS][COLUMNS] __attribute__((aligned(4096)));
long table[TABLE_WORDS] __attribute__((aligned(4096)));
struct node pool[NODES][PAGE_LINES] __attribute__((aligned(4096)));

int main(void) {
  unsigned long state = 5;
  long sum = 0;
  struct node *walk;

  // Link the list through the pages in a scattered order
  for (int i = 0; i < NODES; i++) {
    int page = (i * 97) % NODES;
    int next_page = ((i + 1) * 97) % NODES;
    pool[page][i % PAGE_LINES].value = i;
    pool[page][i % PAGE_LINES].next =
        i + 1 < NODES ? &pool[next_page][(i + 1) % PAGE_LINES] : &pool[0][0];
  }
  walk = &pool[0][0];

  // Interleave the four patterns
  for (int step = 0; step < STEPS; step++) {
    target[step % COPY_WORDS] = source[step % COPY_WORDS];
    sum += matrix[step % ROWS][(step / ROWS) % COLUMNS];
    sum += table[next_random(&state) % TABLE_WORDS];
    sum += walk->value;
    walk = walk->next;
  }
  keep(sum);
  return 0;
}
