// Spatial engine model
