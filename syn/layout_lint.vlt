`verilator_config

// The upper bits of tracker and agent numbers go unused when the slice has fewer of them.
lint_off -rule UNUSEDSIGNAL

// Ingress indexes its per-agent arrays with whole agent numbers and widens its busy
// vector after inverting it, which is listed among the known issues.
lint_off -rule WIDTHTRUNC -file "*rtl/ingress/lhn_ingress_re*.sv"
lint_off -rule WIDTHEXPAND -file "*rtl/ingress/lhn_ingress.sv"
