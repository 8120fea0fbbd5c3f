`verilator_config

// TESTBENCH
// Only the RTL is measured. The cover points in this folder stay counted.
coverage_off -file "*/dv/env/*"
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/tests/*"
coverage_off -file "*/dv/plant/*"
coverage_off -file "*/dv/checkers/*"
