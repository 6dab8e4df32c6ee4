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
  localparam [`WP_MET_ADDR_W-1:0] ADDR_EQ_ERR_SUM = 4'd0;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_EQ_ERR_COUNT = 4'd1;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_SYNC_ERR = 4'd2;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_FREQ = 4'd3;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_AGC_GAIN = 4'd4;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_LOWREL = 4'd5;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_ITER = 4'd6;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_SECTORS = 4'd7;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_FAILS = 4'd8;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_STALL_LAST = 4'd9;
  localparam [`WP_MET_ADDR_W-1:0] ADDR_STALL_TOTAL = 4'd10;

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

  always @(posedge clk) begin
    if (!rst_n) begin
      err_sum_reg   <= {ACC_W{1'b0}};
      err_count_reg <= {ACC_W{1'b0}};
    end else if (publish) begin
      err_sum_reg   <= {ACC_W{1'b0}};
      err_count_reg <= {ACC_W{1'b0}};
    end else begin
      err_sum_reg   <= err_sum_next;
      err_count_reg <= err_count_next;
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
  reg [      3:0] last_sync_err_reg;
  reg [     15:0] last_freq_reg;
  reg [     11:0] last_gain_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_err_sum_reg   <= {ACC_W{1'b0}};
      last_err_count_reg <= {ACC_W{1'b0}};
      last_sync_err_reg  <= 4'd0;
      last_freq_reg      <= 16'd0;
      last_gain_reg      <= 12'd0;
    end else if (publish) begin
      last_err_sum_reg   <= err_sum_next;
      last_err_count_reg <= err_count_next;
      last_sync_err_reg  <= sync_err_hold_reg;
      last_freq_reg      <= freq_hold_reg;
      last_gain_reg      <= gain_hold_reg;
    end
  end

  // Low-reliability LLR count
  reg  [ACC_W-1:0] lowrel_reg;
  wire [  ACC_W:0] lowrel_add = {1'b0, lowrel_reg} + {{(ACC_W - 3) {1'b0}}, det_lowrel_inc};

  always @(posedge clk) begin
    if (!rst_n) begin
      lowrel_reg <= {ACC_W{1'b0}};
    end else if (lowrel_add[ACC_W]) begin
      lowrel_reg <= ACC_MAX;
    end else begin
      lowrel_reg <= lowrel_add[ACC_W-1:0];
    end
  end

  // Retired sectors
  reg [`WP_TU_GLOB_W-1:0] iter_global_reg;
  reg [ `WP_TU_LOC_W-1:0] iter_local_reg;
  reg [        ACC_W-1:0] sectors_reg;
  reg [        ACC_W-1:0] fails_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      iter_global_reg <= {`WP_TU_GLOB_W{1'b0}};
      iter_local_reg  <= {`WP_TU_LOC_W{1'b0}};
      sectors_reg     <= {ACC_W{1'b0}};
      fails_reg       <= {ACC_W{1'b0}};
    end else if (met_sec_valid) begin
      iter_global_reg <= met_sec_glob;
      iter_local_reg  <= met_sec_loc;
      if (sectors_reg != ACC_MAX) begin
        sectors_reg <= sectors_reg + 1'b1;
      end
      if (met_sec_fail && fails_reg != ACC_MAX) begin
        fails_reg <= fails_reg + 1'b1;
      end
    end
  end

  // Decoder stall cycles
  reg  [     15:0] stall_last_reg;
  reg  [ACC_W-1:0] stall_total_reg;
  wire [  ACC_W:0] stall_add = {1'b0, stall_total_reg} + {{(ACC_W - 15) {1'b0}}, dec_done_stalls};

  always @(posedge clk) begin
    if (!rst_n) begin
      stall_last_reg  <= 16'd0;
      stall_total_reg <= {ACC_W{1'b0}};
    end else if (dec_done_valid) begin
      stall_last_reg  <= dec_done_stalls;
      stall_total_reg <= stall_add[ACC_W] ? ACC_MAX : stall_add[ACC_W-1:0];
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
        ADDR_LOWREL:       rd_data_reg <= lowrel_reg;
        ADDR_ITER: begin
          rd_data_reg <= {20'd0, iter_local_reg, 5'd0, iter_global_reg};
        end
        ADDR_SECTORS:      rd_data_reg <= sectors_reg;
        ADDR_FAILS:        rd_data_reg <= fails_reg;
        ADDR_STALL_LAST:   rd_data_reg <= {16'd0, stall_last_reg};
        ADDR_STALL_TOTAL:  rd_data_reg <= stall_total_reg;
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
