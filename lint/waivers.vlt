`verilator_config

// Waivers for the RTL lint, each with its reason
