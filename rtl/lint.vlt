`verilator_config
// the package holds the build defaults and wire constants for every unit; each build uses a subset
lint_off -rule UNUSEDPARAM -file "*/bl_pkg.sv"
