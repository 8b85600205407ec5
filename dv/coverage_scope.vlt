`verilator_config

// The gate reads line and branch points of rtl/ only, so none are counted in the testbench, the
// wrappers of the shared builds or Verilator's std package. Covergroups and cover statements are user
// coverage and are still counted.
coverage_off -file "dv/*"
coverage_off -file "/*/dv/*"
coverage_off -file "*/_shared_*/*"
coverage_off -file "/*/verilated_std.sv"
