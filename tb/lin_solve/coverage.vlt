`verilator_config
// Coverage exclusions of lin_solve's part of `make coverage`, each with its reason. Only the
// design under rtl/lin_solve is measured: the benches, models and bound checkers are the
// measuring instruments.
coverage_off -file "tb/*"
