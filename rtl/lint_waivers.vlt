`verilator_config
// Lint waivers for the shipped build. Every waiver gives its reason.
