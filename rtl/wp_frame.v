// Sector framing
`include "wp_defs.vh"

module wp_frame (
    input  wire                      clk,
    input  wire                      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The settings record carries every front-end field, and this unit reads its own.
    input  wire [   `WP_FECFG_W-1:0] fe_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      eq_valid,
    input  wire [    `WP_BEAT_W-1:0] eq_data,
    input  wire [     `WP_LANES-1:0] eq_dec,
    input  wire [     `WP_LANES-1:0] eq_erase,
    input  wire                      eq_tone,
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

  localparam integer LANES = `WP_LANES;
  localparam integer SMP_W = `WP_SMP_W;
  localparam integer SQ_W = 2 * SMP_W - 1;
  localparam integer MARK_W = `WP_SYNC_W;
  localparam integer WIN = MARK_W + LANES - 1;
  localparam integer HIST = MARK_W - 1;
  localparam integer DEC_HIST = MARK_W + 1;
  localparam integer POS_W = 16;
  localparam integer K_W = POS_W + 2;
  localparam integer MISM_W = 5;
  localparam integer RUN_W = 3;
  localparam integer WIN_W = 8;
  localparam integer OFF_W = 8;
  localparam integer TOL_W = 3;
  localparam integer LEAD_W = 16;
  localparam integer IDX_W = `WP_BEAT_IDX_W;
  localparam integer CFG_NB_W = 7;
  localparam integer SCORE_W = 22;
  localparam integer THR_W = 22;
  localparam integer FIT_W = SCORE_W + 3;
  localparam integer MARKS = 2;
  localparam integer PRI = 0;
  localparam integer BAK = 1;
  localparam [3:0] PRE_HISTORY = 4'b1100;
  localparam [3:0] BAK_HISTORY = 4'b0000;

  genvar gl, gm;

  // Stage 1: register the input and find gate edges
  reg                   gate_prev_reg;
  reg                   s1_beat_reg;
  reg                   s1_rise_reg;
  reg                   s1_fall_reg;
  reg                   s1_tone_reg;
  reg  [`WP_BEAT_W-1:0] s1_data_reg;
  reg  [ `WP_LANES-1:0] s1_dec_reg;
  reg  [ `WP_LANES-1:0] s1_erase_reg;
  wire                  in_rise = eq_gate && !gate_prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gate_prev_reg <= 1'b0;
      s1_beat_reg   <= 1'b0;
      s1_rise_reg   <= 1'b0;
      s1_fall_reg   <= 1'b0;
    end else begin
      gate_prev_reg <= eq_gate;
      s1_beat_reg   <= eq_valid && eq_gate;
      s1_rise_reg   <= in_rise;
      s1_fall_reg   <= !eq_gate && gate_prev_reg;
    end
  end

  always @(posedge clk) begin
    if (eq_valid) begin
      s1_data_reg  <= eq_data;
      s1_dec_reg   <= eq_dec;
      s1_erase_reg <= eq_erase;
      s1_tone_reg  <= eq_tone;
    end
  end

  // Sector settings, loaded at the gate edge
  reg  [  MARK_W-1:0] mark_pri_reg;
  reg  [  MARK_W-1:0] mark_bak_reg;
  reg  [   RUN_W-1:0] qual_len_reg;
  reg  [   WIN_W-1:0] win_reg;
  reg  [     OFF_W:0] bak_lo_reg;
  reg  [     OFF_W:0] bak_hi_reg;
  reg  [     OFF_W:0] close_reg;
  reg  [   OFF_W-1:0] start_off_reg;
  reg  [   IDX_W-1:0] last_index_reg;
  reg  [   IDX_W-1:0] lead_index_reg;
  wire [   WIN_W-1:0] cfg_win = fe_cfg[`WP_F_SYNC_WIN_LSB+:WIN_W];
  wire [   OFF_W-1:0] cfg_off = fe_cfg[`WP_F_BAK_OFF_LSB+:OFF_W];
  wire [     OFF_W:0] cfg_close = {1'b0, cfg_off} + {1'b0, cfg_win};
  wire [CFG_NB_W-1:0] cfg_nb = fe_cfg[`WP_F_NB_LSB+:CFG_NB_W];
  wire [  LEAD_W-1:0] cfg_lead = fe_cfg[`WP_F_LEAD_LSB+:LEAD_W];
  wire [   IDX_W-1:0] beats = {1'b0, cfg_nb, 6'd0} + {2'b00, cfg_nb, 5'd0};
  wire [   IDX_W+2:0] lead_bits = {1'b0, beats, 2'b00} - {1'b0, cfg_lead};
  wire [   IDX_W-1:0] lead_beat = lead_bits[IDX_W+1:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_pri_reg   <= {MARK_W{1'b0}};
      mark_bak_reg   <= {MARK_W{1'b0}};
      qual_len_reg   <= {RUN_W{1'b0}};
      win_reg        <= {WIN_W{1'b0}};
      bak_lo_reg     <= {(OFF_W + 1) {1'b0}};
      bak_hi_reg     <= {(OFF_W + 1) {1'b0}};
      close_reg      <= {(OFF_W + 1) {1'b0}};
      start_off_reg  <= {OFF_W{1'b0}};
      last_index_reg <= {IDX_W{1'b0}};
      lead_index_reg <= {IDX_W{1'b0}};
    end else if (in_rise) begin
      mark_pri_reg <= fe_cfg[`WP_F_SYNC_PRI_LSB+:MARK_W];
      mark_bak_reg <= fe_cfg[`WP_F_SYNC_BAK_LSB+:MARK_W];
      qual_len_reg <= fe_cfg[`WP_F_PRE_LEN_LSB+5+:RUN_W];
      win_reg <= cfg_win;
      bak_lo_reg <= {1'b0, cfg_off} + 1'b1;
      bak_hi_reg <= cfg_close;
      close_reg <= (cfg_close == 0) ? {{OFF_W{1'b0}}, 1'b1} : cfg_close;
      start_off_reg <= cfg_off;
      last_index_reg <= beats - 1'b1;
      lead_index_reg <= lead_bits[IDX_W+2] ? {IDX_W{1'b0}} :
          (lead_beat >= beats) ? beats - 1'b1 : lead_beat;
    end
  end

  // Mark references and fit thresholds
  wire [MARK_W*15-1:0] ref_booth [0:MARKS-1];
  wire [  SCORE_W-2:0] ref_offset[0:MARKS-1];
  wire [    THR_W-1:0] threshold [0:MARKS-1];

  wp_frame_ref #(
      .HISTORY(PRE_HISTORY)
  ) u_ref_pri (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (in_rise),
      .mark      (fe_cfg[`WP_F_SYNC_PRI_LSB+:MARK_W]),
      .target    (fe_cfg[`WP_F_TARGET_LSB+:`WP_TARGET_W]),
      .tol       (fe_cfg[`WP_F_SYNC_TOL_LSB+:TOL_W]),
      .ref_booth (ref_booth[PRI]),
      .ref_offset(ref_offset[PRI]),
      .threshold (threshold[PRI])
  );

  wp_frame_ref #(
      .HISTORY(BAK_HISTORY)
  ) u_ref_bak (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (in_rise),
      .mark      (fe_cfg[`WP_F_SYNC_BAK_LSB+:MARK_W]),
      .target    (fe_cfg[`WP_F_TARGET_LSB+:`WP_TARGET_W]),
      .tol       (fe_cfg[`WP_F_SYNC_TOL_LSB+:TOL_W]),
      .ref_booth (ref_booth[BAK]),
      .ref_offset(ref_offset[BAK]),
      .threshold (threshold[BAK])
  );

  // Position counter and sample, square and decision history
  reg  [         POS_W-1:0] pos_reg;
  reg  [    HIST*SMP_W-1:0] y_hist_reg;
  reg  [     HIST*SQ_W-1:0] sq_hist_reg;
  reg  [      DEC_HIST-1:0] dec_hist_reg;
  wire [         POS_W-1:0] base = s1_rise_reg ? {POS_W{1'b0}} : pos_reg;
  wire [    HIST*SMP_W-1:0] y_hist = s1_rise_reg ? {(HIST * SMP_W) {1'b0}} : y_hist_reg;
  wire [     HIST*SQ_W-1:0] sq_hist = s1_rise_reg ? {(HIST * SQ_W) {1'b0}} : sq_hist_reg;
  wire [      DEC_HIST-1:0] dec_hist = s1_rise_reg ? {DEC_HIST{1'b0}} : dec_hist_reg;
  wire [    LANES*SQ_W-1:0] sq_now;
  wire [     WIN*SMP_W-1:0] y_window = {s1_data_reg, y_hist};
  wire [      WIN*SQ_W-1:0] sq_window = {sq_now, sq_hist};
  wire [DEC_HIST+LANES-1:0] dec_bits = {s1_dec_reg, dec_hist};

  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_square
      wire signed [  SMP_W-1:0] sample = s1_data_reg[gl*SMP_W+:SMP_W];
      /* verilator lint_off UNUSEDSIGNAL */
      // The square of an 8-bit sample fits 15 bits, so the top bit is always zero.
      wire signed [2*SMP_W-1:0] product = sample * sample;
      /* verilator lint_on UNUSEDSIGNAL */

      assign sq_now[gl*SQ_W+:SQ_W] = product[SQ_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      pos_reg      <= {POS_W{1'b0}};
      y_hist_reg   <= {(HIST * SMP_W) {1'b0}};
      sq_hist_reg  <= {(HIST * SQ_W) {1'b0}};
      dec_hist_reg <= {DEC_HIST{1'b0}};
    end else if (s1_beat_reg) begin
      pos_reg      <= base + LANES[POS_W-1:0];
      y_hist_reg   <= y_window[WIN*SMP_W-1:LANES*SMP_W];
      sq_hist_reg  <= sq_window[WIN*SQ_W-1:LANES*SQ_W];
      dec_hist_reg <= dec_bits[DEC_HIST+LANES-1:LANES];
    end else if (s1_rise_reg) begin
      pos_reg      <= {POS_W{1'b0}};
      y_hist_reg   <= {(HIST * SMP_W) {1'b0}};
      sq_hist_reg  <= {(HIST * SQ_W) {1'b0}};
      dec_hist_reg <= {DEC_HIST{1'b0}};
    end
  end

  // Sum the window energy of each lane once for both marks. The squares in
  // the middle of the window are common to all four lanes.
  localparam integer ENERGY_W = SQ_W + 4;
  localparam integer PART_W = SQ_W + 3;
  localparam integer HEAD_W = SQ_W + 2;
  localparam integer SPLIT = (LANES - 1 + MARK_W) / 2;

  reg                      energy_valid_reg;
  reg [        PART_W-1:0] middle_low_reg;
  reg [        PART_W-1:0] middle_high_reg;
  reg [  LANES*HEAD_W-1:0] head_reg;
  reg [LANES*ENERGY_W-1:0] energy_reg;
  reg [        PART_W-1:0] middle_low;
  reg [        PART_W-1:0] middle_high;
  reg [  LANES*HEAD_W-1:0] head;

  always @* begin : p_energy_parts
    integer w;
    integer l;

    middle_low  = {PART_W{1'b0}};
    middle_high = {PART_W{1'b0}};
    for (w = LANES - 1; w < SPLIT; w = w + 1) begin
      middle_low = middle_low + {{(PART_W - SQ_W) {1'b0}}, sq_window[w*SQ_W+:SQ_W]};
    end
    for (w = SPLIT; w < MARK_W; w = w + 1) begin
      middle_high = middle_high + {{(PART_W - SQ_W) {1'b0}}, sq_window[w*SQ_W+:SQ_W]};
    end
    for (l = 0; l < LANES; l = l + 1) begin
      head[l*HEAD_W+:HEAD_W] = {HEAD_W{1'b0}};
      for (w = l; w < LANES - 1; w = w + 1) begin
        head[l*HEAD_W+:HEAD_W] = head[l*HEAD_W+:HEAD_W] + {2'b00, sq_window[w*SQ_W+:SQ_W]};
      end
      for (w = MARK_W; w < MARK_W + l; w = w + 1) begin
        head[l*HEAD_W+:HEAD_W] = head[l*HEAD_W+:HEAD_W] + {2'b00, sq_window[w*SQ_W+:SQ_W]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      energy_valid_reg <= 1'b0;
    end else begin
      energy_valid_reg <= s1_beat_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_beat_reg) begin
      middle_low_reg  <= middle_low;
      middle_high_reg <= middle_high;
      head_reg        <= head;
    end
  end

  // Complete each lane's energy in step with the partial sums of the scores
  always @(posedge clk) begin : p_energy
    integer l;

    if (energy_valid_reg) begin
      for (l = 0; l < LANES; l = l + 1) begin
        energy_reg[l*ENERGY_W+:ENERGY_W] <= {1'b0, middle_low_reg} + {1'b0, middle_high_reg} +
            {2'b00, head_reg[l*HEAD_W+:HEAD_W]};
      end
    end
  end

  // Fit scores of both marks at the four positions of the beat
  wire [        MARKS-1:0] score_valid;
  wire [LANES*SCORE_W-1:0] score       [0:MARKS-1];

  generate
    for (gm = 0; gm < MARKS; gm = gm + 1) begin : g_mark
      wp_frame_score #(
          .SCORE_W (SCORE_W),
          .ENERGY_W(ENERGY_W)
      ) u_score (
          .clk       (clk),
          .rst_n     (rst_n),
          .s_valid   (s1_beat_reg),
          .s_window  (y_window),
          .ref_booth (ref_booth[gm]),
          .ref_offset(ref_offset[gm]),
          .s_energy  (energy_reg),
          .m_valid   (score_valid[gm]),
          .m_score   (score[gm])
      );
    end
  endgenerate

  // Count decision mismatches at the positions that end two lanes back
  wire [MISM_W-1:0] mism_pri[0:LANES-1];
  wire [MISM_W-1:0] mism_bak[0:LANES-1];

  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_mism
      wire [MARK_W-1:0] window = dec_bits[gl+:MARK_W];
      wire [MARK_W-1:0] diff_pri;
      wire [MARK_W-1:0] diff_bak;
      genvar gb;
      for (gb = 0; gb < MARK_W; gb = gb + 1) begin : g_bit
        assign diff_pri[gb] = window[gb] ^ mark_pri_reg[MARK_W-1-gb];
        assign diff_bak[gb] = window[gb] ^ mark_bak_reg[MARK_W-1-gb];
      end
      wp_frame_popcount u_pop_pri (
          .bits (diff_pri),
          .count(mism_pri[gl])
      );
      wp_frame_popcount u_pop_bak (
          .bits (diff_bak),
          .count(mism_bak[gl])
      );
    end
  endgenerate

  // Stage 2: qualification inputs
  reg                    s2_beat_reg;
  reg                    s2_rise_reg;
  reg                    s2_fall_reg;
  reg                    s2_tone_reg;
  reg [  `WP_BEAT_W-1:0] s2_data_reg;
  reg [   `WP_LANES-1:0] s2_erase_reg;
  reg [       POS_W-1:0] s2_base_reg;
  reg [LANES*MISM_W-1:0] s2_mism_pri_reg;
  reg [LANES*MISM_W-1:0] s2_mism_bak_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_beat_reg <= 1'b0;
      s2_rise_reg <= 1'b0;
      s2_fall_reg <= 1'b0;
    end else begin
      s2_beat_reg <= s1_beat_reg;
      s2_rise_reg <= s1_rise_reg;
      s2_fall_reg <= s1_fall_reg;
    end
  end

  always @(posedge clk) begin : p_stage2
    integer j;

    if (s1_beat_reg) begin
      s2_tone_reg  <= s1_tone_reg;
      s2_data_reg  <= s1_data_reg;
      s2_erase_reg <= s1_erase_reg;
      s2_base_reg  <= base;
      for (j = 0; j < LANES; j = j + 1) begin
        s2_mism_pri_reg[j*MISM_W+:MISM_W] <= mism_pri[j];
        s2_mism_bak_reg[j*MISM_W+:MISM_W] <= mism_bak[j];
      end
    end
  end

  // Run of tone beats and the qualification position
  reg qual_reg;
  reg [RUN_W-1:0] run_reg;
  reg [POS_W-1:0] qual_pos_reg;
  wire qual_now = s2_rise_reg ? 1'b0 : qual_reg;
  wire [RUN_W-1:0] run_now = s2_rise_reg ? {RUN_W{1'b0}} : run_reg;
  wire [RUN_W-1:0] run_next = !s2_tone_reg ? {RUN_W{1'b0}} :
      (run_now == {RUN_W{1'b1}}) ? run_now : run_now + 1'b1;
  wire reach = s2_beat_reg && !qual_now && (run_next >= qual_len_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      qual_reg     <= 1'b0;
      run_reg      <= {RUN_W{1'b0}};
      qual_pos_reg <= {POS_W{1'b0}};
    end else if (s2_beat_reg) begin
      qual_reg <= qual_now || reach;
      run_reg  <= run_next;
      if (reach) qual_pos_reg <= s2_base_reg + {{(POS_W - 2) {1'b0}}, 2'd3};
    end else if (s2_rise_reg) begin
      qual_reg <= 1'b0;
      run_reg  <= {RUN_W{1'b0}};
    end
  end

  // Stage 3: window offsets of the four positions that the beat decides
  reg                    s3_beat_reg;
  reg                    s3_rise_reg;
  reg                    s3_fall_reg;
  reg [  `WP_BEAT_W-1:0] s3_data_reg;
  reg [   `WP_LANES-1:0] s3_erase_reg;
  reg [       POS_W-1:0] s3_base_reg;
  reg [LANES*MISM_W-1:0] s3_mism_pri_reg;
  reg [LANES*MISM_W-1:0] s3_mism_bak_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_beat_reg <= 1'b0;
      s3_rise_reg <= 1'b0;
      s3_fall_reg <= 1'b0;
    end else begin
      s3_beat_reg <= s2_beat_reg;
      s3_rise_reg <= s2_rise_reg;
      s3_fall_reg <= s2_fall_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_beat_reg) begin
      s3_data_reg     <= s2_data_reg;
      s3_erase_reg    <= s2_erase_reg;
      s3_base_reg     <= s2_base_reg;
      s3_mism_pri_reg <= s2_mism_pri_reg;
      s3_mism_bak_reg <= s2_mism_bak_reg;
    end
  end

  // Backup check after a primary hit
  reg check_armed_reg;
  reg [POS_W-1:0] check_pos_reg;
  wire check_beat = check_armed_reg && (s3_base_reg[POS_W-1:2] == check_pos_reg[POS_W-1:2]);

  // Position p = base - 2 + lane lies k = p - q after the qualification point
  wire [LANES-1:0] after;
  wire [LANES*K_W-1:0] k_pos;

  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_k
      wire signed [K_W-1:0] pos_w = {2'b00, s3_base_reg};
      wire signed [K_W-1:0] qual_w = {2'b00, qual_pos_reg};
      wire signed [K_W-1:0] k = pos_w - qual_w + (gl - 2);

      assign after[gl] = qual_reg && !k[K_W-1] && (k != 0);
      assign k_pos[gl*K_W+:K_W] = k;
    end
  endgenerate

  // Stage 4: scores with their window places
  reg                    s4_beat_reg;
  reg                    s4_rise_reg;
  reg                    s4_fall_reg;
  reg [  `WP_BEAT_W-1:0] s4_data_reg;
  reg [   `WP_LANES-1:0] s4_erase_reg;
  reg [       LANES-1:0] s4_in_pri_reg;
  reg [       LANES-1:0] s4_in_bak_reg;
  reg [       LANES-1:0] s4_closing_reg;
  reg [LANES*MISM_W-1:0] s4_mism_pri_reg;
  reg [LANES*MISM_W-1:0] s4_mism_bak_reg;
  reg [       LANES-1:0] s4_check_reg;
  reg [       POS_W-1:0] s4_bak_pos_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_beat_reg <= 1'b0;
      s4_rise_reg <= 1'b0;
      s4_fall_reg <= 1'b0;
    end else begin
      s4_beat_reg <= s3_beat_reg;
      s4_rise_reg <= s3_rise_reg;
      s4_fall_reg <= s3_fall_reg;
    end
  end

  always @(posedge clk) begin : p_stage4
    integer j;

    if (s3_beat_reg) begin
      s4_data_reg     <= s3_data_reg;
      s4_erase_reg    <= s3_erase_reg;
      s4_mism_pri_reg <= s3_mism_pri_reg;
      s4_mism_bak_reg <= s3_mism_bak_reg;
      s4_bak_pos_reg  <= s3_base_reg + {{(POS_W - OFF_W) {1'b0}}, start_off_reg};
      for (j = 0; j < LANES; j = j + 1) begin
        s4_check_reg[j] <= check_beat && (check_pos_reg[1:0] == j[1:0]);
        s4_in_pri_reg[j] <= after[j] && (k_pos[j*K_W+:K_W] <= {{(K_W - WIN_W) {1'b0}}, win_reg});
        s4_in_bak_reg[j] <= after[j] &&
            (k_pos[j*K_W+:K_W] >= {{(K_W - OFF_W - 1) {1'b0}}, bak_lo_reg}) &&
            (k_pos[j*K_W+:K_W] <= {{(K_W - OFF_W - 1) {1'b0}}, bak_hi_reg});
        s4_closing_reg[j] <= after[j] &&
            (k_pos[j*K_W+:K_W] >= {{(K_W - OFF_W - 1) {1'b0}}, close_reg});
      end
    end
  end

  // Scores of the previous beat, zero before the sector
  reg [LANES*SCORE_W-1:0] prev_score_reg[0:MARKS-1];

  always @(posedge clk) begin : p_prev_score
    integer m;

    for (m = 0; m < MARKS; m = m + 1) begin
      if (!rst_n) begin
        prev_score_reg[m] <= {(LANES * SCORE_W) {1'b0}};
      end else if (score_valid[m]) begin
        prev_score_reg[m] <= score[m];
      end else if (s4_rise_reg) begin
        prev_score_reg[m] <= {(LANES * SCORE_W) {1'b0}};
      end
    end
  end

  // Test fit at positions base-6 .. base+1 and a local maximum at base-2 .. base+1
  wire [2*LANES*SCORE_W-1:0] run_scores[0:MARKS-1];
  wire [        2*LANES-1:0] fit       [0:MARKS-1];
  wire [          LANES-1:0] hit       [0:MARKS-1];

  generate
    for (gm = 0; gm < MARKS; gm = gm + 1) begin : g_hit_mark
      wire signed [FIT_W-1:0] thr_w = {{(FIT_W - THR_W) {1'b0}}, threshold[gm]};

      assign run_scores[gm] = {
        score[gm], s4_rise_reg ? {(LANES * SCORE_W) {1'b0}} : prev_score_reg[gm]
      };

      for (gl = 0; gl < 2 * LANES; gl = gl + 1) begin : g_fit_position
        wire signed [SCORE_W-1:0] value = run_scores[gm][gl*SCORE_W+:SCORE_W];
        wire signed [  FIT_W-1:0] scaled = {value, 3'b000};

        assign fit[gm][gl] = scaled >= thr_w;
      end

      for (gl = 0; gl < LANES; gl = gl + 1) begin : g_hit_lane
        wire signed [SCORE_W-1:0] v0 = run_scores[gm][gl*SCORE_W+:SCORE_W];
        wire signed [SCORE_W-1:0] v1 = run_scores[gm][(gl+1)*SCORE_W+:SCORE_W];
        wire signed [SCORE_W-1:0] centre = run_scores[gm][(gl+2)*SCORE_W+:SCORE_W];
        wire signed [SCORE_W-1:0] v3 = run_scores[gm][(gl+3)*SCORE_W+:SCORE_W];
        wire signed [SCORE_W-1:0] v4 = run_scores[gm][(gl+4)*SCORE_W+:SCORE_W];
        wire peak = (centre > v0) && (centre > v1) && (centre >= v3) && (centre >= v4);

        assign hit[gm][gl] = fit[gm][gl+2] && peak;
      end
    end
  endgenerate

  // Find backup fits that beat the score at each centre position
  wire [LANES-1:0] outscored;

  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_outscored
      wire signed [SCORE_W-1:0] v0 = run_scores[BAK][gl*SCORE_W+:SCORE_W];
      wire signed [SCORE_W-1:0] v1 = run_scores[BAK][(gl+1)*SCORE_W+:SCORE_W];
      wire signed [SCORE_W-1:0] centre = run_scores[BAK][(gl+2)*SCORE_W+:SCORE_W];
      wire signed [SCORE_W-1:0] v3 = run_scores[BAK][(gl+3)*SCORE_W+:SCORE_W];
      wire signed [SCORE_W-1:0] v4 = run_scores[BAK][(gl+4)*SCORE_W+:SCORE_W];

      assign outscored[gl] = (fit[BAK][gl] && (v0 > centre)) ||
          (fit[BAK][gl+1] && (v1 > centre)) || (fit[BAK][gl+3] && (v3 > centre)) ||
          (fit[BAK][gl+4] && (v4 > centre));
    end
  endgenerate

  // Stage 5: hits in their windows
  reg                    s5_beat_reg;
  reg                    s5_rise_reg;
  reg                    s5_fall_reg;
  reg [  `WP_BEAT_W-1:0] s5_data_reg;
  reg [   `WP_LANES-1:0] s5_erase_reg;
  reg [       LANES-1:0] s5_hit_pri_reg;
  reg [       LANES-1:0] s5_hit_bak_reg;
  reg [       LANES-1:0] s5_closing_reg;
  reg                    s5_disagree_reg;
  reg [       POS_W-1:0] s5_bak_pos_reg;
  reg [LANES*MISM_W-1:0] s5_mism_pri_reg;
  reg [LANES*MISM_W-1:0] s5_mism_bak_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s5_beat_reg <= 1'b0;
      s5_rise_reg <= 1'b0;
      s5_fall_reg <= 1'b0;
    end else begin
      s5_beat_reg <= s4_beat_reg;
      s5_rise_reg <= s4_rise_reg;
      s5_fall_reg <= s4_fall_reg;
    end
  end

  always @(posedge clk) begin
    if (s4_beat_reg) begin
      s5_data_reg     <= s4_data_reg;
      s5_erase_reg    <= s4_erase_reg;
      s5_hit_pri_reg  <= s4_in_pri_reg & hit[PRI];
      s5_hit_bak_reg  <= s4_in_bak_reg & hit[BAK];
      s5_closing_reg  <= s4_closing_reg;
      s5_disagree_reg <= |(s4_check_reg & outscored);
      s5_bak_pos_reg  <= s4_bak_pos_reg;
      s5_mism_pri_reg <= s4_mism_pri_reg;
      s5_mism_bak_reg <= s4_mism_bak_reg;
    end
  end

  // Take the first event of the sector
  reg               search_done_reg;
  wire              search_done = s5_rise_reg ? 1'b0 : search_done_reg;
  reg               ev_found;
  reg               ev_close;
  reg               ev_backup;
  reg  [       1:0] ev_lane;
  reg  [MISM_W-1:0] ev_mism;

  always @(*) begin : p_pick
    integer j;

    ev_found  = 1'b0;
    ev_close  = 1'b0;
    ev_backup = 1'b0;
    ev_lane   = 2'd0;
    ev_mism   = {MISM_W{1'b0}};
    for (j = LANES - 1; j >= 0; j = j - 1) begin
      if (s5_hit_pri_reg[j] || s5_hit_bak_reg[j] || s5_closing_reg[j]) begin
        ev_found = s5_hit_pri_reg[j] || s5_hit_bak_reg[j];
        ev_close = !(s5_hit_pri_reg[j] || s5_hit_bak_reg[j]);
        ev_backup = !s5_hit_pri_reg[j] && s5_hit_bak_reg[j];
        ev_lane = j[1:0];
        ev_mism   = s5_hit_pri_reg[j] ? s5_mism_pri_reg[j*MISM_W+:MISM_W] :
            s5_mism_bak_reg[j*MISM_W+:MISM_W];
      end
    end
  end

  wire take = s5_beat_reg && !search_done && (ev_found || ev_close);

  always @(posedge clk) begin
    if (!rst_n) begin
      search_done_reg <= 1'b0;
    end else begin
      search_done_reg <= search_done || take;
    end
  end

  // Arm the backup check at a primary hit, on the position two past the
  // expected end of the backup mark. BAK_OFF of at least 20 keeps that beat
  // out of stage 3 until the register is set.
  always @(posedge clk) begin
    if (!rst_n) begin
      check_armed_reg <= 1'b0;
      check_pos_reg   <= {POS_W{1'b0}};
    end else if (s3_rise_reg || (s3_beat_reg && check_beat)) begin
      check_armed_reg <= 1'b0;
    end else if (take && ev_found && !ev_backup) begin
      check_armed_reg <= 1'b1;
      check_pos_reg   <= s5_bak_pos_reg + {{(POS_W - 2) {1'b0}}, ev_lane};
    end
  end

  // Stages 6 and 7: codeword delivery and outputs
  wp_frame_deliver u_deliver (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_beat        (s5_beat_reg),
      .s_rise        (s5_rise_reg),
      .s_fall        (s5_fall_reg),
      .s_found       (take && ev_found),
      .s_close       (take && ev_close),
      .s_reject      (s5_beat_reg && s5_disagree_reg),
      .s_backup      (ev_backup),
      .s_lane        (ev_lane),
      .s_mism        (ev_mism),
      .s_data        (s5_data_reg),
      .s_erase       (s5_erase_reg),
      .start_offset  (start_off_reg),
      .last_index    (last_index_reg),
      .lead_index    (lead_index_reg),
      .fe_beat_valid (fe_beat_valid),
      .fe_beat_data  (fe_beat_data),
      .fe_beat_erase (fe_beat_erase),
      .fe_beat_index (fe_beat_index),
      .fe_beat_last  (fe_beat_last),
      .fe_done_valid (fe_done_valid),
      .fe_done_status(fe_done_status),
      .fe_done_backup(fe_done_backup),
      .fe_done_ta    (fe_done_ta),
      .fe_sync_err   (fe_sync_err),
      .fe_lead       (fe_lead)
  );

endmodule
