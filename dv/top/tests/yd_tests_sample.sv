// Top-level sample table tests
