`verilator_config

// the testbenches are left out of line coverage, because their counters slow every simulation
// and the report reads only the design
coverage_off -file "*dv/top/*"
coverage_off -file "*dv/unit/*"
