// ============================================================================
// waivers.vlt : lint waivers for Verilator
// ============================================================================
`verilator_config

// The frame descriptor field abort only clashes with a C++ library name in
// the generated model, which Verilator renames on its own.
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/rbt_pkg.sv" -match "*abort*"
