`verilator_config

// the testbenches are not graded, and their points only slow the build
coverage_off -file "dv/tb/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/model/*"
