// Temporal engine model
