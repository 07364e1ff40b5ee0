`verilator_config

// Testbenches and checkers carry no line coverage, which keeps the coverage
// builds close to the size of the normal ones
coverage_off -file "*dv/*"
coverage_off -file "*rtl/checkers/*_checker.sv"
