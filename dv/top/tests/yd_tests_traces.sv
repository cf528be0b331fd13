// Top-level trace-driven tests
