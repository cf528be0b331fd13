// Stream engine model
