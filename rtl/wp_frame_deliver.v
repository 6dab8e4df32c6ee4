// Codeword delivery
`include "wp_defs.vh"

module wp_frame_deliver (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_beat,
    input  wire                      s_rise,
    input  wire                      s_fall,
    input  wire                      s_found,
    input  wire                      s_close,
    input  wire                      s_reject,
    input  wire                      s_backup,
    input  wire [               1:0] s_lane,
    input  wire [               4:0] s_mism,
    input  wire [    `WP_BEAT_W-1:0] s_data,
    input  wire [     `WP_LANES-1:0] s_erase,
    input  wire [               7:0] start_offset,
    input  wire [`WP_BEAT_IDX_W-1:0] last_index,
    input  wire [`WP_BEAT_IDX_W-1:0] lead_index,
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

  localparam integer LANES = `WP_LANES;
  localparam integer SMP_W = `WP_SMP_W;
  localparam integer IDX_W = `WP_BEAT_IDX_W;
  localparam integer REL_W = 10;
  localparam integer OFF_W = 8;

  // Stage 6: events
  reg                  s6_beat_reg;
  reg                  s6_rise_reg;
  reg                  s6_fall_reg;
  reg                  s6_found_reg;
  reg                  s6_close_reg;
  reg                  s6_reject_reg;
  reg                  s6_backup_reg;
  reg [     REL_W-1:0] s6_rel_reg;
  reg [           3:0] s6_mism_reg;
  reg [`WP_BEAT_W-1:0] s6_data_reg;
  reg [ `WP_LANES-1:0] s6_erase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s6_beat_reg   <= 1'b0;
      s6_rise_reg   <= 1'b0;
      s6_fall_reg   <= 1'b0;
      s6_found_reg  <= 1'b0;
      s6_close_reg  <= 1'b0;
      s6_reject_reg <= 1'b0;
    end else begin
      s6_beat_reg   <= s_beat;
      s6_rise_reg   <= s_rise;
      s6_fall_reg   <= s_fall;
      s6_found_reg  <= s_found;
      s6_close_reg  <= s_close;
      s6_reject_reg <= s_reject;
    end
  end

  // The first codeword beat ends lane + 2 (+ BAK_OFF for the primary) positions past this beat
  always @(posedge clk) begin
    if (s_beat) begin
      s6_backup_reg <= s_backup;
      s6_mism_reg <= (s_mism > 5'd15) ? 4'd15 : s_mism[3:0];
      s6_rel_reg <= {{(REL_W - 2) {1'b0}}, s_lane} + {{(REL_W - 2) {1'b0}}, 2'd2} +
          (s_backup ? {REL_W{1'b0}} : {{(REL_W - OFF_W) {1'b0}}, start_offset});
      s6_data_reg <= s_data;
      s6_erase_reg <= s_erase;
    end
  end

  // Delivery state
  reg started_reg;
  reg ended_reg;
  reg backup_reg;
  reg ta_reg;
  reg [REL_W-1:0] rel_reg;
  reg [3:0] mism_reg;
  reg [IDX_W-1:0] index_reg;
  reg [`WP_BEAT_W-1:0] prev_data_reg;
  reg [`WP_LANES-1:0] prev_erase_reg;

  wire ended = s6_rise_reg ? 1'b0 : ended_reg;
  wire begin_now = s6_found_reg && !ended;
  wire started = (s6_rise_reg ? 1'b0 : started_reg) || begin_now;
  wire [REL_W-1:0] rel = begin_now ? s6_rel_reg : rel_reg;
  wire framed = started && !s6_reject_reg;
  wire emit = s6_beat_reg && framed && !ended && (rel < LANES[REL_W-1:0]);
  wire last = emit && (index_reg == last_index);
  wire [2*`WP_BEAT_W-1:0] pair_data = {s6_data_reg, prev_data_reg};
  wire [2*`WP_LANES-1:0] pair_erase = {s6_erase_reg, prev_erase_reg};
  wire [2:0] offset = {1'b0, rel[1:0]} + 3'd1;
  wire [`WP_BEAT_W-1:0] out_data = pair_data[offset*SMP_W+:`WP_BEAT_W];
  wire [`WP_LANES-1:0] out_erase = pair_erase[offset+:`WP_LANES];
  wire fall_end = s6_fall_reg && !ended;
  wire done = last || fall_end || ((s6_close_reg || s6_reject_reg) && !ended);

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= 1'b0;
      ended_reg   <= 1'b0;
      backup_reg  <= 1'b0;
      ta_reg      <= 1'b0;
      rel_reg     <= {REL_W{1'b0}};
      mism_reg    <= 4'd0;
      index_reg   <= {IDX_W{1'b0}};
    end else begin
      started_reg <= started;
      ended_reg   <= ended || done;
      if (s6_rise_reg) begin
        backup_reg <= 1'b0;
        ta_reg     <= 1'b0;
        mism_reg   <= 4'd0;
        index_reg  <= {IDX_W{1'b0}};
      end
      if (begin_now) begin
        backup_reg <= s6_backup_reg;
        mism_reg   <= s6_mism_reg;
      end
      if (emit) begin
        rel_reg   <= rel;
        index_reg <= index_reg + 1'b1;
        ta_reg    <= ta_reg || (|out_erase);
      end else if (s6_beat_reg && started) begin
        rel_reg <= rel - LANES[REL_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (s6_beat_reg) begin
      prev_data_reg  <= s6_data_reg;
      prev_erase_reg <= s6_erase_reg;
    end
  end

  // Stage 7: outputs
  reg                   out_beat_reg;
  reg                   out_last_reg;
  reg                   out_lead_reg;
  reg [ `WP_BEAT_W-1:0] out_data_reg;
  reg [  `WP_LANES-1:0] out_erase_reg;
  reg [      IDX_W-1:0] out_index_reg;
  reg                   done_reg;
  reg [`WP_FE_ST_W-1:0] done_status_reg;
  reg                   done_backup_reg;
  reg                   done_ta_reg;
  reg [            3:0] done_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_beat_reg    <= 1'b0;
      out_last_reg    <= 1'b0;
      out_lead_reg    <= 1'b0;
      done_reg        <= 1'b0;
      done_status_reg <= `WP_FE_ST_OK;
      done_backup_reg <= 1'b0;
      done_ta_reg     <= 1'b0;
      done_err_reg    <= 4'd0;
    end else begin
      out_beat_reg <= emit;
      out_last_reg <= last;
      out_lead_reg <= emit && (index_reg == lead_index);
      done_reg     <= done;
      if (done) begin
        done_status_reg <= last ? `WP_FE_ST_OK : framed ? `WP_FE_ST_TRUNC : `WP_FE_ST_NOSYNC;
        done_backup_reg <= framed && backup_reg;
        done_ta_reg     <= ta_reg || (emit && (|out_erase));
        done_err_reg    <= framed ? mism_reg : 4'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      out_data_reg  <= out_data;
      out_erase_reg <= out_erase;
      out_index_reg <= index_reg;
    end
  end

  assign fe_beat_valid  = out_beat_reg;
  assign fe_beat_data   = out_data_reg;
  assign fe_beat_erase  = out_erase_reg;
  assign fe_beat_index  = out_index_reg;
  assign fe_beat_last   = out_last_reg;
  assign fe_done_valid  = done_reg;
  assign fe_done_status = done_status_reg;
  assign fe_done_backup = done_backup_reg;
  assign fe_done_ta     = done_ta_reg;
  assign fe_sync_err    = done_err_reg;
  assign fe_lead        = out_lead_reg;

endmodule
