`verilator_config

// Line and branch coverage is counted on the RTL only, so the testbench is
// built without it. Its cover properties are still counted.
coverage_off -file "dv/*"
