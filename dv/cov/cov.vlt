`verilator_config
// Only the design and the cover points are measured
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/unit/*"
coverage_off -file "*/dv/model/*"
coverage_off -file "*/dv/formal/*"
coverage_off -file "dv/tb/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/model/*"
coverage_off -file "dv/formal/*"
coverage_off -file "*/verilated_std.sv"
