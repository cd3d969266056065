// -----------------------------------------------------------------------------
// waivers.vlt : lint waivers, each with its reason
// -----------------------------------------------------------------------------

`verilator_config

// a package holds constants for several modules, so a build with one top
// uses only some of them
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// assertion macros disable on the asynchronous reset net by design
lint_off -rule SYNCASYNCNET
