`verilator_config

// Keep the design apart from the testbench module, so that dv/bench.mk can
// compile the testbench's classes with less optimization than the design's
no_inline -module "wp_top"
