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
  localparam integer MARK_W = `WP_SYNC_W;
  localparam integer HIST_W = MARK_W + 2;
  localparam integer POS_W = 16;
  localparam integer MISM_W = 5;
  localparam integer RUN_W = 6;
  localparam integer WIN_W = 8;
  localparam integer OFF_W = 8;
  localparam integer TOL_W = 3;
  localparam integer LEAD_W = 16;
  localparam integer IDX_W = `WP_BEAT_IDX_W;
  localparam integer DELTA_W = 10;
  localparam integer CFG_NB_W = 7;
  localparam [RUN_W-1:0] RUN_MAX = {RUN_W{1'b1}};

  genvar gl;

  // Stage 1: register the input and find gate edges
  reg                   gate_prev_reg;
  reg                   s1_beat_reg;
  reg                   s1_rise_reg;
  reg                   s1_fall_reg;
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
    end
  end

  // Mark settings for the correlators
  reg [MARK_W-1:0] mark_pri_reg;
  reg [MARK_W-1:0] mark_bak_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_pri_reg <= {MARK_W{1'b0}};
      mark_bak_reg <= {MARK_W{1'b0}};
    end else if (in_rise) begin
      mark_pri_reg <= fe_cfg[`WP_F_SYNC_PRI_LSB+:MARK_W];
      mark_bak_reg <= fe_cfg[`WP_F_SYNC_BAK_LSB+:MARK_W];
    end
  end

  // Position counter and decision history
  reg  [           POS_W-1:0] pos_reg;
  reg  [          HIST_W-1:0] hist_reg;
  wire [           POS_W-1:0] base = s1_rise_reg ? {POS_W{1'b0}} : pos_reg;
  wire [          HIST_W-1:0] hist = s1_rise_reg ? {HIST_W{1'b0}} : hist_reg;
  wire [HIST_W+`WP_LANES-1:0] bits = {s1_dec_reg, hist};

  always @(posedge clk) begin
    if (!rst_n) begin
      pos_reg  <= {POS_W{1'b0}};
      hist_reg <= {HIST_W{1'b0}};
    end else if (s1_beat_reg) begin
      pos_reg  <= base + LANES[POS_W-1:0];
      hist_reg <= bits[HIST_W+`WP_LANES-1:`WP_LANES];
    end else if (s1_rise_reg) begin
      pos_reg  <= {POS_W{1'b0}};
      hist_reg <= {HIST_W{1'b0}};
    end
  end

  // Correlate both marks and test the preamble pattern at every lane
  wire [MISM_W-1:0] mism_pri[0:LANES-1];
  wire [MISM_W-1:0] mism_bak[0:LANES-1];
  wire [ LANES-1:0] like;

  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_corr
      // bits[HIST_W + gl] is the decision at position base + gl
      wire [MARK_W-1:0] window = bits[HIST_W+gl-MARK_W+1+:MARK_W];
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
      assign like[gl] = (bits[HIST_W+gl] != bits[HIST_W+gl-2]) && ((base + gl[POS_W-1:0]) >= 2);
    end
  endgenerate

  // Stage 2: search inputs
  reg                    s2_beat_reg;
  reg                    s2_rise_reg;
  reg                    s2_fall_reg;
  reg [  `WP_BEAT_W-1:0] s2_data_reg;
  reg [   `WP_LANES-1:0] s2_erase_reg;
  reg [       POS_W-1:0] s2_base_reg;
  reg [       LANES-1:0] s2_like_reg;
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

  always @(posedge clk) begin : p_loop_1
    integer j;

    if (s1_beat_reg) begin
      s2_data_reg  <= s1_data_reg;
      s2_erase_reg <= s1_erase_reg;
      s2_base_reg  <= base;
      s2_like_reg  <= like;
      for (j = 0; j < LANES; j = j + 1) begin
        s2_mism_pri_reg[j*MISM_W+:MISM_W] <= mism_pri[j];
        s2_mism_bak_reg[j*MISM_W+:MISM_W] <= mism_bak[j];
      end
    end
  end

  // Qualification length and per-lane thresholds
  reg        [RUN_W-1:0] qual_len_reg;
  reg signed [  RUN_W:0] qual_need_reg                                           [0:LANES-1];
  wire       [RUN_W-1:0] cfg_qual = {1'b0, fe_cfg[`WP_F_PRE_LEN_LSB+3+:RUN_W-1]};

  always @(posedge clk) begin : p_loop_2
    integer j;

    if (!rst_n) begin
      qual_len_reg <= {RUN_W{1'b0}};
      for (j = 0; j < LANES; j = j + 1) qual_need_reg[j] <= {(RUN_W + 1) {1'b0}};
    end else if (s1_rise_reg) begin
      qual_len_reg <= cfg_qual;
      for (j = 0; j < LANES; j = j + 1) begin
        qual_need_reg[j] <= {1'b0, cfg_qual} - j[RUN_W:0] - 1'b1;
      end
    end
  end

  // Run of preamble-like positions and the qualification point
  reg              run_qual_reg;
  reg  [RUN_W-1:0] run_reg;
  reg  [POS_W-1:0] qual_pos_reg;
  wire             run_qual = s2_rise_reg ? 1'b0 : run_qual_reg;
  wire [RUN_W-1:0] run = s2_rise_reg ? {RUN_W{1'b0}} : run_reg;
  wire [LANES-1:0] reach;
  wire [LANES-1:0] prefix;
  wire [      2:0] tail_len                                     [0:LANES-1];
  wire [  RUN_W:0] run_sum = {1'b0, run} + 7'd4;
  wire [RUN_W-1:0] run_next;
  reg  [      1:0] first_lane;

  assign prefix[0]   = s2_like_reg[0];
  assign tail_len[0] = {2'b00, s2_like_reg[0]};

  generate
    for (gl = 1; gl < LANES; gl = gl + 1) begin : g_prefix
      assign prefix[gl]   = prefix[gl-1] && s2_like_reg[gl];
      assign tail_len[gl] = s2_like_reg[gl] ? tail_len[gl-1] + 3'd1 : 3'd0;
    end

    // While the whole beat so far is preamble-like the run at lane gl is run + gl + 1
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_reach
      wire signed [RUN_W:0] run_ext = {1'b0, run};
      assign reach[gl] = prefix[gl] ? (run_ext >= qual_need_reg[gl]) :
          ({{(RUN_W - 3) {1'b0}}, tail_len[gl]} >= qual_len_reg);
    end
  endgenerate

  assign run_next = prefix[LANES-1] ? (run_sum[RUN_W] ? RUN_MAX : run_sum[RUN_W-1:0]) :
      {{(RUN_W - 3) {1'b0}}, tail_len[LANES-1]};

  always @(*) begin : p_loop_3
    integer j;

    first_lane = 2'd3;
    for (j = LANES - 1; j >= 0; j = j - 1) begin
      if (reach[j]) first_lane = j[1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_qual_reg <= 1'b0;
      run_reg      <= {RUN_W{1'b0}};
      qual_pos_reg <= {POS_W{1'b0}};
    end else if (s2_beat_reg) begin
      run_reg <= run_next;
      if (!run_qual && (|reach)) begin
        run_qual_reg <= 1'b1;
        qual_pos_reg <= s2_base_reg + {{(POS_W - 2) {1'b0}}, first_lane};
      end else begin
        run_qual_reg <= run_qual;
      end
    end else if (s2_rise_reg) begin
      run_qual_reg <= 1'b0;
      run_reg      <= {RUN_W{1'b0}};
    end
  end

  // Stage 3: qualified beats
  reg                    s3_beat_reg;
  reg                    s3_rise_reg;
  reg                    s3_fall_reg;
  reg                    s3_qual_reg;
  reg [       POS_W-1:0] s3_qual_pos_reg;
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
      s3_qual_reg <= run_qual || (|reach);
      s3_qual_pos_reg <= run_qual ? qual_pos_reg : s2_base_reg + {{(POS_W - 2) {1'b0}}, first_lane};
      s3_data_reg <= s2_data_reg;
      s3_erase_reg <= s2_erase_reg;
      s3_base_reg <= s2_base_reg;
      s3_mism_pri_reg <= s2_mism_pri_reg;
      s3_mism_bak_reg <= s2_mism_bak_reg;
    end
  end

  // Window settings
  reg  [TOL_W-1:0] tol_reg;
  reg  [WIN_W-1:0] win_reg;
  reg  [  OFF_W:0] bak_lo_reg;
  reg  [  OFF_W:0] bak_hi_reg;
  reg  [  OFF_W:0] close_reg;
  wire [WIN_W-1:0] cfg_win = fe_cfg[`WP_F_SYNC_WIN_LSB+:WIN_W];
  wire [OFF_W-1:0] cfg_off = fe_cfg[`WP_F_BAK_OFF_LSB+:OFF_W];
  wire [  OFF_W:0] cfg_close = {1'b0, cfg_off} + {1'b0, cfg_win};

  always @(posedge clk) begin
    if (!rst_n) begin
      tol_reg    <= {TOL_W{1'b0}};
      win_reg    <= {WIN_W{1'b0}};
      bak_lo_reg <= {(OFF_W + 1) {1'b0}};
      bak_hi_reg <= {(OFF_W + 1) {1'b0}};
      close_reg  <= {(OFF_W + 1) {1'b0}};
    end else if (s2_rise_reg) begin
      tol_reg    <= fe_cfg[`WP_F_SYNC_TOL_LSB+:TOL_W];
      win_reg    <= cfg_win;
      bak_lo_reg <= {1'b0, cfg_off} + 1'b1;
      bak_hi_reg <= cfg_close;
      close_reg  <= (cfg_close == 0) ? {{OFF_W{1'b0}}, 1'b1} : cfg_close;
    end
  end

  // Place every lane in the windows and test the marks
  wire [POS_W-1:0] since = s3_base_reg - s3_qual_pos_reg;
  wire [LANES-1:0] hit_pri;
  wire [LANES-1:0] hit_bak;
  wire [LANES-1:0] closing;

  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_win
      // Lanes at or before the qualification point give k <= 0 and wrap to large values
      wire [POS_W-1:0] k = since + gl[POS_W-1:0];
      wire after = s3_qual_reg && !k[POS_W-1] && (k != 0);
      wire in_pri = after && (k <= {{(POS_W - WIN_W) {1'b0}}, win_reg});
      wire in_bak = after && (k >= {{(POS_W - OFF_W - 1) {1'b0}}, bak_lo_reg}) &&
          (k <= {{(POS_W - OFF_W - 1) {1'b0}}, bak_hi_reg});
      wire [MISM_W-1:0] mp = s3_mism_pri_reg[gl*MISM_W+:MISM_W];
      wire [MISM_W-1:0] mb = s3_mism_bak_reg[gl*MISM_W+:MISM_W];

      assign hit_pri[gl] = in_pri && (mp <= {{(MISM_W - TOL_W) {1'b0}}, tol_reg});
      assign hit_bak[gl] = in_bak && (mb <= {{(MISM_W - TOL_W) {1'b0}}, tol_reg});
      assign closing[gl] = after && (k >= {{(POS_W - OFF_W - 1) {1'b0}}, close_reg});
    end
  endgenerate

  // Stage 4: window results
  reg                    s4_beat_reg;
  reg                    s4_rise_reg;
  reg                    s4_fall_reg;
  reg [  `WP_BEAT_W-1:0] s4_data_reg;
  reg [   `WP_LANES-1:0] s4_erase_reg;
  reg [       LANES-1:0] s4_hit_pri_reg;
  reg [       LANES-1:0] s4_hit_bak_reg;
  reg [       LANES-1:0] s4_closing_reg;
  reg [LANES*MISM_W-1:0] s4_mism_pri_reg;
  reg [LANES*MISM_W-1:0] s4_mism_bak_reg;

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

  always @(posedge clk) begin
    if (s3_beat_reg) begin
      s4_data_reg     <= s3_data_reg;
      s4_erase_reg    <= s3_erase_reg;
      s4_hit_pri_reg  <= hit_pri;
      s4_hit_bak_reg  <= hit_bak;
      s4_closing_reg  <= closing;
      s4_mism_pri_reg <= s3_mism_pri_reg;
      s4_mism_bak_reg <= s3_mism_bak_reg;
    end
  end

  // Backup offset for the codeword start
  reg [OFF_W-1:0] start_off_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_off_reg <= {OFF_W{1'b0}};
    end else if (s3_rise_reg) begin
      start_off_reg <= fe_cfg[`WP_F_BAK_OFF_LSB+:OFF_W];
    end
  end

  // Take the first event of the sector
  reg               search_done_reg;
  wire              search_done = s4_rise_reg ? 1'b0 : search_done_reg;
  reg               ev_found;
  reg               ev_close;
  reg               ev_backup;
  reg  [       1:0] ev_lane;
  reg  [MISM_W-1:0] ev_mism;

  always @(*) begin : p_loop_4
    integer j;

    ev_found  = 1'b0;
    ev_close  = 1'b0;
    ev_backup = 1'b0;
    ev_lane   = 2'd0;
    ev_mism   = {MISM_W{1'b0}};
    for (j = LANES - 1; j >= 0; j = j - 1) begin
      if (s4_hit_pri_reg[j] || s4_hit_bak_reg[j] || s4_closing_reg[j]) begin
        ev_found = s4_hit_pri_reg[j] || s4_hit_bak_reg[j];
        ev_close = !(s4_hit_pri_reg[j] || s4_hit_bak_reg[j]);
        ev_backup = !s4_hit_pri_reg[j] && s4_hit_bak_reg[j];
        ev_lane = j[1:0];
        ev_mism   = s4_hit_pri_reg[j] ? s4_mism_pri_reg[j*MISM_W+:MISM_W] :
            s4_mism_bak_reg[j*MISM_W+:MISM_W];
      end
    end
  end

  wire take = s4_beat_reg && !search_done && (ev_found || ev_close);

  always @(posedge clk) begin
    if (!rst_n) begin
      search_done_reg <= 1'b0;
    end else begin
      search_done_reg <= search_done || take;
    end
  end

  // Stage 5: events for delivery
  reg                  s5_beat_reg;
  reg                  s5_rise_reg;
  reg                  s5_fall_reg;
  reg                  s5_found_reg;
  reg                  s5_close_reg;
  reg                  s5_backup_reg;
  reg [   DELTA_W-1:0] s5_delta_reg;
  reg [           3:0] s5_mism_reg;
  reg [`WP_BEAT_W-1:0] s5_data_reg;
  reg [ `WP_LANES-1:0] s5_erase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s5_beat_reg  <= 1'b0;
      s5_rise_reg  <= 1'b0;
      s5_fall_reg  <= 1'b0;
      s5_found_reg <= 1'b0;
      s5_close_reg <= 1'b0;
    end else begin
      s5_beat_reg  <= s4_beat_reg;
      s5_rise_reg  <= s4_rise_reg;
      s5_fall_reg  <= s4_fall_reg;
      s5_found_reg <= take && ev_found;
      s5_close_reg <= take && ev_close;
    end
  end

  // The first codeword beat ends ev_lane (+ BAK_OFF for the primary) positions into the next beat
  always @(posedge clk) begin
    if (s4_beat_reg) begin
      s5_backup_reg <= ev_backup;
      s5_mism_reg <= (ev_mism > 5'd15) ? 4'd15 : ev_mism[3:0];
      s5_delta_reg  <= {{(DELTA_W - 2) {1'b0}}, ev_lane} +
          (ev_backup ? {DELTA_W{1'b0}} : {{(DELTA_W - OFF_W) {1'b0}}, start_off_reg});
      s5_data_reg <= s4_data_reg;
      s5_erase_reg <= s4_erase_reg;
    end
  end

  // Codeword geometry
  reg [IDX_W-1:0] last_index_reg;
  reg [IDX_W-1:0] lead_index_reg;
  wire [CFG_NB_W-1:0] cfg_nb = fe_cfg[`WP_F_NB_LSB+:CFG_NB_W];
  wire [LEAD_W-1:0] cfg_lead = fe_cfg[`WP_F_LEAD_LSB+:LEAD_W];
  wire [IDX_W-1:0] beats = {1'b0, cfg_nb, 6'd0} + {2'b00, cfg_nb, 5'd0};
  wire [IDX_W+2:0] lead_bits = {1'b0, beats, 2'b00} - {1'b0, cfg_lead};
  wire [IDX_W-1:0] lead_beat = lead_bits[IDX_W+1:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      last_index_reg <= {IDX_W{1'b0}};
      lead_index_reg <= {IDX_W{1'b0}};
    end else if (s4_rise_reg) begin
      last_index_reg <= beats - 1'b1;
      lead_index_reg <= lead_bits[IDX_W+2] ? {IDX_W{1'b0}} :
          (lead_beat >= beats) ? beats - 1'b1 : lead_beat;
    end
  end

  // Delivery state
  reg started_reg;
  reg ended_reg;
  reg backup_reg;
  reg ta_reg;
  reg [DELTA_W-1:0] delta_reg;
  reg [3:0] mism_reg;
  reg [IDX_W-1:0] index_reg;
  reg [`WP_BEAT_W-1:0] prev_data_reg;
  reg [`WP_LANES-1:0] prev_erase_reg;

  wire started = s5_rise_reg ? 1'b0 : started_reg;
  wire ended = s5_rise_reg ? 1'b0 : ended_reg;
  wire emit = s5_beat_reg && started && !ended && (delta_reg < LANES[DELTA_W-1:0]);
  wire last = emit && (index_reg == last_index_reg);
  wire [2*`WP_BEAT_W-1:0] pair_data = {s5_data_reg, prev_data_reg};
  wire [2*`WP_LANES-1:0] pair_erase = {s5_erase_reg, prev_erase_reg};
  wire [2:0] offset = {1'b0, delta_reg[1:0]} + 3'd1;
  wire [`WP_BEAT_W-1:0] out_data = pair_data[offset*SMP_W+:`WP_BEAT_W];
  wire [`WP_LANES-1:0] out_erase = pair_erase[offset+:`WP_LANES];
  wire fall_end = s5_fall_reg && !ended;
  wire done = last || fall_end || (s5_close_reg && !ended);

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= 1'b0;
      ended_reg   <= 1'b0;
      backup_reg  <= 1'b0;
      ta_reg      <= 1'b0;
      delta_reg   <= {DELTA_W{1'b0}};
      mism_reg    <= 4'd0;
      index_reg   <= {IDX_W{1'b0}};
    end else begin
      started_reg <= started || (s5_found_reg && !ended);
      ended_reg   <= ended || done;
      if (s5_rise_reg) begin
        backup_reg <= 1'b0;
        ta_reg     <= 1'b0;
        mism_reg   <= 4'd0;
        index_reg  <= {IDX_W{1'b0}};
      end
      if (s5_found_reg && !ended) begin
        backup_reg <= s5_backup_reg;
        mism_reg   <= s5_mism_reg;
        delta_reg  <= s5_delta_reg;
      end else if (s5_beat_reg && started && !emit) begin
        delta_reg <= delta_reg - LANES[DELTA_W-1:0];
      end
      if (emit) begin
        index_reg <= index_reg + 1'b1;
        ta_reg    <= ta_reg || (|out_erase);
      end
    end
  end

  always @(posedge clk) begin
    if (s5_beat_reg) begin
      prev_data_reg  <= s5_data_reg;
      prev_erase_reg <= s5_erase_reg;
    end
  end

  // Stage 6: outputs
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
      out_lead_reg <= emit && (index_reg == lead_index_reg);
      done_reg     <= done;
      if (done) begin
        done_status_reg <= last ? `WP_FE_ST_OK : started ? `WP_FE_ST_TRUNC : `WP_FE_ST_NOSYNC;
        done_backup_reg <= started && backup_reg;
        done_ta_reg     <= ta_reg || (emit && (|out_erase));
        done_err_reg    <= started ? mism_reg : 4'd0;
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
