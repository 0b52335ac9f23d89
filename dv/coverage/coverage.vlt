`verilator_config
// Line and branch coverage is measured on the RTL only. Cover points in
// testbench code stay, because coverage_off leaves user coverage alone.
coverage_off -file "dv/*"
