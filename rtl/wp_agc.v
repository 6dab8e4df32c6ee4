// wp_agc
`include "wp_defs.vh"

module wp_agc (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [`WP_FECFG_W-1:0] fe_cfg,
    input  wire                   ip_valid,
    input  wire [ `WP_BEAT_W-1:0] ip_data,
    input  wire [  `WP_LANES-1:0] ip_erase,
    input  wire                   ip_gate,
    input  wire                   eq_valid,
    input  wire [ `WP_BEAT_W-1:0] eq_data,
    input  wire [ `WP_BEAT_W-1:0] eq_ideal,
    input  wire [  `WP_LANES-1:0] eq_erase,
    output wire                   ag_valid,
    output wire [ `WP_BEAT_W-1:0] ag_data,
    output wire [  `WP_LANES-1:0] ag_erase,
    output wire                   ag_gate,
    output wire [           11:0] agc_gain
);

endmodule
