`verilator_config
// every waiver names the reason beside it
