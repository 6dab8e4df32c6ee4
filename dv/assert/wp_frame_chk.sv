// Framer checker
`include "wp_defs.vh"

module wp_frame_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      eq_gate,
    input wire                      fe_beat_valid,
    input wire [    `WP_BEAT_W-1:0] fe_beat_data,
    input wire [`WP_BEAT_IDX_W-1:0] fe_beat_index,
    input wire                      fe_beat_last,
    input wire                      fe_done_valid,
    input wire [   `WP_FE_ST_W-1:0] fe_done_status,
    input wire                      fe_done_backup,
    input wire [               3:0] fe_sync_err,
    input wire                      fe_lead,
    input wire [`WP_BEAT_IDX_W-1:0] last_index_reg,
    input wire                      qual_reg,
    input wire                      check_armed_reg,
    input wire [               1:0] score_valid,
    input wire                      s4_beat_reg
);

  localparam [3:0] DRAIN = 4'd9;

  // Gate rises not yet answered by a done pulse
  reg                       gate_prev_reg;
  reg  [               1:0] open_reg;
  reg  [               3:0] low_reg;
  reg  [`WP_BEAT_IDX_W-1:0] expect_reg;
  reg                       lead_seen_reg;
  wire                      rise = eq_gate && !gate_prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gate_prev_reg <= 1'b0;
      open_reg      <= 2'd0;
      low_reg       <= 4'd0;
      expect_reg    <= {`WP_BEAT_IDX_W{1'b0}};
      lead_seen_reg <= 1'b0;
    end else begin
      gate_prev_reg <= eq_gate;
      open_reg      <= open_reg + {1'b0, rise} - {1'b0, fe_done_valid};
      if (eq_gate) low_reg <= 4'd0;
      else if (low_reg != 4'hF) low_reg <= low_reg + 4'd1;
      if (fe_done_valid) begin
        expect_reg    <= {`WP_BEAT_IDX_W{1'b0}};
        lead_seen_reg <= 1'b0;
      end else begin
        if (fe_beat_valid) expect_reg <= fe_beat_index + 1'b1;
        if (fe_lead) lead_seen_reg <= 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // One done pulse per gate rise
  a_done_has_rise :
  assert property (fe_done_valid |-> open_reg != 2'd0 || rise);

  a_open_bounded :
  assert property (open_reg <= 2'd2);

  a_done_after_fall :
  assert property (low_reg >= DRAIN |-> open_reg == 2'd0);

  // Beat indices contiguous and in range
  a_index_next :
  assert property (fe_beat_valid |-> fe_beat_index == expect_reg);

  a_index_range :
  assert property (fe_beat_valid |-> fe_beat_index <= last_index_reg);

  // Last beat exactly on ok sectors
  a_last_is_ok :
  assert property (fe_beat_last |->
      fe_beat_valid && fe_done_valid && fe_done_status == `WP_FE_ST_OK &&
      fe_beat_index == last_index_reg);

  a_ok_has_last :
  assert property (fe_done_valid && fe_done_status == `WP_FE_ST_OK |-> fe_beat_last);

  a_status_code :
  assert property (fe_done_valid |-> fe_done_status != 2'd3);

  // No-sync sectors carry no beat and no mark report
  a_nosync_empty :
  assert property (fe_done_valid && fe_done_status == `WP_FE_ST_NOSYNC |->
      !fe_beat_valid && expect_reg == {`WP_BEAT_IDX_W{1'b0}} && fe_sync_err == 4'd0 &&
      !fe_done_backup);

  // Backup check of a primary hit decided before beat 0 leaves
  a_check_first :
  assert property (fe_beat_valid && fe_beat_index == {`WP_BEAT_IDX_W{1'b0}} |-> !check_armed_reg);

  // Lead point once per sector, on a delivered beat
  a_lead_once :
  assert property (fe_lead |-> fe_beat_valid && !lead_seen_reg);

  // Codeword beats only after qualification
  a_beat_after_qual :
  assert property (fe_beat_valid |-> qual_reg);

  // Both correlators deliver their scores with the stage-4 beat
  a_score_valid :
  assert property (score_valid == {2{s4_beat_reg}});

  a_known :
  assert property (fe_beat_valid |-> !$isunknown({fe_beat_data, fe_beat_index, fe_beat_last}));

endmodule

bind wp_frame wp_frame_chk u_wp_frame_chk (.*);
