`verilator_config
// Count code coverage of the design only
// Cover properties of the checkers still count, because coverage_off stops
// only the line and branch points.
coverage_off -file "dv/*"
