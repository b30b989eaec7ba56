`verilator_config
// Coverage exclusions of `make coverage`, each with its reason. Only the design under rtl/ is
// measured: the benches, models and bound checkers are the measuring instruments.
coverage_off -file "tb/*"
