// Channel-quality metrics
`include "wp_defs.vh"

module wp_metrics (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      dp_flush,
    input  wire                      eq_valid,
    input  wire [    `WP_BEAT_W-1:0] eq_data,
    input  wire [    `WP_BEAT_W-1:0] eq_ideal,
    input  wire [     `WP_LANES-1:0] eq_erase,
    input  wire                      eq_gate,
    input  wire                      fe_done_valid,
    input  wire [   `WP_FE_ST_W-1:0] fe_done_status,
    input  wire                      fe_done_backup,
    input  wire                      fe_done_ta,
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
    input  wire                      met_sec_cut,
    input  wire                      met_sec_overrun,
    input  wire [`WP_TU_UNSAT_W-1:0] met_sec_unsat,
    input  wire                      met_snap,
    input  wire [`WP_MET_ADDR_W-1:0] met_rd_addr,
    output wire [              31:0] met_rd_data
);

  localparam integer LANES = `WP_LANES;
  localparam integer SMP_W = `WP_SMP_W;
  localparam integer DIFF_W = SMP_W + 1;
  localparam integer SQ_W = 2 * SMP_W;
  localparam integer PAIR_W = SQ_W + 1;
  localparam integer BEAT_SUM_W = SQ_W + 2;
  localparam integer COUNT_W = 3;
  localparam integer ACC_W = 32;

  // Pipeline depth from an equalized beat to the accumulators
  localparam integer ERR_DELAY = 4;

  // Metric addresses
  localparam [`WP_MET_ADDR_W-1:0] ADDR_EQ_ERR_SUM = 5'd0;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_EQ_ERR_COUNT = 5'd1;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_SYNC_ERR = 5'd2;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_FREQ = 5'd3;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_AGC_GAIN = 5'd4;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_LOWREL = 5'd5;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_ITER = 5'd6;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_SECTORS = 5'd7;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_FAILS = 5'd8;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_STALL_LAST = 5'd9;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_STALL_TOTAL = 5'd10;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_PHASE_SUM = 5'd11;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_PHASE_COUNT = 5'd12;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_CUTS = 5'd13;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_OVERRUNS = 5'd14;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_SYNC_MISS = 5'd15;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_SYNC_BACKUP = 5'd16;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_TA = 5'd17;

  // Timing error widths
  localparam integer TERM_W = 2 * SMP_W + 1;
  localparam integer TED_W = TERM_W + 2;

  localparam [ACC_W-1:0] ACC_MAX = {ACC_W{1'b1}};

  // A flush discards sectors but keeps every metric
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  unused_flush = dp_flush;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stages 1 and 2: per-lane error, then its square
  reg  [     LANES-1:0] count_mask_reg;
  wire [LANES*SQ_W-1:0] square_flat;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_mask_reg <= {LANES{1'b0}};
    end else begin
      count_mask_reg <= {LANES{eq_valid}} & ~eq_erase;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg signed [DIFF_W-1:0] diff_reg;
      reg [SQ_W-1:0] square_reg;
      wire signed [DIFF_W-1:0] data = $signed(
          {eq_data[lane*SMP_W+SMP_W-1], eq_data[lane*SMP_W+:SMP_W]}
      );
      wire signed [DIFF_W-1:0] ideal = $signed(
          {eq_ideal[lane*SMP_W+SMP_W-1], eq_ideal[lane*SMP_W+:SMP_W]}
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          diff_reg   <= {DIFF_W{1'b0}};
          square_reg <= {SQ_W{1'b0}};
        end else begin
          diff_reg   <= data - ideal;
          square_reg <= count_mask_reg[lane] ? square_of(diff_reg) : {SQ_W{1'b0}};
        end
      end

      assign square_flat[lane*SQ_W+:SQ_W] = square_reg;
    end
  endgenerate

  // Stage 2: sample count
  reg [COUNT_W-1:0] count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= {2'b00, count_mask_reg[0]} + {2'b00, count_mask_reg[1]} +
          {2'b00, count_mask_reg[2]} + {2'b00, count_mask_reg[3]};
    end
  end

  // Stage 3: pair sums
  reg [ PAIR_W-1:0] pair_low_reg;
  reg [ PAIR_W-1:0] pair_high_reg;
  reg [COUNT_W-1:0] pair_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_low_reg   <= {PAIR_W{1'b0}};
      pair_high_reg  <= {PAIR_W{1'b0}};
      pair_count_reg <= {COUNT_W{1'b0}};
    end else begin
      pair_low_reg   <= {1'b0, square_flat[0+:SQ_W]} + {1'b0, square_flat[SQ_W+:SQ_W]};
      pair_high_reg  <= {1'b0, square_flat[2*SQ_W+:SQ_W]} + {1'b0, square_flat[3*SQ_W+:SQ_W]};
      pair_count_reg <= count_reg;
    end
  end

  // Stage 4: beat sum
  reg [BEAT_SUM_W-1:0] beat_sum_reg;
  reg [   COUNT_W-1:0] beat_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_sum_reg   <= {BEAT_SUM_W{1'b0}};
      beat_count_reg <= {COUNT_W{1'b0}};
    end else begin
      beat_sum_reg   <= {1'b0, pair_low_reg} + {1'b0, pair_high_reg};
      beat_count_reg <= pair_count_reg;
    end
  end

  // Stage 1: register the equalized beat
  reg                   in_gated_reg;
  reg                   in_gate_reg;
  reg [LANES*SMP_W-1:0] in_data_reg;
  reg [LANES*SMP_W-1:0] in_ideal_reg;
  reg [      LANES-1:0] in_erase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_gated_reg <= 1'b0;
      in_gate_reg  <= 1'b0;
    end else begin
      in_gated_reg <= eq_valid && eq_gate;
      in_gate_reg  <= eq_gate;
    end
  end

  always @(posedge clk) begin
    in_data_reg  <= eq_data;
    in_ideal_reg <= eq_ideal;
    in_erase_reg <= eq_erase;
  end

  // Stage 2: timing-detector terms against the previous gated sample
  reg                     prev_valid_reg;
  reg  [       SMP_W-1:0] prev_data_reg;
  reg  [       SMP_W-1:0] prev_ideal_reg;
  reg                     prev_erase_reg;
  reg  [LANES*TERM_W-1:0] term_reg;
  reg                     term_valid_reg;
  wire [ LANES*SMP_W-1:0] y_before = {in_data_reg[(LANES-1)*SMP_W-1:0], prev_data_reg};
  wire [ LANES*SMP_W-1:0] z_before = {in_ideal_reg[(LANES-1)*SMP_W-1:0], prev_ideal_reg};
  wire [LANES*TERM_W-1:0] term_next;

  genvar j;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_term
      wire signed [ SMP_W-1:0] y_now = in_data_reg[j*SMP_W+:SMP_W];
      wire signed [ SMP_W-1:0] z_now = in_ideal_reg[j*SMP_W+:SMP_W];
      wire signed [ SMP_W-1:0] y_last = y_before[j*SMP_W+:SMP_W];
      wire signed [ SMP_W-1:0] z_last = z_before[j*SMP_W+:SMP_W];
      wire signed [TERM_W-1:0] cross_a = y_now * z_last;
      wire signed [TERM_W-1:0] cross_b = y_last * z_now;
      assign term_next[j*TERM_W+:TERM_W] = cross_a - cross_b;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_valid_reg <= 1'b0;
      term_valid_reg <= 1'b0;
    end else begin
      prev_valid_reg <= in_gated_reg || (prev_valid_reg && in_gate_reg);
      term_valid_reg <= in_gated_reg && prev_valid_reg && !prev_erase_reg &&
          in_erase_reg == {LANES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (in_gated_reg) begin
      prev_data_reg  <= in_data_reg[(LANES-1)*SMP_W+:SMP_W];
      prev_ideal_reg <= in_ideal_reg[(LANES-1)*SMP_W+:SMP_W];
      prev_erase_reg <= in_erase_reg[LANES-1];
      term_reg       <= term_next;
    end
  end

  // Stages 3 and 4: beat sum and its magnitude
  reg signed [TED_W-1:0] ted_reg;
  reg ted_valid_reg;
  reg [TED_W-1:0] phase_beat_reg;
  reg phase_beat_valid_reg;
  wire signed [TED_W-1:0] term_0 = {{(TED_W - TERM_W) {term_reg[TERM_W-1]}}, term_reg[0+:TERM_W]};
  wire signed [TED_W-1:0] term_1 = {
    {(TED_W - TERM_W) {term_reg[2*TERM_W-1]}}, term_reg[TERM_W+:TERM_W]
  };
  wire signed [TED_W-1:0] term_2 = {
    {(TED_W - TERM_W) {term_reg[3*TERM_W-1]}}, term_reg[2*TERM_W+:TERM_W]
  };
  wire signed [TED_W-1:0] term_3 = {
    {(TED_W - TERM_W) {term_reg[4*TERM_W-1]}}, term_reg[3*TERM_W+:TERM_W]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      ted_valid_reg        <= 1'b0;
      phase_beat_valid_reg <= 1'b0;
      ted_reg              <= {TED_W{1'b0}};
      phase_beat_reg       <= {TED_W{1'b0}};
    end else begin
      ted_valid_reg <= term_valid_reg;
      phase_beat_valid_reg <= ted_valid_reg;
      ted_reg <= (term_0 + term_1) + (term_2 + term_3);
      if (!ted_valid_reg) phase_beat_reg <= {TED_W{1'b0}};
      else if (ted_reg[TED_W-1]) phase_beat_reg <= -ted_reg;
      else phase_beat_reg <= ted_reg;
    end
  end

  // Align the sector end with the error pipeline
  reg [ERR_DELAY-1:0] done_delay_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_delay_reg <= {ERR_DELAY{1'b0}};
    end else begin
      done_delay_reg <= {done_delay_reg[ERR_DELAY-2:0], fe_done_valid};
    end
  end

  wire publish = done_delay_reg[ERR_DELAY-1];

  // Sector accumulators
  reg [ACC_W-1:0] err_sum_reg;
  reg [ACC_W-1:0] err_count_reg;
  wire [  ACC_W:0] err_sum_add = {1'b0, err_sum_reg} + {{(ACC_W + 1 - BEAT_SUM_W) {1'b0}}, beat_sum_reg};
  wire [  ACC_W:0] err_count_add = {1'b0, err_count_reg} + {{(ACC_W + 1 - COUNT_W) {1'b0}}, beat_count_reg};
  wire [ACC_W-1:0] err_sum_next = err_sum_add[ACC_W] ? ACC_MAX : err_sum_add[ACC_W-1:0];
  wire [ACC_W-1:0] err_count_next = err_count_add[ACC_W] ? ACC_MAX : err_count_add[ACC_W-1:0];
  reg [ACC_W-1:0] phase_sum_reg;
  reg [ACC_W-1:0] phase_count_reg;
  wire [  ACC_W:0] phase_sum_add = {1'b0, phase_sum_reg} +
      {{(ACC_W + 1 - TED_W) {1'b0}}, phase_beat_reg};
  wire [ACC_W:0] phase_count_add = {1'b0, phase_count_reg} + {{ACC_W{1'b0}}, phase_beat_valid_reg};
  wire [ACC_W-1:0] phase_sum_next = phase_sum_add[ACC_W] ? ACC_MAX : phase_sum_add[ACC_W-1:0];
  wire [ACC_W-1:0] phase_count_next = phase_count_add[ACC_W] ? ACC_MAX : phase_count_add[ACC_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || publish) begin
      err_sum_reg     <= {ACC_W{1'b0}};
      err_count_reg   <= {ACC_W{1'b0}};
      phase_sum_reg   <= {ACC_W{1'b0}};
      phase_count_reg <= {ACC_W{1'b0}};
    end else begin
      err_sum_reg     <= err_sum_next;
      err_count_reg   <= err_count_next;
      phase_sum_reg   <= phase_sum_next;
      phase_count_reg <= phase_count_next;
    end
  end

  // Capture loop state at the sector end
  reg [ 3:0] sync_err_hold_reg;
  reg [15:0] freq_hold_reg;
  reg [11:0] gain_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sync_err_hold_reg <= 4'd0;
      freq_hold_reg     <= 16'd0;
      gain_hold_reg     <= 12'd0;
    end else if (fe_done_valid) begin
      sync_err_hold_reg <= fe_sync_err;
      freq_hold_reg     <= tl_freq;
      gain_hold_reg     <= agc_gain;
    end
  end

  // Publish the front-end metrics together
  reg [ACC_W-1:0] last_err_sum_reg;
  reg [ACC_W-1:0] last_err_count_reg;
  reg [ACC_W-1:0] last_phase_sum_reg;
  reg [ACC_W-1:0] last_phase_count_reg;
  reg [      3:0] last_sync_err_reg;
  reg [     15:0] last_freq_reg;
  reg [     11:0] last_gain_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_err_sum_reg     <= {ACC_W{1'b0}};
      last_err_count_reg   <= {ACC_W{1'b0}};
      last_phase_sum_reg   <= {ACC_W{1'b0}};
      last_phase_count_reg <= {ACC_W{1'b0}};
      last_sync_err_reg    <= 4'd0;
      last_freq_reg        <= 16'd0;
      last_gain_reg        <= 12'd0;
    end else if (publish) begin
      last_err_sum_reg     <= err_sum_next;
      last_err_count_reg   <= err_count_next;
      last_phase_sum_reg   <= phase_sum_next;
      last_phase_count_reg <= phase_count_next;
      last_sync_err_reg    <= sync_err_hold_reg;
      last_freq_reg        <= freq_hold_reg;
      last_gain_reg        <= gain_hold_reg;
    end
  end

  // Event counters, read as their last snapshot
  wire [ACC_W-1:0] lowrel_snap;
  wire [ACC_W-1:0] sectors_snap;
  wire [ACC_W-1:0] fails_snap;
  wire [ACC_W-1:0] cuts_snap;
  wire [ACC_W-1:0] overruns_snap;
  wire [ACC_W-1:0] sync_miss_snap;
  wire [ACC_W-1:0] sync_backup_snap;
  wire [ACC_W-1:0] ta_snap;
  wire [ACC_W-1:0] stall_total_snap;

  wp_metrics_count #(
      .INC_W(4)
  ) u_lowrel (
      .clk     (clk),
      .rst_n   (rst_n),
      .snap    (met_snap),
      .inc     (det_lowrel_inc),
      .snapshot(lowrel_snap)
  );

  wp_metrics_count u_sectors (
      .clk     (clk),
      .rst_n   (rst_n),
      .snap    (met_snap),
      .inc     (met_sec_valid),
      .snapshot(sectors_snap)
  );

  wp_metrics_count u_fails (
      .clk     (clk),
      .rst_n   (rst_n),
      .snap    (met_snap),
      .inc     (met_sec_valid && met_sec_fail),
      .snapshot(fails_snap)
  );

  wp_metrics_count u_cuts (
      .clk     (clk),
      .rst_n   (rst_n),
      .snap    (met_snap),
      .inc     (met_sec_valid && met_sec_cut),
      .snapshot(cuts_snap)
  );

  wp_metrics_count u_overruns (
      .clk     (clk),
      .rst_n   (rst_n),
      .snap    (met_snap),
      .inc     (met_sec_valid && met_sec_overrun),
      .snapshot(overruns_snap)
  );

  wp_metrics_count u_sync_miss (
      .clk     (clk),
      .rst_n   (rst_n),
      .snap    (met_snap),
      .inc     (fe_done_valid && fe_done_status == `WP_FE_ST_NOSYNC),
      .snapshot(sync_miss_snap)
  );

  wp_metrics_count u_sync_backup (
      .clk     (clk),
      .rst_n   (rst_n),
      .snap    (met_snap),
      .inc     (fe_done_valid && fe_done_backup),
      .snapshot(sync_backup_snap)
  );

  wp_metrics_count u_ta (
      .clk     (clk),
      .rst_n   (rst_n),
      .snap    (met_snap),
      .inc     (fe_done_valid && fe_done_ta),
      .snapshot(ta_snap)
  );

  wp_metrics_count #(
      .INC_W(16)
  ) u_stall_total (
      .clk     (clk),
      .rst_n   (rst_n),
      .snap    (met_snap),
      .inc     (dec_done_valid ? dec_done_stalls : 16'd0),
      .snapshot(stall_total_snap)
  );

  // Last released sector and last decode
  reg [ `WP_TU_GLOB_W-1:0] iter_global_reg;
  reg [  `WP_TU_LOC_W-1:0] iter_local_reg;
  reg [`WP_TU_UNSAT_W-1:0] iter_unsat_reg;
  reg [              15:0] stall_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      iter_global_reg <= {`WP_TU_GLOB_W{1'b0}};
      iter_local_reg  <= {`WP_TU_LOC_W{1'b0}};
      iter_unsat_reg  <= {`WP_TU_UNSAT_W{1'b0}};
      stall_last_reg  <= 16'd0;
    end else begin
      if (met_sec_valid) begin
        iter_global_reg <= met_sec_glob;
        iter_local_reg  <= met_sec_loc;
        iter_unsat_reg  <= met_sec_unsat;
      end
      if (dec_done_valid) stall_last_reg <= dec_done_stalls;
    end
  end

  // Read port
  reg [31:0] rd_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_data_reg <= 32'd0;
    end else begin
      case (met_rd_addr)
        ADDR_EQ_ERR_SUM:   rd_data_reg <= last_err_sum_reg;
        ADDR_EQ_ERR_COUNT: rd_data_reg <= last_err_count_reg;
        ADDR_SYNC_ERR:     rd_data_reg <= {28'd0, last_sync_err_reg};
        ADDR_FREQ:         rd_data_reg <= {16'd0, last_freq_reg};
        ADDR_AGC_GAIN:     rd_data_reg <= {20'd0, last_gain_reg};
        ADDR_LOWREL:       rd_data_reg <= lowrel_snap;
        ADDR_ITER: begin
          rd_data_reg <= {4'd0, iter_unsat_reg, 4'd0, iter_local_reg, 5'd0, iter_global_reg};
        end
        ADDR_SECTORS:      rd_data_reg <= sectors_snap;
        ADDR_FAILS:        rd_data_reg <= fails_snap;
        ADDR_STALL_LAST:   rd_data_reg <= {16'd0, stall_last_reg};
        ADDR_STALL_TOTAL:  rd_data_reg <= stall_total_snap;
        ADDR_PHASE_SUM:    rd_data_reg <= last_phase_sum_reg;
        ADDR_PHASE_COUNT:  rd_data_reg <= last_phase_count_reg;
        ADDR_CUTS:         rd_data_reg <= cuts_snap;
        ADDR_OVERRUNS:     rd_data_reg <= overruns_snap;
        ADDR_SYNC_MISS:    rd_data_reg <= sync_miss_snap;
        ADDR_SYNC_BACKUP:  rd_data_reg <= sync_backup_snap;
        ADDR_TA:           rd_data_reg <= ta_snap;
        default:           rd_data_reg <= 32'd0;
      endcase
    end
  end

  assign met_rd_data = rd_data_reg;

  // Square of a sample error, at most 255 squared
  function automatic [SQ_W-1:0] square_of;
    input signed [DIFF_W-1:0] value;
    // The top two product bits are always zero
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [2*DIFF_W-1:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      product   = value * value;
      square_of = product[SQ_W-1:0];
    end
  endfunction

endmodule
