// =============================================================================
// coverage_scope.vlt : Verilator coverage points limited to rtl/
// =============================================================================
// Only the line and branch points of rtl/ outside rtl/macros/ are judged, so
// the testbenches, the macro models and Verilator's own package are left
// uninstrumented. The cover groups are user coverage and are kept.
`verilator_config
coverage_off -file "dv/*"
coverage_off -file "formal/*"
coverage_off -file "include/*"
coverage_off -file "rtl/macros/*"
coverage_off -file "*/verilated_std.sv"
