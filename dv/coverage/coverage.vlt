`verilator_config

// testbenches, models and checkers are not measured
coverage_off -file "dv/*"
