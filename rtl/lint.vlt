`verilator_config
// Every waiver below carries its reason.
