// Top-level prefetch queue tests
