// =============================================================================
// coverage.vlt : sources left out of the coverage models
// =============================================================================

`verilator_config

// The report counts only design files under rtl/ and drops the bound
// checkers (exclusions.txt), so counting the checkers and the testbench
// would only slow down the regression's builds and runs.
coverage_off -file "rtl/*_sva.sv"
coverage_off -file "dv/tb/*"
