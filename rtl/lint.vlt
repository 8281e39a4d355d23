`verilator_config
// packages serve every unit and build; a constant unused by one build is not a fault
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
