`verilator_config

// testbenches, models and checkers are not measured
coverage_off -file "dv/*"

// with line coverage on this file, Verilator 5.052 builds a candidate buffer that drops
// candidates (unit-match fails at cycle 123), so its points are left out
coverage_off -file "rtl/gct_cand_buf.sv"
