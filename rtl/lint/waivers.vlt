// -----------------------------------------------------------------------------
// waivers.vlt : lint waivers, each with its reason
// -----------------------------------------------------------------------------

`verilator_config

// the package holds constants for every unit, so each build uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/common/tg_pkg.sv"

// assertion macros disable on the asynchronous reset net by design
lint_off -rule SYNCASYNCNET
