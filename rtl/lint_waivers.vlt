`verilator_config
// Each waiver carries its reason on its own line.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*" // disable iff of concurrent assertions samples rst_n, no logic does
lint_off -rule UNUSEDPARAM -file "*rtl/gld_pkg.sv" // the package holds every unit's constants, and a build uses only some of them
