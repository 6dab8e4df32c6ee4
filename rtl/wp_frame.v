// wp_frame
`include "wp_defs.vh"

module wp_frame (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [   `WP_FECFG_W-1:0] fe_cfg,
    input  wire                      eq_valid,
    input  wire [    `WP_BEAT_W-1:0] eq_data,
    input  wire [     `WP_LANES-1:0] eq_dec,
    input  wire [     `WP_LANES-1:0] eq_erase,
    input  wire                      eq_gate,
    output wire                      fe_beat_valid,
    output wire [    `WP_BEAT_W-1:0] fe_beat_data,
    output wire [     `WP_LANES-1:0] fe_beat_erase,
    output wire [`WP_BEAT_IDX_W-1:0] fe_beat_index,
    output wire                      fe_beat_last,
    output wire                      fe_done_valid,
    output wire [   `WP_FE_ST_W-1:0] fe_done_status,
    output wire                      fe_done_backup,
    output wire                      fe_done_ta,
    output wire [               3:0] fe_sync_err,
    output wire                      fe_lead
);

endmodule
