// Top-level throttle, counter and clock gate tests
