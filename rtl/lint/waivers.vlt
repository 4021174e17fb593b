`verilator_config

// The package carries widths and helpers for every unit; each build uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/bn_pkg.sv"

// vc_class takes the whole VC number but reads only its class bit
lint_off -rule UNUSEDSIGNAL -file "*rtl/bn_pkg.sv" -match "*'vc'*"
