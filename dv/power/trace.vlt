`verilator_config

// Internal nets of the library cell models have no pin in the netlist
tracing_off -scope "*.int_*"
