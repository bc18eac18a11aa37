# Azurite-GNSS transaction model
