// wp_metrics
`include "wp_defs.vh"

module wp_metrics (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      dp_flush,
    input  wire                      eq_valid,
    input  wire [    `WP_BEAT_W-1:0] eq_data,
    input  wire [    `WP_BEAT_W-1:0] eq_ideal,
    input  wire [     `WP_LANES-1:0] eq_erase,
    input  wire                      fe_done_valid,
    input  wire [               3:0] fe_sync_err,
    input  wire [              15:0] tl_freq,
    input  wire [              11:0] agc_gain,
    input  wire [               3:0] det_lowrel_inc,
    input  wire                      dec_done_valid,
    input  wire [              15:0] dec_done_stalls,
    input  wire                      met_sec_valid,
    input  wire [ `WP_TU_GLOB_W-1:0] met_sec_glob,
    input  wire [  `WP_TU_LOC_W-1:0] met_sec_loc,
    input  wire                      met_sec_fail,
    input  wire [`WP_MET_ADDR_W-1:0] met_rd_addr,
    output wire [              31:0] met_rd_data
);

endmodule
