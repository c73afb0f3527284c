`verilator_config

// Only the RTL and the cover points are measured, so the testbenches are built without counters.
coverage_off -file "dv/unit/*"
