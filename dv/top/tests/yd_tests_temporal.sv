// Top-level temporal engine and flush tests
