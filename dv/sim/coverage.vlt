`verilator_config

// No line counters in the bound checkers, because make coverage never reports them. Their cover
// points stay.
coverage_off -file "*dv/sva/*"
