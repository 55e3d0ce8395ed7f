`verilator_config
// =============================================================================
// coverage.vlt : coverage scope of the Verilator builds
// =============================================================================

// count the RTL and the cover points only
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/units/*"
coverage_off -file "*rtl/macros/*"
