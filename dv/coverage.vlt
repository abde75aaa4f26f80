`verilator_config
// Only the RTL is measured, so the testbench and the models run without counters
coverage_off -file "dv/*"
