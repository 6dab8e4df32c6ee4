`verilator_config

// Instrument the design's lines alone. The bench, its bound checkers and the
// model interface count toward no unit, and their instrumented test tasks
// cost several times the compile and run time of the design's own lines.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
