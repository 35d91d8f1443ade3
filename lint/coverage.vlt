`verilator_config
// Coverage control of the test builds (make test, make coverage): line and branch coverage is
// measured over the RTL only, so the testbenches, agents and reference models in dv/ are not
// instrumented. The covergroups of dv/ are user coverage and stay on.
coverage_off -file "dv/*"
