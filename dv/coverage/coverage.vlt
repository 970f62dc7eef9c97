`verilator_config
// Testbench code is neither counted nor instrumented. Cover properties and covergroups still count.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
