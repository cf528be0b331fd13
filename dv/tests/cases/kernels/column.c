// Column walk over a row-major matrix

#include "kernel.h"

#define ROWS 128
#define COLUMNS 128

long matrix[ROWS][COLUMNS] __attribute__((aligned(4096)));

int main(void) {
  long sum = 0;

  // Walk each column from top to bottom, one row (16 lines) per step
  for (int column = 0; column < COLUMNS; column++) {
    for (int row = 0; row < ROWS; row++) {
      sum += matrix[row][column];
    }
  }
  keep(sum);
  return 0;
}
