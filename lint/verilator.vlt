// Lint waivers for make lint, one per line, each with its reason.
`verilator_config
