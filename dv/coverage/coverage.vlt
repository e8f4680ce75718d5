`verilator_config

// Only the RTL is measured. The testbench, the model and the bound checkers keep
// their covergroups and cover properties, which are counted apart from lines.
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
