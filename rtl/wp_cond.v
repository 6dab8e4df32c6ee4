// wp_cond
`include "wp_defs.vh"

module wp_cond (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [`WP_ADC_BUS_W-1:0] adc_data,
    input  wire                     rgate,
    input  wire [  `WP_FECFG_W-1:0] fe_cfg,
    output wire [   `WP_BEAT_W-1:0] cnd_data,
    output wire [    `WP_LANES-1:0] cnd_erase,
    output wire                     cnd_gate
);

endmodule
