// Sync-mark fit score
`include "wp_defs.vh"

module wp_frame_score #(
    parameter integer SCORE_W  = 22,
    parameter integer ENERGY_W = 19
) (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire                                          s_valid,
    input  wire [(`WP_SYNC_W+`WP_LANES-1)*`WP_SMP_W-1:0] s_window,
    input  wire [                     `WP_SYNC_W*15-1:0] ref_booth,
    input  wire [                           SCORE_W-2:0] ref_offset,
    input  wire [                `WP_LANES*ENERGY_W-1:0] s_energy,
    output wire                                          m_valid,
    output wire [                 `WP_LANES*SCORE_W-1:0] m_score
);

  localparam integer LANES = `WP_LANES;
  localparam integer MARK_W = `WP_SYNC_W;
  localparam integer SMP_W = `WP_SMP_W;
  localparam integer DIGITS = 5;
  localparam integer DIGIT_W = 3;
  localparam integer ROW_W = SMP_W + 1;
  localparam integer GROUP_TAPS = 2;
  localparam integer GROUPS = MARK_W / GROUP_TAPS;
  localparam integer ROW_SPAN = ROW_W + 2 * (DIGITS - 1);
  localparam integer GROUP_W = ROW_SPAN + 1 + $clog2(GROUP_TAPS);
  localparam integer HALF_W = SCORE_W - 1;


  // Digit rows of every product, unsigned with the sign bit flipped
  wire [ROW_W-1:0] row[0:LANES*MARK_W*DIGITS-1];

  genvar gl, gi, gd;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
      for (gi = 0; gi < MARK_W; gi = gi + 1) begin : g_tap
        wire [SMP_W-1:0] sample = s_window[(gl+gi)*SMP_W+:SMP_W];

        for (gd = 0; gd < DIGITS; gd = gd + 1) begin : g_digit
          wire [DIGIT_W-1:0] digit = ref_booth[(gi*DIGITS+gd)*DIGIT_W+:DIGIT_W];
          wire [  ROW_W-1:0] magnitude = digit[2] ? {sample, 1'b0} :
              digit[1] ? {sample[SMP_W-1], sample} : {ROW_W{1'b0}};
          wire [ROW_W-1:0] signed_row = digit[0] ? ~magnitude : magnitude;

          assign row[(gl*MARK_W+gi)*DIGITS+gd] = {~signed_row[ROW_W-1], signed_row[ROW_W-2:0]};
        end
      end
    end
  endgenerate

  // Stage 1: rows summed over pairs of taps
  reg               a_valid_reg;
  reg [GROUP_W-1:0] a_group_reg [0:LANES*GROUPS-1];
  reg [GROUP_W-1:0] group_sum   [0:LANES*GROUPS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= s_valid;
    end
  end

  always @* begin : p_group
    integer l;
    integer g;
    integer i;
    integer d;

    for (l = 0; l < LANES; l = l + 1) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        group_sum[l*GROUPS+g] = {GROUP_W{1'b0}};
        for (i = g * GROUP_TAPS; i < (g + 1) * GROUP_TAPS; i = i + 1) begin
          for (d = 0; d < DIGITS; d = d + 1) begin
            group_sum[l*GROUPS+g] = group_sum[l*GROUPS+g] +
                ({{(GROUP_W - ROW_W) {1'b0}}, row[(l*MARK_W+i)*DIGITS+d]} << (2 * d));
          end
        end
      end
    end
  end

  always @(posedge clk) begin : p_loop_1
    integer j;

    if (s_valid) begin
      for (j = 0; j < LANES * GROUPS; j = j + 1) a_group_reg[j] <= group_sum[j];
    end
  end

  // Stage 2: lane totals with the row offset, modulo the half-score range
  reg              b_valid_reg;
  reg [HALF_W-1:0] b_half_reg  [0:LANES-1];
  reg [HALF_W-1:0] lane_sum    [0:LANES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
    end
  end

  always @* begin : p_lane
    integer l;
    integer g;

    for (l = 0; l < LANES; l = l + 1) begin
      lane_sum[l] = ref_offset;
      for (g = 0; g < GROUPS; g = g + 1) begin
        lane_sum[l] = lane_sum[l] + {{(HALF_W - GROUP_W) {1'b0}}, a_group_reg[l*GROUPS+g]};
      end
    end
  end

  always @(posedge clk) begin : p_loop_2
    integer l;

    if (a_valid_reg) begin
      for (l = 0; l < LANES; l = l + 1) b_half_reg[l] <= lane_sum[l];
    end
  end

  // Stage 3: score of each lane, twice the correlation less the window energy
  reg                     c_valid_reg;
  reg [LANES*SCORE_W-1:0] c_score_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
    end
  end

  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_score
      wire [SCORE_W-1:0] energy = {{(SCORE_W - ENERGY_W) {1'b0}}, s_energy[gl*ENERGY_W+:ENERGY_W]};

      always @(posedge clk) begin
        if (b_valid_reg) c_score_reg[gl*SCORE_W+:SCORE_W] <= {b_half_reg[gl], 1'b0} - energy;
      end
    end
  endgenerate

  assign m_valid = c_valid_reg;
  assign m_score = c_score_reg;

endmodule
