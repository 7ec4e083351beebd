`verilator_config

// The library has no top of its own, so every wrapper is linted as a top with its default parameters.
lint_off -rule MULTITOP
