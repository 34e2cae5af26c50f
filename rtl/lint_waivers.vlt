`verilator_config

// Each waiver names its rule and file, with the reason above it
