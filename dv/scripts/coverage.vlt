`verilator_config
// Line and branch counts are kept for the design only. Covergroups and cover properties stay on.
coverage_off -file "*/dv/*"
coverage_off -file "*/rtl/chk/*"
coverage_off -file "*/verilated_std.sv"
