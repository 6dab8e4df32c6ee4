// wp_timing_loop
`include "wp_defs.vh"

module wp_timing_loop (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [`WP_FECFG_W-1:0] fe_cfg,
    input  wire                   eq_valid,
    input  wire [ `WP_BEAT_W-1:0] eq_data,
    input  wire [ `WP_BEAT_W-1:0] eq_ideal,
    input  wire [  `WP_LANES-1:0] eq_erase,
    input  wire                   eq_gate,
    output wire [  `WP_NCO_W-1:0] tl_adj,
    output wire                   tl_zps_valid,
    output wire [            5:0] tl_zps_phase,
    output wire [           15:0] tl_freq
);

endmodule
