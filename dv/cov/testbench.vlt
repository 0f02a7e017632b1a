`verilator_config
// Line and branch figures are taken from the RTL alone
coverage_off -file "dv/*"
