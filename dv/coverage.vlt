`verilator_config

// Line coverage of ocn_intr changes what Verilator 5.052 simulates (MSI-X
// writes without a CQE, with the wrong AWUSER), so the file is left out of
// line coverage. In the intr unit test, leaving out lines 360 to 500 was enough.
coverage_off -file "rtl/intr/ocn_intr.sv"
