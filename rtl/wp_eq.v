// wp_eq
`include "wp_defs.vh"

module wp_eq (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [`WP_FECFG_W-1:0] fe_cfg,
    input  wire                   ag_valid,
    input  wire [ `WP_BEAT_W-1:0] ag_data,
    input  wire [  `WP_LANES-1:0] ag_erase,
    input  wire                   ag_gate,
    output wire                   eq_valid,
    output wire [ `WP_BEAT_W-1:0] eq_data,
    output wire [ `WP_BEAT_W-1:0] eq_ideal,
    output wire [  `WP_LANES-1:0] eq_dec,
    output wire [  `WP_LANES-1:0] eq_erase,
    output wire                   eq_gate
);

endmodule
