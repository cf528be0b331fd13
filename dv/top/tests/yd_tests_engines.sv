// Top-level stream and spatial engine tests
