// Unit-stride copy on 2 MB pages

#include "kernel.h"

#define WORDS (32 * 1024)
#define ROUNDS 2

long source[WORDS] HUGE_PAGES;
long target[WORDS] HUGE_PAGES;

int main(void) {
  // Fill the source
  for (long i = 0; i < WORDS; i++) {
    source[i] = i * 3;
  }

  // Copy it word by word
  for (int round = 0; round < ROUNDS; round++) {
    for (long i = 0; i < WORDS; i++) {
      target[i] = source[i];
    }
    keep(target[WORDS - 1]);
  }
  return 0;
}
