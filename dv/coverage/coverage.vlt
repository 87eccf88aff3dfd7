`verilator_config
// Only the RTL is measured. The cover properties of the checkers are user
// points, which coverage_off leaves in place.
coverage_off -file "dv/*"
