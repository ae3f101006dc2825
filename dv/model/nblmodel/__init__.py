# Kamsack-LDPC reference model
