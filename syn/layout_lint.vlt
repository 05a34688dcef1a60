`verilator_config

// The upper bits of tracker and agent numbers go unused when the slice has fewer of them.
lint_off -rule UNUSEDSIGNAL
