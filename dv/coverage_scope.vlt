// =============================================================================
// coverage_scope.vlt : Verilator coverage scope of the test builds
// =============================================================================

`verilator_config

// Testbenches and models
coverage_off -file "dv/directed/*"
coverage_off -file "dv/lib/*"
coverage_off -file "dv/model/*"
coverage_off -file "dv/top/*"
coverage_off -file "dv/unit/*"

// Bound checkers and macro models
coverage_off -file "rtl/*_chk.sv"
coverage_off -file "rtl/lib/macros/*"
