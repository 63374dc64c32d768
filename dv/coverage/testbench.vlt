`verilator_config
// Counts of the RTL alone
coverage_off -file "dv/*/tb_*"
coverage_off -file "dv/topregs/topregs_*"
