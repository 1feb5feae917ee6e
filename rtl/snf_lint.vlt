// Lint waivers for the shipped build (make lint). Each waiver is preceded by
// a comment giving its reason; keep this list as short as possible.
// (A comment must not start with the tool's name: it would be read as a pragma.)
`verilator_config

