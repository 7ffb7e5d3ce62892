# Turku-SCL reference model
