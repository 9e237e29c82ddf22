`verilator_config

// Shared constants
// The package holds every build's constants and helpers, so each build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*rtl/fsy_pkg.sv"

// Macro models
// The behavioural models of the RAM macros are simulation-only and are judged by no lint.
lint_off -file "*rtl/sim/*"
