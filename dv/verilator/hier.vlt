`verilator_config

// Verilate the detector engine once for all eight instances
hier_block -module "wp_sova"
