`verilator_config
// ============================================================================
// pa_coverage.vlt : coverage of the RTL only
// ============================================================================

// Testbenches, checkers and macro models carry no line or branch points.
// Cover properties keep theirs, which --coverage-user adds.
coverage_off -file "dv/*"
