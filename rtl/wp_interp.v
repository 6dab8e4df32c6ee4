// wp_interp
`include "wp_defs.vh"

module wp_interp (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [`WP_FECFG_W-1:0] fe_cfg,
    input  wire [ `WP_BEAT_W-1:0] cnd_data,
    input  wire [  `WP_LANES-1:0] cnd_erase,
    input  wire                   cnd_gate,
    input  wire [  `WP_NCO_W-1:0] tl_adj,
    input  wire                   tl_zps_valid,
    input  wire [            5:0] tl_zps_phase,
    output wire                   ip_valid,
    output wire [ `WP_BEAT_W-1:0] ip_data,
    output wire [  `WP_LANES-1:0] ip_erase,
    output wire                   ip_gate
);

endmodule
