# icterine-psk reference model
