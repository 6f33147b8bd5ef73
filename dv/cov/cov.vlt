`verilator_config
// Only the design is measured
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
