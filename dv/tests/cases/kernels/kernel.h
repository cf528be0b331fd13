// Shared definitions of the trace kernels

#ifndef KERNEL_H
#define KERNEL_H

// Arrays placed here are mapped onto 2 MB pages by the trace filter
#define HUGE_PAGES __attribute__((section(".huge"), aligned(64)))

// Keep the compiler from folding the work away
static inline void keep(long value) {
  __asm__ volatile("" : : "r"(value) : "memory");
}

// Index generator, a 32-bit linear congruential sequence
static inline unsigned long next_random(unsigned long *state) {
  *state = (*state * 1103515245ul + 12345ul) & 0xfffffffful;
  return *state >> 8;
}

#endif
