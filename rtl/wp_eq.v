// Adaptive equalizer
`include "wp_defs.vh"

module wp_eq (
    input  wire                   clk,
    input  wire                   rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The settings record carries every front-end field, and this unit reads its own.
    input  wire [`WP_FECFG_W-1:0] fe_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   ag_valid,
    input  wire [ `WP_BEAT_W-1:0] ag_data,
    input  wire [  `WP_LANES-1:0] ag_erase,
    input  wire                   ag_gate,
    output wire                   eq_valid,
    output wire [ `WP_BEAT_W-1:0] eq_data,
    output wire [ `WP_BEAT_W-1:0] eq_ideal,
    output wire [  `WP_LANES-1:0] eq_dec,
    output wire [  `WP_LANES-1:0] eq_erase,
    output wire                   eq_tone,
    output wire                   eq_gate,
    output wire                   eq_base_valid,
    output wire [ `WP_BASE_W-1:0] eq_base_error
);

  localparam integer LANES = `WP_LANES;
  localparam integer SMP_W = `WP_SMP_W;
  localparam integer TAPS = `WP_EQ_TAPS;
  localparam integer REG_TAP_W = `WP_EQ_TAP_W;
  localparam integer TAP_W = 10;
  localparam integer ACC_W = 28;
  localparam integer ACC_FRAC = ACC_W - TAP_W;
  localparam integer LOAD_SHIFT = ACC_FRAC + TAP_W - REG_TAP_W;
  localparam integer PROD_W = TAP_W + SMP_W;
  localparam integer SUM_W = PROD_W + 4;
  localparam integer OUT_SHIFT = 7;
  localparam integer GRAD_W = SMP_W + 3;
  localparam integer STEP_W = GRAD_W + 19;
  localparam integer UPD_W = ACC_W + 3;
  localparam integer WIN = TAPS + LANES - 1;
  localparam integer LMS_WIN = TAPS + LANES + 2;
  localparam integer MU_W = 4;
  localparam integer SHIFT_W = 5;
  localparam integer GEAR_W = 2;
  localparam integer GLEN_W = 6;
  localparam integer GLEN_UNIT = 5;
  localparam [SHIFT_W-1:0] FRAC_EXTRA = 4;
  localparam integer BASE_W = `WP_BASE_W;
  localparam integer PATTERNS = 16;
  localparam integer HYPS = 4;
  localparam integer KW = 18;
  localparam integer IDEAL_DELAY = 7;
  localparam integer SIDE_DEPTH = 8;
  localparam integer QUIET_W = 16;
  localparam integer LEN_W = 8;
  localparam integer TRAIN_COUNT_W = 12;
  localparam [TRAIN_COUNT_W-1:0] TRAIN_FIRST = 4;
  localparam integer REF_W = 8;

  localparam signed [SUM_W-1:0] ROUND = 64;
  localparam signed [SUM_W-1:0] OUT_MAX = 127;
  localparam signed [SUM_W-1:0] OUT_MIN = -128;
  localparam signed [UPD_W-1:0] ACC_MAX = (1 <<< (ACC_W - 1)) - 1;
  localparam signed [UPD_W-1:0] ACC_MIN = -(1 <<< (ACC_W - 1));

  // Load half an applied step up, so that the truncated gain rounds the accumulator
  localparam [LOAD_SHIFT-1:0] LOAD_CENTRE = {
    {(LOAD_SHIFT - ACC_FRAC) {1'b0}}, 1'b1, {(ACC_FRAC - 1) {1'b0}}
  };


  // Gate edge and sector settings
  reg                     gate_prev_reg;
  reg                     epoch_reg;
  reg  [        MU_W-1:0] mu_reg;
  reg  [      GEAR_W-1:0] gear_reg;
  reg  [      GLEN_W-1:0] glen_reg;
  reg                     freeze_reg;
  reg  [       LEN_W-1:0] acq_len_reg;
  reg  [`WP_TARGET_W-1:0] target_reg;
  reg  [`WP_TARGET_W-1:0] target_delay_reg[0:IDEAL_DELAY-1];
  wire                    rise;
  wire                    beat_epoch;

  assign rise       = ag_gate && !gate_prev_reg;
  assign beat_epoch = epoch_reg ^ rise;

  always @(posedge clk) begin
    if (!rst_n) begin
      gate_prev_reg <= 1'b0;
      epoch_reg     <= 1'b0;
      mu_reg        <= {MU_W{1'b0}};
      gear_reg      <= {GEAR_W{1'b0}};
      glen_reg      <= {GLEN_W{1'b0}};
      freeze_reg    <= 1'b1;
      acq_len_reg   <= {LEN_W{1'b0}};
      target_reg    <= {`WP_TARGET_W{1'b0}};
    end else begin
      gate_prev_reg <= ag_gate;
      epoch_reg     <= beat_epoch;
      if (rise) begin
        mu_reg      <= fe_cfg[`WP_F_EQ_MU_LSB+:MU_W];
        gear_reg    <= fe_cfg[`WP_F_EQ_GEAR_LSB+:GEAR_W];
        glen_reg    <= fe_cfg[`WP_F_EQ_GLEN_LSB+:GLEN_W];
        freeze_reg  <= fe_cfg[`WP_F_EQ_FREEZE_BIT];
        acq_len_reg <= fe_cfg[`WP_F_ACQ_LEN_LSB+:LEN_W];
        target_reg  <= fe_cfg[`WP_F_TARGET_LSB+:`WP_TARGET_W];
      end
    end
  end

  // Delay the target to the ideal-sample stage
  always @(posedge clk) begin : p_loop_1
    integer i;

    if (!rst_n) begin
      for (i = 0; i < IDEAL_DELAY; i = i + 1) target_delay_reg[i] <= {`WP_TARGET_W{1'b0}};
    end else begin
      target_delay_reg[0] <= target_reg;
      for (i = 1; i < IDEAL_DELAY; i = i + 1) target_delay_reg[i] <= target_delay_reg[i-1];
    end
  end

  // Tap accumulators
  reg signed [ACC_W-1:0] acc_reg[0:TAPS-1];
  wire signed [TAP_W-1:0] tap[0:TAPS-1];

  genvar gi;
  generate
    for (gi = 0; gi < TAPS; gi = gi + 1) begin : g_tap
      assign tap[gi] = acc_reg[gi][ACC_W-1:ACC_FRAC];
    end
  endgenerate

  // Stage 1: input beat with the sample history
  reg [(WIN-LANES)*SMP_W-1:0] tail_reg;
  reg [                  1:0] erase_tail_reg;
  reg                         s1_valid_reg;
  reg                         s1_gate_reg;
  reg                         s1_epoch_reg;
  reg                         s1_rise_reg;
  reg [        WIN*SMP_W-1:0] s1_win_reg;
  reg [        `WP_LANES-1:0] s1_erase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_reg       <= {((WIN - LANES) * SMP_W) {1'b0}};
      erase_tail_reg <= 2'b00;
      s1_valid_reg   <= 1'b0;
      s1_gate_reg    <= 1'b0;
      s1_epoch_reg   <= 1'b0;
      s1_rise_reg    <= 1'b0;
    end else begin
      s1_valid_reg <= ag_valid;
      s1_gate_reg  <= ag_gate;
      s1_epoch_reg <= beat_epoch;
      s1_rise_reg  <= rise;
      if (ag_valid) begin
        tail_reg       <= {ag_data, tail_reg[(WIN-LANES)*SMP_W-1:LANES*SMP_W]};
        erase_tail_reg <= ag_erase[3:2];
      end
    end
  end

  // Shift erase flags two samples to match the output lanes
  always @(posedge clk) begin
    if (ag_valid) begin
      s1_win_reg   <= {ag_data, tail_reg};
      s1_erase_reg <= {ag_erase[1:0], erase_tail_reg};
    end
  end

  // Beat classes by gated beat number: training, past acquisition, step gear
  reg  [TRAIN_COUNT_W-1:0] train_count_reg;
  reg                      s2_train_reg;
  reg                      s3_train_reg;
  reg                      s4_train_reg;
  wire                     gated_beat;
  wire [TRAIN_COUNT_W-1:0] train_count;
  wire [      2*REF_W-1:0] sector_ref;
  wire                     train_beat;
  wire                     settled_beat;
  wire                     track_beat;

  assign gated_beat = s1_valid_reg && s1_gate_reg;
  assign train_count = s1_rise_reg ? {TRAIN_COUNT_W{1'b0}} : train_count_reg;
  assign sector_ref = preamble_reference(target_reg);
  assign train_beat = gated_beat && (train_count >= TRAIN_FIRST) &&
      ({train_count, 2'b00} < {{(TRAIN_COUNT_W + 2 - LEN_W) {1'b0}}, acq_len_reg}) &&
      (sector_ref != {(2 * REF_W) {1'b0}});
  assign settled_beat = gated_beat &&
      ({train_count, 2'b00} >= {{(TRAIN_COUNT_W + 2 - LEN_W) {1'b0}}, acq_len_reg});
  assign track_beat = gated_beat &&
      (train_count >= {{(TRAIN_COUNT_W - GLEN_W - GLEN_UNIT) {1'b0}}, glen_reg, {GLEN_UNIT{1'b0}}});

  always @(posedge clk) begin
    if (!rst_n) begin
      train_count_reg <= {TRAIN_COUNT_W{1'b0}};
      s2_train_reg    <= 1'b0;
      s3_train_reg    <= 1'b0;
      s4_train_reg    <= 1'b0;
    end else begin
      if (gated_beat) begin
        train_count_reg <= train_count[TRAIN_COUNT_W-1] ? train_count : train_count + 1'b1;
      end else if (s1_rise_reg) begin
        train_count_reg <= {TRAIN_COUNT_W{1'b0}};
      end
      s2_train_reg <= train_beat;
      s3_train_reg <= s2_train_reg;
      s4_train_reg <= s3_train_reg;
    end
  end

  // Stage 2: tap products
  reg signed [PROD_W-1:0] s2_prod_reg  [0:LANES*TAPS-1];
  reg                     s2_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  generate
    for (gi = 0; gi < LANES * TAPS; gi = gi + 1) begin : g_prod
      localparam integer LANE = gi / TAPS;
      localparam integer K = gi % TAPS;
      localparam integer POS = LANE + TAPS - 1 - K;
      wire signed [PROD_W-1:0] sample_w = {
        {(PROD_W - SMP_W) {s1_win_reg[POS*SMP_W+SMP_W-1]}}, s1_win_reg[POS*SMP_W+:SMP_W]
      };
      wire signed [PROD_W-1:0] tap_w = {{(PROD_W - TAP_W) {tap[K][TAP_W-1]}}, tap[K]};

      always @(posedge clk) begin
        if (s1_valid_reg) s2_prod_reg[gi] <= sample_w * tap_w;
      end
    end
  endgenerate

  // Stage 3: partial sums
  reg signed  [SUM_W-1:0] s3_part_reg  [   0:3*LANES-1];
  reg                     s3_valid_reg;
  wire signed [SUM_W-1:0] prod_w       [0:LANES*TAPS-1];

  generate
    for (gi = 0; gi < LANES * TAPS; gi = gi + 1) begin : g_prod_w
      assign prod_w[gi] = {{(SUM_W - PROD_W) {s2_prod_reg[gi][PROD_W-1]}}, s2_prod_reg[gi]};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin : p_loop_2
    integer j;

    if (s2_valid_reg) begin
      for (j = 0; j < LANES; j = j + 1) begin
        s3_part_reg[3*j] <= prod_w[TAPS*j] + prod_w[TAPS*j+1] + prod_w[TAPS*j+2] + prod_w[TAPS*j+3];
        s3_part_reg[3*j+1] <= prod_w[TAPS*j+4] + prod_w[TAPS*j+5] + prod_w[TAPS*j+6] +
            prod_w[TAPS*j+7];
        s3_part_reg[3*j+2] <= prod_w[TAPS*j+8] + prod_w[TAPS*j+9] + ROUND;
      end
    end
  end

  // Stage 4: final sum, rounding and saturation
  reg  [`WP_BEAT_W-1:0] s4_data_reg;
  reg                   s4_valid_reg;
  wire [`WP_BEAT_W-1:0] fir_out;

  generate
    for (gi = 0; gi < LANES; gi = gi + 1) begin : g_out
      wire signed [SUM_W-1:0] total = s3_part_reg[3*gi] + s3_part_reg[3*gi+1] + s3_part_reg[3*gi+2];
      wire signed [SUM_W-1:0] scaled = total >>> OUT_SHIFT;

      assign fir_out[gi*SMP_W+:SMP_W] = (scaled > OUT_MAX) ? OUT_MAX[SMP_W-1:0] :
          (scaled < OUT_MIN) ? OUT_MIN[SMP_W-1:0] : scaled[SMP_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) s4_data_reg <= fir_out;
  end

  // Target constants and tentative decisions
  wire [           7:0] coef_s0;
  wire [          15:0] coef_s1;
  wire [          31:0] coef_s2;
  wire [ 4*HYPS*KW-1:0] near_max;
  wire [ 4*HYPS*KW-1:0] near_min;
  wire [      4*KW-1:0] cm01;
  wire [      4*KW-1:0] cp01;
  wire [      4*KW-1:0] cm23;
  wire [      4*KW-1:0] cp23;
  wire [      4*KW-1:0] far_low;
  wire [      4*KW-1:0] far_cross;
  wire [      4*KW-1:0] far_high;
  wire                  dec_valid;
  wire [`WP_BEAT_W-1:0] dec_data;
  wire [`WP_BEAT_W-1:0] dec_ideal;
  wire [ `WP_LANES-1:0] dec_bits;
  /* verilator lint_off UNUSEDSIGNAL */
  // The training flag of each output beat is read by the bound checker only.
  wire                  dec_trained;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   2*REF_W-1:0] beat_ref = preamble_reference(target_delay_reg[2]);

  wp_eq_const #(
      .HYPS(HYPS),
      .KW  (KW)
  ) u_const (
      .clk      (clk),
      .target   (target_reg),
      .coef_s0  (coef_s0),
      .coef_s1  (coef_s1),
      .coef_s2  (coef_s2),
      .near_max (near_max),
      .near_min (near_min),
      .cm01     (cm01),
      .cp01     (cp01),
      .cm23     (cm23),
      .cp23     (cp23),
      .far_low  (far_low),
      .far_cross(far_cross),
      .far_high (far_high)
  );

  wp_eq_fdts #(
      .PATTERNS(PATTERNS),
      .HYPS    (HYPS),
      .KW      (KW)
  ) u_fdts (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_valid   (s4_valid_reg),
      .s_data    (s4_data_reg),
      .s_train   (s4_train_reg),
      .s_ref_real(beat_ref[REF_W-1:0]),
      .s_ref_imag(beat_ref[2*REF_W-1:REF_W]),
      .coef_s0   (coef_s0),
      .coef_s1   (coef_s1),
      .coef_s2   (coef_s2),
      .near_max  (near_max),
      .near_min  (near_min),
      .cm01      (cm01),
      .cp01      (cp01),
      .cm23      (cm23),
      .cp23      (cp23),
      .far_low   (far_low),
      .far_cross (far_cross),
      .far_high  (far_high),
      .target    (target_delay_reg[IDEAL_DELAY-1]),
      .m_valid   (dec_valid),
      .m_data    (dec_data),
      .m_ideal   (dec_ideal),
      .m_dec     (dec_bits),
      .m_train   (dec_trained)
  );

  // Side information delayed from stage 1 to the output
  reg [           SIDE_DEPTH-1:0] side_gate_reg;
  reg [           SIDE_DEPTH-1:0] side_epoch_reg;
  reg [           SIDE_DEPTH-1:0] side_settled_reg;
  reg [           SIDE_DEPTH-1:0] side_track_reg;
  reg [ `WP_LANES*SIDE_DEPTH-1:0] side_erase_reg;
  reg [`WP_BEAT_W*SIDE_DEPTH-1:0] side_x_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      side_gate_reg    <= {SIDE_DEPTH{1'b0}};
      side_epoch_reg   <= {SIDE_DEPTH{1'b0}};
      side_settled_reg <= {SIDE_DEPTH{1'b0}};
      side_track_reg   <= {SIDE_DEPTH{1'b0}};
    end else begin
      side_gate_reg    <= {side_gate_reg[SIDE_DEPTH-2:0], s1_gate_reg};
      side_epoch_reg   <= {side_epoch_reg[SIDE_DEPTH-2:0], s1_epoch_reg};
      side_settled_reg <= {side_settled_reg[SIDE_DEPTH-2:0], settled_beat};
      side_track_reg   <= {side_track_reg[SIDE_DEPTH-2:0], track_beat};
    end
  end

  always @(posedge clk) begin
    side_erase_reg <= {side_erase_reg[`WP_LANES*(SIDE_DEPTH-1)-1:0], s1_erase_reg};
    side_x_reg <= {
      side_x_reg[`WP_BEAT_W*(SIDE_DEPTH-1)-1:0], s1_win_reg[WIN*SMP_W-1:(WIN-LANES)*SMP_W]
    };
  end

  wire [ `WP_LANES-1:0] out_erase = side_erase_reg[`WP_LANES*SIDE_DEPTH-1-:`WP_LANES];
  wire [`WP_BEAT_W-1:0] out_x = side_x_reg[`WP_BEAT_W*SIDE_DEPTH-1-:`WP_BEAT_W];
  wire                  out_gate = side_gate_reg[SIDE_DEPTH-1];
  wire                  out_epoch = side_epoch_reg[SIDE_DEPTH-1];
  wire                  out_settled = side_settled_reg[SIDE_DEPTH-1];
  wire                  out_track = side_track_reg[SIDE_DEPTH-1];

  assign eq_valid = dec_valid;
  assign eq_data  = dec_data;
  assign eq_ideal = dec_ideal;
  assign eq_dec   = dec_bits;
  assign eq_erase = out_erase;
  assign eq_gate  = out_gate;

  // Preamble tone test on the input beats
  localparam integer TONE_DELAY = 4;
  localparam integer TI_W = SMP_W + 1;
  localparam integer TSQ_W = 2 * SMP_W - 1;
  localparam integer TE_W = TSQ_W + 2;
  localparam integer TSUM_W = TI_W + 2;
  localparam integer TP_W = TE_W + 2;
  localparam integer TPOW_W = 2 * TSUM_W;

  reg [1:0] tone_count_reg;
  wire tone_beat = s1_valid_reg && s1_gate_reg;
  wire [1:0] tone_count = s1_rise_reg ? 2'd0 : tone_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tone_count_reg <= 2'd0;
    end else if (tone_beat) begin
      tone_count_reg <= (tone_count == 2'd3) ? 2'd3 : tone_count + 2'd1;
    end else if (s1_rise_reg) begin
      tone_count_reg <= 2'd0;
    end
  end

  // Tone stage 1: quadrature differences and squares
  reg                     t1_beat_reg;
  reg                     t1_full_reg;
  reg signed  [ TI_W-1:0] t1_i_reg;
  reg signed  [ TI_W-1:0] t1_q_reg;
  reg         [TSQ_W-1:0] t1_sq_reg   [0:LANES-1];
  wire signed [SMP_W-1:0] tone_x      [0:LANES-1];
  wire        [TSQ_W-1:0] tone_sq     [0:LANES-1];

  generate
    for (gi = 0; gi < LANES; gi = gi + 1) begin : g_tone_x
      /* verilator lint_off UNUSEDSIGNAL */
      // The square of an 8-bit sample fits 15 bits, so the top bit is always zero.
      wire signed [2*SMP_W-1:0] square = tone_x[gi] * tone_x[gi];
      /* verilator lint_on UNUSEDSIGNAL */

      assign tone_x[gi]  = s1_win_reg[(WIN-LANES+gi)*SMP_W+:SMP_W];
      assign tone_sq[gi] = square[TSQ_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      t1_beat_reg <= 1'b0;
      t1_full_reg <= 1'b0;
    end else begin
      t1_beat_reg <= tone_beat;
      t1_full_reg <= tone_count == 2'd3;
    end
  end

  always @(posedge clk) begin : p_tone_1
    integer j;

    if (tone_beat) begin
      t1_i_reg <= {tone_x[0][SMP_W-1], tone_x[0]} - {tone_x[2][SMP_W-1], tone_x[2]};
      t1_q_reg <= {tone_x[1][SMP_W-1], tone_x[1]} - {tone_x[3][SMP_W-1], tone_x[3]};
      for (j = 0; j < LANES; j = j + 1) t1_sq_reg[j] <= tone_sq[j];
    end
  end

  // Tone stage 2: beat energy
  reg                   t2_beat_reg;
  reg                   t2_full_reg;
  reg signed [TI_W-1:0] t2_i_reg;
  reg signed [TI_W-1:0] t2_q_reg;
  reg        [TE_W-1:0] t2_e_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      t2_beat_reg <= 1'b0;
      t2_full_reg <= 1'b0;
    end else begin
      t2_beat_reg <= t1_beat_reg;
      t2_full_reg <= t1_full_reg;
    end
  end

  always @(posedge clk) begin
    if (t1_beat_reg) begin
      t2_i_reg <= t1_i_reg;
      t2_q_reg <= t1_q_reg;
      t2_e_reg <= {2'b00, t1_sq_reg[0]} + {2'b00, t1_sq_reg[1]} + {2'b00, t1_sq_reg[2]} +
          {2'b00, t1_sq_reg[3]};
    end
  end

  // Tone stage 3: sums over the last four gated beats
  reg signed [  TI_W-1:0] tone_i_hist_reg[0:2];
  reg signed [  TI_W-1:0] tone_q_hist_reg[0:2];
  reg        [  TE_W-1:0] tone_e_hist_reg[0:2];
  reg                     t3_beat_reg;
  reg                     t3_full_reg;
  reg signed [TSUM_W-1:0] t3_i_reg;
  reg signed [TSUM_W-1:0] t3_q_reg;
  reg        [  TP_W-1:0] t3_p_reg;

  always @(posedge clk) begin : p_tone_hist
    integer j;

    if (t2_beat_reg) begin
      tone_i_hist_reg[0] <= t2_i_reg;
      tone_q_hist_reg[0] <= t2_q_reg;
      tone_e_hist_reg[0] <= t2_e_reg;
      for (j = 1; j < 3; j = j + 1) begin
        tone_i_hist_reg[j] <= tone_i_hist_reg[j-1];
        tone_q_hist_reg[j] <= tone_q_hist_reg[j-1];
        tone_e_hist_reg[j] <= tone_e_hist_reg[j-1];
      end
    end
  end

  wire signed [TSUM_W-1:0] tone_i_sum = {{2{t2_i_reg[TI_W-1]}}, t2_i_reg} +
      {{2{tone_i_hist_reg[0][TI_W-1]}}, tone_i_hist_reg[0]} +
      {{2{tone_i_hist_reg[1][TI_W-1]}}, tone_i_hist_reg[1]} +
      {{2{tone_i_hist_reg[2][TI_W-1]}}, tone_i_hist_reg[2]};
  wire signed [TSUM_W-1:0] tone_q_sum = {{2{t2_q_reg[TI_W-1]}}, t2_q_reg} +
      {{2{tone_q_hist_reg[0][TI_W-1]}}, tone_q_hist_reg[0]} +
      {{2{tone_q_hist_reg[1][TI_W-1]}}, tone_q_hist_reg[1]} +
      {{2{tone_q_hist_reg[2][TI_W-1]}}, tone_q_hist_reg[2]};

  always @(posedge clk) begin
    if (!rst_n) begin
      t3_beat_reg <= 1'b0;
      t3_full_reg <= 1'b0;
    end else begin
      t3_beat_reg <= t2_beat_reg;
      t3_full_reg <= t2_full_reg;
    end
  end

  always @(posedge clk) begin
    if (t2_beat_reg) begin
      t3_i_reg <= tone_i_sum;
      t3_q_reg <= tone_q_sum;
      t3_p_reg <= {2'b00, t2_e_reg} + {2'b00, tone_e_hist_reg[0]} + {2'b00, tone_e_hist_reg[1]} +
          {2'b00, tone_e_hist_reg[2]};
    end
  end

  // Tone stage 4: quadrature squares and the energy limit
  reg                      t4_beat_reg;
  reg                      t4_full_reg;
  reg         [TPOW_W-1:0] t4_i_square_reg;
  reg         [TPOW_W-1:0] t4_q_square_reg;
  reg         [TPOW_W-1:0] t4_limit_reg;
  wire signed [TPOW_W-1:0] tone_i_square = t3_i_reg * t3_i_reg;
  wire signed [TPOW_W-1:0] tone_q_square = t3_q_reg * t3_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      t4_beat_reg <= 1'b0;
      t4_full_reg <= 1'b0;
    end else begin
      t4_beat_reg <= t3_beat_reg;
      t4_full_reg <= t3_full_reg;
    end
  end

  always @(posedge clk) begin
    if (t3_beat_reg) begin
      t4_i_square_reg <= tone_i_square;
      t4_q_square_reg <= tone_q_square;
      t4_limit_reg <= {{(TPOW_W - TP_W - 2) {1'b0}}, t3_p_reg, 2'b00};
    end
  end

  // Tone stage 5: flag, then align with the output beat
  reg [TONE_DELAY-1:0] tone_delay_reg;
  wire [TPOW_W:0] tone_power = {1'b0, t4_i_square_reg} + {1'b0, t4_q_square_reg};
  wire tone_flag = t4_beat_reg && t4_full_reg && (tone_power > {1'b0, t4_limit_reg});

  always @(posedge clk) begin
    if (!rst_n) begin
      tone_delay_reg <= {TONE_DELAY{1'b0}};
    end else begin
      tone_delay_reg <= {tone_delay_reg[TONE_DELAY-2:0], tone_flag};
    end
  end

  assign eq_tone = tone_delay_reg[TONE_DELAY-1];

  // Quiet beat: no transition in the decisions of this beat and the three before
  // A long run (the zero pad before the parity) carries no shape information, and on a
  // channel with DC the adaptation would bend every tap toward the run level.
  wire quiet;

  wp_quiet #(
      .LANES  (LANES),
      .QUIET_W(QUIET_W)
  ) u_quiet (
      .clk      (clk),
      .rst_n    (rst_n),
      .dec_valid(dec_valid),
      .dec_bits (dec_bits),
      .quiet    (quiet)
  );

  // Error signs and input history for the gradient
  reg [LMS_WIN*SMP_W-LANES*SMP_W-1:0] lms_tail_reg;
  wire [LMS_WIN*SMP_W-1:0] lms_win = {out_x, lms_tail_reg};
  wire signed [1:0] err_sign[0:LANES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      lms_tail_reg <= {((LMS_WIN - LANES) * SMP_W) {1'b0}};
    end else if (dec_valid) begin
      lms_tail_reg <= lms_win[LMS_WIN*SMP_W-1:LANES*SMP_W];
    end
  end

  generate
    for (gi = 0; gi < LANES; gi = gi + 1) begin : g_err
      wire signed [SMP_W:0] y_w = {dec_data[gi*SMP_W+SMP_W-1], dec_data[gi*SMP_W+:SMP_W]};
      wire signed [SMP_W:0] z_w = {dec_ideal[gi*SMP_W+SMP_W-1], dec_ideal[gi*SMP_W+:SMP_W]};
      wire signed [SMP_W:0] err = y_w - z_w;

      assign err_sign[gi] = (out_erase[gi] || err == 0) ? 2'sd0 : err[SMP_W] ? -2'sd1 : 2'sd1;
    end
  endgenerate

  // Baseline error of the beat
  wire signed [BASE_W-1:0] base_diff[0:LANES-1];
  wire signed [BASE_W-1:0] base_sum = base_diff[0] + base_diff[1] + base_diff[2] + base_diff[3];
  wire base_take = dec_valid && out_gate && out_settled && !quiet && !(|out_erase);
  reg base_valid_reg;
  reg signed [BASE_W-1:0] base_error_reg;

  generate
    for (gi = 0; gi < LANES; gi = gi + 1) begin : g_base
      wire signed [SMP_W-1:0] y = dec_data[gi*SMP_W+:SMP_W];
      wire signed [SMP_W-1:0] z = dec_ideal[gi*SMP_W+:SMP_W];

      assign base_diff[gi] = {{(BASE_W - SMP_W) {y[SMP_W-1]}}, y} -
          {{(BASE_W - SMP_W) {z[SMP_W-1]}}, z};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      base_valid_reg <= 1'b0;
      base_error_reg <= {BASE_W{1'b0}};
    end else begin
      base_valid_reg <= base_take;
      base_error_reg <= base_take ? base_sum : {BASE_W{1'b0}};
    end
  end

  assign eq_base_valid = base_valid_reg;
  assign eq_base_error = base_error_reg;

  // Stage 10: scaled gradient per tap
  reg signed  [STEP_W-1:0] grad_reg       [0:TAPS-1];
  reg                      grad_valid_reg;
  reg                      grad_gate_reg;
  reg                      grad_epoch_reg;
  reg                      grad_quiet_reg;
  wire signed [GRAD_W-1:0] grad           [0:TAPS-1];

  generate
    for (gi = 0; gi < TAPS; gi = gi + 1) begin : g_grad
      wire signed [GRAD_W-1:0] term[0:LANES-1];
      genvar gl;
      for (gl = 0; gl < LANES; gl = gl + 1) begin : g_term
        localparam integer POS = gl + TAPS - gi;
        wire signed [GRAD_W-1:0] x_w = {
          {(GRAD_W - SMP_W) {lms_win[POS*SMP_W+SMP_W-1]}}, lms_win[POS*SMP_W+:SMP_W]
        };
        assign term[gl] = (err_sign[gl] == 2'sd0) ? {GRAD_W{1'b0}} :
            (err_sign[gl] == 2'sd1) ? x_w : -x_w;
      end
      assign grad[gi] = term[0] + term[1] + term[2] + term[3];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      grad_valid_reg <= 1'b0;
      grad_gate_reg  <= 1'b0;
      grad_epoch_reg <= 1'b0;
      grad_quiet_reg <= 1'b0;
    end else begin
      grad_valid_reg <= dec_valid;
      grad_gate_reg  <= out_gate;
      grad_epoch_reg <= out_epoch;
      grad_quiet_reg <= quiet;
    end
  end

  // Step exponent, geared down once the beat tracks
  wire [SHIFT_W-1:0] step_shift = {1'b0, mu_reg} + FRAC_EXTRA -
      (out_track ? {{(SHIFT_W - GEAR_W) {1'b0}}, gear_reg} : {SHIFT_W{1'b0}});

  always @(posedge clk) begin : p_loop_3
    integer i;

    if (dec_valid) begin
      for (i = 0; i < TAPS; i = i + 1) begin
        grad_reg[i] <= {{(STEP_W - GRAD_W) {grad[i][GRAD_W-1]}}, grad[i]} <<< step_shift;
      end
    end
  end

  // Tap update, or reload at the gate edge
  wire apply = grad_valid_reg && grad_gate_reg && !freeze_reg && !grad_quiet_reg &&
      (grad_epoch_reg == epoch_reg);

  generate
    for (gi = 0; gi < TAPS; gi = gi + 1) begin : g_acc
      wire signed [UPD_W-1:0] acc_w = {{(UPD_W - ACC_W) {acc_reg[gi][ACC_W-1]}}, acc_reg[gi]};
      wire signed [UPD_W-1:0] step_w = {{(UPD_W - STEP_W) {grad_reg[gi][STEP_W-1]}}, grad_reg[gi]};
      wire signed [UPD_W-1:0] next = acc_w - step_w;
      wire [REG_TAP_W-1:0] load_tap = fe_cfg[`WP_F_EQ_TAPS_LSB+gi*REG_TAP_W+:REG_TAP_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          acc_reg[gi] <= {ACC_W{1'b0}};
        end else if (rise) begin
          acc_reg[gi] <= {
            {(ACC_W - REG_TAP_W - LOAD_SHIFT) {load_tap[REG_TAP_W-1]}}, load_tap, LOAD_CENTRE
          };
        end else if (apply) begin
          acc_reg[gi] <= (next > ACC_MAX) ? ACC_MAX[ACC_W-1:0] :
              (next < ACC_MIN) ? ACC_MIN[ACC_W-1:0] : next[ACC_W-1:0];
        end
      end
    end
  endgenerate

  // Preamble tone reference of a target, {g3 - g1, g0 - g2 + g4}
  function automatic [2*REF_W-1:0] preamble_reference;
    input [`WP_TARGET_W-1:0] taps;
    reg signed [REF_W-1:0] g[0:4];
    reg signed [REF_W-1:0] real_part;
    reg signed [REF_W-1:0] imag_part;
    integer i;
    begin
      for (i = 0; i < 5; i = i + 1) begin
        g[i] = {
          {(REF_W - `WP_TAP_W) {taps[i*`WP_TAP_W+`WP_TAP_W-1]}}, taps[i*`WP_TAP_W+:`WP_TAP_W]
        };
      end
      real_part = g[0] - g[2] + g[4];
      imag_part = g[3] - g[1];
      preamble_reference = {imag_part, real_part};
    end
  endfunction

endmodule
