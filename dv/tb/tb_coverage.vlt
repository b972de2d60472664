`verilator_config

// Line and branch coverage is counted on the RTL only, so the unit
// testbenches are built without it. Their cover properties still count. The
// top-level testbench keeps it, because leaving it out saves little there and
// changes the random initial state of its runs.
coverage_off -file "dv/unit/*"
