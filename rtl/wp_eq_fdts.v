// Equalizer tentative decisions
`include "wp_defs.vh"

module wp_eq_fdts #(
    parameter integer PATTERNS = 16,
    parameter integer HYPS     = 4,
    parameter integer KW       = 18
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    s_valid,
    input  wire [  `WP_BEAT_W-1:0] s_data,
    input  wire                    s_train,
    input  wire [             7:0] s_ref_real,
    input  wire [             7:0] s_ref_imag,
    input  wire [             7:0] coef_s0,
    input  wire [            15:0] coef_s1,
    input  wire [            31:0] coef_s2,
    input  wire [   4*HYPS*KW-1:0] near_max,
    input  wire [   4*HYPS*KW-1:0] near_min,
    input  wire [        4*KW-1:0] cm01,
    input  wire [        4*KW-1:0] cp01,
    input  wire [        4*KW-1:0] cm23,
    input  wire [        4*KW-1:0] cp23,
    input  wire [        4*KW-1:0] far_low,
    input  wire [        4*KW-1:0] far_cross,
    input  wire [        4*KW-1:0] far_high,
    input  wire [`WP_TARGET_W-1:0] target,
    output wire                    m_valid,
    output wire [  `WP_BEAT_W-1:0] m_data,
    output wire [  `WP_BEAT_W-1:0] m_ideal,
    output wire [   `WP_LANES-1:0] m_dec,
    output wire                    m_train
);

  localparam integer LANES = `WP_LANES;
  localparam integer SMP_W = `WP_SMP_W;
  localparam integer GW = `WP_TAP_W;
  localparam integer CW = 8;
  localparam integer ZW = 10;
  localparam integer NEAR = 4;
  localparam integer FAR = PATTERNS / NEAR;
  localparam signed [ZW-1:0] IDEAL_MAX = 127;
  localparam signed [ZW-1:0] IDEAL_MIN = -128;

  // Metric bounds from the sample and target tap ranges
  localparam integer SMP_MAX = 1 << (SMP_W - 1);
  localparam integer TAP_MAX = 1 << (GW - 1);
  localparam integer WEIGHT_MAX = 3 * TAP_MAX;
  localparam integer WEIGHT_SUM = 6 * TAP_MAX;
  localparam integer PROD_MAX = WEIGHT_MAX * SMP_MAX;
  localparam integer CORR_MAX = WEIGHT_SUM * SMP_MAX;
  localparam integer ENERGY_MAX = 14 * TAP_MAX * TAP_MAX;
  localparam integer NEAR_MAX = 2 * TAP_MAX * WEIGHT_SUM;
  localparam integer HALF_MAX = 2 * CORR_MAX + 2 * NEAR_MAX + ENERGY_MAX;
  localparam integer SUM_MAX = 2 * HALF_MAX;
  localparam integer MW = $clog2(PROD_MAX + 1) + 1;
  localparam integer YW = $clog2(CORR_MAX + 1) + 1;
  localparam integer HW = $clog2(HALF_MAX + 1) + 1;
  localparam integer TW = $clog2(SUM_MAX + 1) + 1;
  localparam integer PW = (HW > KW ? HW : KW) + 1;


  // Six samples: two of the previous beat, then this beat
  reg         [2*SMP_W-1:0] y_tail_reg;
  wire signed [  SMP_W-1:0] y6         [0:5];

  assign y6[0] = y_tail_reg[0+:SMP_W];
  assign y6[1] = y_tail_reg[SMP_W+:SMP_W];

  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_y6
      assign y6[2+gl] = s_data[gl*SMP_W+:SMP_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      y_tail_reg <= {(2 * SMP_W) {1'b0}};
    end else if (s_valid) begin
      y_tail_reg <= s_data[2*SMP_W+:2*SMP_W];
    end
  end

  // Widen samples and weights
  wire signed [MW-1:0] y6w [     0:5];
  wire signed [MW-1:0] c0w;
  wire signed [MW-1:0] c1w [     0:1];
  wire signed [MW-1:0] c2w [0:HYPS-1];

  generate
    for (gl = 0; gl < 6; gl = gl + 1) begin : g_y6w
      assign y6w[gl] = {{(MW - SMP_W) {y6[gl][SMP_W-1]}}, y6[gl]};
    end
    for (gl = 0; gl < 2; gl = gl + 1) begin : g_c1w
      assign c1w[gl] = {{(MW - CW) {coef_s1[gl*CW+CW-1]}}, coef_s1[gl*CW+:CW]};
    end
    for (gl = 0; gl < HYPS; gl = gl + 1) begin : g_c2w
      assign c2w[gl] = {{(MW - CW) {coef_s2[gl*CW+CW-1]}}, coef_s2[gl*CW+:CW]};
    end
  endgenerate
  assign c0w = {{(MW - CW) {coef_s0[CW-1]}}, coef_s0};

  // Stage 1: weighted samples per lane
  reg                         f1_valid_reg;
  reg        [`WP_BEAT_W-1:0] f1_data_reg;
  reg signed [        MW-1:0] f1_p0_reg    [     0:LANES-1];
  reg signed [        MW-1:0] f1_p1_reg    [   0:2*LANES-1];
  reg signed [        MW-1:0] f1_p2_reg    [0:HYPS*LANES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin : p_loop_1
    integer j;
    integer q;

    if (s_valid) begin
      f1_data_reg <= {y6[3], y6[2], y6[1], y6[0]};
      for (j = 0; j < LANES; j = j + 1) begin
        f1_p0_reg[j] <= c0w * y6w[j];
        for (q = 0; q < 2; q = q + 1) f1_p1_reg[2*j+q] <= c1w[q] * y6w[j+1];
        for (q = 0; q < HYPS; q = q + 1) f1_p2_reg[HYPS*j+q] <= c2w[q] * y6w[j+2];
      end
    end
  end

  // Widen stage 1 for the sums
  wire signed [YW-1:0] p0w[0:LANES-1];
  wire signed [YW-1:0] p1w[0:2*LANES-1];
  wire signed [YW-1:0] p2w[0:HYPS*LANES-1];

  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_p0w
      assign p0w[gl] = {{(YW - MW) {f1_p0_reg[gl][MW-1]}}, f1_p0_reg[gl]};
    end
    for (gl = 0; gl < 2 * LANES; gl = gl + 1) begin : g_p1w
      assign p1w[gl] = {{(YW - MW) {f1_p1_reg[gl][MW-1]}}, f1_p1_reg[gl]};
    end
    for (gl = 0; gl < HYPS * LANES; gl = gl + 1) begin : g_p2w
      assign p2w[gl] = {{(YW - MW) {f1_p2_reg[gl][MW-1]}}, f1_p2_reg[gl]};
    end
  endgenerate

  // Stage 2: hypothesis correlations
  reg                         f2_valid_reg;
  reg        [`WP_BEAT_W-1:0] f2_data_reg;
  reg signed [        YW-1:0] f2_corr_reg  [0:HYPS*LANES-1];
  reg signed [        YW-1:0] f2_d01_reg   [     0:LANES-1];
  reg signed [        YW-1:0] f2_d23_reg   [     0:LANES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      f2_valid_reg <= 1'b0;
    end else begin
      f2_valid_reg <= f1_valid_reg;
    end
  end

  always @(posedge clk) begin : p_loop_2
    integer j;
    integer q;

    if (f1_valid_reg) begin
      f2_data_reg <= f1_data_reg;
      for (j = 0; j < LANES; j = j + 1) begin
        for (q = 0; q < HYPS; q = q + 1) begin
          f2_corr_reg[HYPS*j+q] <= p0w[j] + p1w[2*j+(q>>1)] + p2w[HYPS*j+q];
        end
        f2_d01_reg[j] <= p2w[HYPS*j+1] - p2w[HYPS*j];
        f2_d23_reg[j] <= p2w[HYPS*j+3] - p2w[HYPS*j+2];
      end
    end
  end

  // Widen correlations and thresholds
  wire signed [HW-1:0] corr2[0:HYPS*LANES-1];
  wire signed [PW-1:0] d01x2[0:LANES-1];
  wire signed [PW-1:0] d23x2[0:LANES-1];
  wire signed [HW-1:0] near_max_w[0:NEAR*HYPS-1];
  wire signed [HW-1:0] near_min_w[0:NEAR*HYPS-1];
  wire signed [PW-1:0] cm01w[0:NEAR-1];
  wire signed [PW-1:0] cp01w[0:NEAR-1];
  wire signed [PW-1:0] cm23w[0:NEAR-1];
  wire signed [PW-1:0] cp23w[0:NEAR-1];

  generate
    for (gl = 0; gl < HYPS * LANES; gl = gl + 1) begin : g_corr2
      assign corr2[gl] = {{(HW - YW - 1) {f2_corr_reg[gl][YW-1]}}, f2_corr_reg[gl], 1'b0};
    end
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_dx2
      assign d01x2[gl] = {{(PW - YW - 1) {f2_d01_reg[gl][YW-1]}}, f2_d01_reg[gl], 1'b0};
      assign d23x2[gl] = {{(PW - YW - 1) {f2_d23_reg[gl][YW-1]}}, f2_d23_reg[gl], 1'b0};
    end
    for (gl = 0; gl < NEAR * HYPS; gl = gl + 1) begin : g_nw
      assign near_max_w[gl] = near_max[gl*KW+:HW];
      assign near_min_w[gl] = near_min[gl*KW+:HW];
    end
    for (gl = 0; gl < NEAR; gl = gl + 1) begin : g_cw
      assign cm01w[gl] = {{(PW - KW) {cm01[gl*KW+KW-1]}}, cm01[gl*KW+:KW]};
      assign cp01w[gl] = {{(PW - KW) {cp01[gl*KW+KW-1]}}, cp01[gl*KW+:KW]};
      assign cm23w[gl] = {{(PW - KW) {cm23[gl*KW+KW-1]}}, cm23[gl*KW+:KW]};
      assign cp23w[gl] = {{(PW - KW) {cp23[gl*KW+KW-1]}}, cp23[gl*KW+:KW]};
    end
  endgenerate

  // Stage 3: best hypothesis of each pair for the two newest fed-back bits
  // The far part of a metric depends on the pair and the two older fed-back
  // bits only, so it is taken out of the pair maxima and minima here and
  // compared as a constant in stage 4.
  reg                          f3_valid_reg;
  reg         [`WP_BEAT_W-1:0] f3_data_reg;
  reg signed  [        HW-1:0] f3_max01_reg [     0:NEAR*LANES-1];
  reg signed  [        HW-1:0] f3_max23_reg [     0:NEAR*LANES-1];
  reg signed  [        HW-1:0] f3_min01_reg [     0:NEAR*LANES-1];
  reg signed  [        HW-1:0] f3_min23_reg [     0:NEAR*LANES-1];

  wire signed [        HW-1:0] half_max     [0:NEAR*LANES*HYPS-1];
  wire signed [        HW-1:0] half_min     [0:NEAR*LANES*HYPS-1];
  wire        [           3:0] pick         [     0:NEAR*LANES-1];

  genvar gp, gq;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
      for (gp = 0; gp < NEAR; gp = gp + 1) begin : g_near
        assign pick[gl*NEAR+gp] = {
          d23x2[gl] < cp23w[gp], d01x2[gl] < cp01w[gp], d23x2[gl] > cm23w[gp], d01x2[gl] > cm01w[gp]
        };

        for (gq = 0; gq < HYPS; gq = gq + 1) begin : g_hyp
          assign half_max[(gl*NEAR+gp)*HYPS+gq] = corr2[HYPS*gl+gq] - near_max_w[gq*NEAR+gp];
          assign half_min[(gl*NEAR+gp)*HYPS+gq] = corr2[HYPS*gl+gq] - near_min_w[gq*NEAR+gp];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      f3_valid_reg <= 1'b0;
    end else begin
      f3_valid_reg <= f2_valid_reg;
    end
  end

  always @(posedge clk) begin : p_loop_3
    integer p;

    if (f2_valid_reg) begin
      f3_data_reg <= f2_data_reg;
      for (p = 0; p < NEAR * LANES; p = p + 1) begin
        f3_max01_reg[p] <= pick[p][0] ? half_max[p*HYPS+1] : half_max[p*HYPS];
        f3_max23_reg[p] <= pick[p][1] ? half_max[p*HYPS+3] : half_max[p*HYPS+2];
        f3_min01_reg[p] <= pick[p][2] ? half_min[p*HYPS+1] : half_min[p*HYPS];
        f3_min23_reg[p] <= pick[p][3] ? half_min[p*HYPS+3] : half_min[p*HYPS+2];
      end
    end
  end

  // Widen the pair metrics and the far thresholds for the tests
  wire signed [TW-1:0] max01w[0:NEAR*LANES-1];
  wire signed [TW-1:0] max23w[0:NEAR*LANES-1];
  wire signed [TW-1:0] min01w[0:NEAR*LANES-1];
  wire signed [TW-1:0] min23w[0:NEAR*LANES-1];
  wire signed [TW-1:0] far_low_w[0:FAR-1];
  wire signed [TW-1:0] far_cross_w[0:FAR-1];
  wire signed [TW-1:0] far_high_w[0:FAR-1];

  generate
    for (gp = 0; gp < NEAR * LANES; gp = gp + 1) begin : g_pair_w
      assign max01w[gp] = {{(TW - HW) {f3_max01_reg[gp][HW-1]}}, f3_max01_reg[gp]};
      assign max23w[gp] = {{(TW - HW) {f3_max23_reg[gp][HW-1]}}, f3_max23_reg[gp]};
      assign min01w[gp] = {{(TW - HW) {f3_min01_reg[gp][HW-1]}}, f3_min01_reg[gp]};
      assign min23w[gp] = {{(TW - HW) {f3_min23_reg[gp][HW-1]}}, f3_min23_reg[gp]};
    end
    for (gp = 0; gp < FAR; gp = gp + 1) begin : g_far_w
      assign far_low_w[gp]   = {{(TW - KW) {far_low[gp*KW+KW-1]}}, far_low[gp*KW+:KW]};
      assign far_cross_w[gp] = {{(TW - KW) {far_cross[gp*KW+KW-1]}}, far_cross[gp*KW+:KW]};
      assign far_high_w[gp]  = {{(TW - KW) {far_high[gp*KW+KW-1]}}, far_high[gp*KW+:KW]};
    end
  endgenerate

  // Stage 4: decision for every feedback pattern
  // The four pair sums of a near pattern serve its four far patterns, each
  // compared with the far threshold of the two pairs.
  reg                              f4_valid_reg;
  reg         [    `WP_BEAT_W-1:0] f4_data_reg;
  reg         [PATTERNS*LANES-1:0] f4_cand_reg;
  wire        [PATTERNS*LANES-1:0] cand;
  wire signed [            TW-1:0] sum_low      [0:NEAR*LANES-1];
  wire signed [            TW-1:0] sum_low_high [0:NEAR*LANES-1];
  wire signed [            TW-1:0] sum_high_low [0:NEAR*LANES-1];
  wire signed [            TW-1:0] sum_high     [0:NEAR*LANES-1];

  generate
    for (gp = 0; gp < NEAR * LANES; gp = gp + 1) begin : g_pair_sum
      assign sum_low[gp]      = max01w[gp] + min01w[gp];
      assign sum_low_high[gp] = max01w[gp] + min23w[gp];
      assign sum_high_low[gp] = max23w[gp] + min01w[gp];
      assign sum_high[gp]     = max23w[gp] + min23w[gp];
    end

    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_cand_lane
      for (gp = 0; gp < PATTERNS; gp = gp + 1) begin : g_cand
        localparam integer N = gl * NEAR + gp % NEAR;
        localparam integer F = gp / NEAR;

        assign cand[gl*PATTERNS+gp] =
            (sum_low[N] > far_low_w[F] && sum_low_high[N] > far_cross_w[F]) ||
            (sum_high_low[N] > far_cross_w[F] && sum_high[N] > far_high_w[F]);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      f4_valid_reg <= 1'b0;
    end else begin
      f4_valid_reg <= f3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (f3_valid_reg) begin
      f4_data_reg <= f3_data_reg;
      f4_cand_reg <= cand;
    end
  end

  // Preamble phase: quadrature sums of the last four beats
  localparam integer QW = SMP_W + 1;
  localparam integer QSUM_W = QW + 2;
  localparam integer REF_W = 8;
  localparam integer QPROD_W = QSUM_W + REF_W;
  localparam integer QCORR_W = QPROD_W + 1;

  reg                       t1_train_reg;
  reg                       t2_train_reg;
  reg                       t3_train_reg;
  reg                       f4_train_reg;
  reg signed  [     QW-1:0] t1_i_reg;
  reg signed  [     QW-1:0] t1_q_reg;
  reg signed  [  REF_W-1:0] t1_ref_real_reg;
  reg signed  [  REF_W-1:0] t1_ref_imag_reg;
  reg signed  [     QW-1:0] quad_i_hist_reg [0:2];
  reg signed  [     QW-1:0] quad_q_hist_reg [0:2];
  reg signed  [ QSUM_W-1:0] t2_i_reg;
  reg signed  [ QSUM_W-1:0] t2_q_reg;
  reg signed  [  REF_W-1:0] t2_ref_real_reg;
  reg signed  [  REF_W-1:0] t2_ref_imag_reg;
  reg signed  [QPROD_W-1:0] t3_imag_i_reg;
  reg signed  [QPROD_W-1:0] t3_real_q_reg;
  reg signed  [QPROD_W-1:0] t3_real_i_reg;
  reg signed  [QPROD_W-1:0] t3_imag_q_reg;
  reg         [  LANES-1:0] f4_pattern_reg;

  wire signed [     QW-1:0] beat_i;
  wire signed [     QW-1:0] beat_q;

  assign beat_i = {y6[2][SMP_W-1], y6[2]} - {y6[4][SMP_W-1], y6[4]};
  assign beat_q = {y6[3][SMP_W-1], y6[3]} - {y6[5][SMP_W-1], y6[5]};

  always @(posedge clk) begin
    if (!rst_n) begin
      t1_train_reg <= 1'b0;
      t2_train_reg <= 1'b0;
      t3_train_reg <= 1'b0;
      f4_train_reg <= 1'b0;
    end else begin
      t1_train_reg <= s_valid && s_train;
      t2_train_reg <= t1_train_reg;
      t3_train_reg <= t2_train_reg;
      f4_train_reg <= t3_train_reg;
    end
  end

  // Register the beat differences and the target reference
  always @(posedge clk) begin
    if (s_valid) begin
      t1_i_reg        <= beat_i;
      t1_q_reg        <= beat_q;
      t1_ref_real_reg <= s_ref_real;
      t1_ref_imag_reg <= s_ref_imag;
    end
  end

  // Sum over this beat and the three before it
  wire signed [QSUM_W-1:0] quad_i_sum = {{2{t1_i_reg[QW-1]}}, t1_i_reg} +
      {{2{quad_i_hist_reg[0][QW-1]}}, quad_i_hist_reg[0]} +
      {{2{quad_i_hist_reg[1][QW-1]}}, quad_i_hist_reg[1]} +
      {{2{quad_i_hist_reg[2][QW-1]}}, quad_i_hist_reg[2]};
  wire signed [QSUM_W-1:0] quad_q_sum = {{2{t1_q_reg[QW-1]}}, t1_q_reg} +
      {{2{quad_q_hist_reg[0][QW-1]}}, quad_q_hist_reg[0]} +
      {{2{quad_q_hist_reg[1][QW-1]}}, quad_q_hist_reg[1]} +
      {{2{quad_q_hist_reg[2][QW-1]}}, quad_q_hist_reg[2]};

  always @(posedge clk) begin : p_quad_hist
    integer j;

    if (!rst_n) begin
      for (j = 0; j < 3; j = j + 1) begin
        quad_i_hist_reg[j] <= {QW{1'b0}};
        quad_q_hist_reg[j] <= {QW{1'b0}};
      end
    end else if (f1_valid_reg) begin
      quad_i_hist_reg[0] <= t1_i_reg;
      quad_q_hist_reg[0] <= t1_q_reg;
      for (j = 1; j < 3; j = j + 1) begin
        quad_i_hist_reg[j] <= quad_i_hist_reg[j-1];
        quad_q_hist_reg[j] <= quad_q_hist_reg[j-1];
      end
    end
  end

  always @(posedge clk) begin
    if (f1_valid_reg) begin
      t2_i_reg        <= quad_i_sum;
      t2_q_reg        <= quad_q_sum;
      t2_ref_real_reg <= t1_ref_real_reg;
      t2_ref_imag_reg <= t1_ref_imag_reg;
    end
  end

  // Products with the reference
  always @(posedge clk) begin
    if (f2_valid_reg) begin
      t3_imag_i_reg <= t2_ref_imag_reg * t2_i_reg;
      t3_real_q_reg <= t2_ref_real_reg * t2_q_reg;
      t3_real_i_reg <= t2_ref_real_reg * t2_i_reg;
      t3_imag_q_reg <= t2_ref_imag_reg * t2_q_reg;
    end
  end

  // Pick the rotation of 1100 that fits best
  wire signed [QCORR_W-1:0] corr_a = {t3_imag_i_reg[QPROD_W-1], t3_imag_i_reg} +
      {t3_real_q_reg[QPROD_W-1], t3_real_q_reg};
  wire signed [QCORR_W-1:0] corr_b = {t3_real_i_reg[QPROD_W-1], t3_real_i_reg} -
      {t3_imag_q_reg[QPROD_W-1], t3_imag_q_reg};
  wire a_neg = corr_a[QCORR_W-1];
  wire a_zero = corr_a == {QCORR_W{1'b0}};
  wire b_neg = corr_b[QCORR_W-1];
  reg [LANES-1:0] rotation_bits;

  // Lane j holds sample 4n-2+j, so rotation r gives bit ((j + 2 + r) mod 4) < 2
  always @(*) begin
    if (!b_neg) rotation_bits = a_neg ? 4'b0110 : 4'b1100;
    else rotation_bits = (a_neg || a_zero) ? 4'b0011 : 4'b1001;
  end

  always @(posedge clk) begin
    if (f3_valid_reg) f4_pattern_reg <= rotation_bits;
  end

  // Stage 5: resolve the feedback chain and form ideal samples
  reg                    primed_reg;
  reg  [  `WP_LANES-1:0] hist_reg;
  reg                    f5_valid_reg;
  reg                    f5_train_reg;
  reg  [ `WP_BEAT_W-1:0] f5_data_reg;
  reg  [ `WP_BEAT_W-1:0] f5_ideal_reg;
  reg  [  `WP_LANES-1:0] f5_dec_reg;
  wire [2*`WP_LANES-1:0] bits;
  wire [ `WP_BEAT_W-1:0] ideal;

  assign bits[`WP_LANES-1:0] = hist_reg;

  wire signed [ZW-1:0] gz[0:4];
  generate
    for (gl = 0; gl < 5; gl = gl + 1) begin : g_gz
      assign gz[gl] = {{(ZW - GW) {target[gl*GW+GW-1]}}, target[gl*GW+:GW]};
    end

    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_chain
      wire [PATTERNS-1:0] lane_cand = f4_cand_reg[gl*PATTERNS+:PATTERNS];
      wire [3:0] pattern = {bits[gl], bits[gl+1], bits[gl+2], bits[gl+3]};
      wire signed [ZW-1:0] ideal_sum = (bits[gl+4] ? gz[0] : -gz[0]) +
          (bits[gl+3] ? gz[1] : -gz[1]) + (bits[gl+2] ? gz[2] : -gz[2]) +
          (bits[gl+1] ? gz[3] : -gz[3]) + (bits[gl] ? gz[4] : -gz[4]);

      // Samples before the first input beat after reset decide 0
      if (gl < 2) begin : g_first
        assign bits[gl+4] = f4_train_reg ? f4_pattern_reg[gl] : lane_cand[pattern] & primed_reg;
      end else begin : g_rest
        assign bits[gl+4] = f4_train_reg ? f4_pattern_reg[gl] : lane_cand[pattern];
      end
      assign ideal[gl*SMP_W+:SMP_W] = (ideal_sum > IDEAL_MAX) ? IDEAL_MAX[SMP_W-1:0] :
          (ideal_sum < IDEAL_MIN) ? IDEAL_MIN[SMP_W-1:0] : ideal_sum[SMP_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      f5_valid_reg <= 1'b0;
      f5_train_reg <= 1'b0;
      primed_reg   <= 1'b0;
      hist_reg     <= {`WP_LANES{1'b0}};
    end else begin
      f5_valid_reg <= f4_valid_reg;
      f5_train_reg <= f4_train_reg;
      if (f4_valid_reg) primed_reg <= 1'b1;
      if (f4_valid_reg) hist_reg <= bits[2*`WP_LANES-1:`WP_LANES];
    end
  end

  always @(posedge clk) begin
    if (f4_valid_reg) begin
      f5_data_reg  <= f4_data_reg;
      f5_ideal_reg <= ideal;
      f5_dec_reg   <= bits[2*`WP_LANES-1:`WP_LANES];
    end
  end

  assign m_valid = f5_valid_reg;
  assign m_data  = f5_data_reg;
  assign m_ideal = f5_ideal_reg;
  assign m_dec   = f5_dec_reg;
  assign m_train = f5_train_reg;

endmodule
