`verilator_config

// Line and branch coverage is counted on the RTL only, so the unit
// testbenches are built without it. Their cover properties still count. The
// top-level testbench keeps it, because leaving it out saved little there.
coverage_off -file "dv/unit/*"
