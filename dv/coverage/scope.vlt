`verilator_config

// Line and branch points on the RTL only. The cover properties of the
// checkers are user points and stay in.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/checkers/*"
coverage_off -file "*dv/models/*"
