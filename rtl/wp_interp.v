// Interpolator
`include "wp_defs.vh"

module wp_interp (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [`WP_FECFG_W-1:0] fe_cfg,
    input  wire [ `WP_BEAT_W-1:0] cnd_data,
    input  wire [  `WP_LANES-1:0] cnd_erase,
    input  wire                   cnd_gate,
    input  wire [  `WP_NCO_W-1:0] tl_adj,
    input  wire                   tl_lock,
    output wire                   ip_valid,
    output wire [ `WP_BEAT_W-1:0] ip_data,
    output wire [  `WP_LANES-1:0] ip_erase,
    output wire                   ip_gate,
    output wire                   ip_zps_valid,
    output wire [           15:0] ip_zps_bit,
    output wire [  `WP_NCO_W-1:0] ip_zps_freq
);

  localparam LANES = `WP_LANES;
  localparam BEAT_W = `WP_BEAT_W;
  localparam NCO_W = `WP_NCO_W;
  localparam STEP_W = `WP_F_STEP_W;
  localparam TARGET_W = `WP_TARGET_W;
  localparam S_W = 23;
  localparam SUM_W = 26;
  localparam COUNT_W = 16;
  localparam TERM_W = 18;
  localparam JUMP_W = 23;
  localparam MAIN_DELAY = 32;
  localparam LINE_W = BEAT_W + LANES + 1;
  localparam [SUM_W-1:0] S_MIN = 26'd2097152;
  localparam [SUM_W-1:0] S_MAX = 26'd8388607;
  localparam [STEP_W-1:0] BAND_STEP = 16'd24576;

  /* verilator lint_off UNUSEDSIGNAL */
  // The settings record carries the fields of every front-end unit.
  wire    [`WP_FECFG_W-1:0] cfg = fe_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [     STEP_W-1:0] cfg_step = cfg[`WP_F_STEP_LSB+:STEP_W];
  wire    [   TARGET_W-1:0] cfg_target = cfg[`WP_F_TARGET_LSB+:TARGET_W];

  // Delay the main path behind the preview
  // The main path runs MAIN_DELAY cycles behind the preview, so the preamble
  // estimate from the preview lands in the main NCO before the sync mark.
  reg     [     LINE_W-1:0] line_reg                                     [0:MAIN_DELAY-1];

  integer                   i;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < MAIN_DELAY; i = i + 1) begin
        line_reg[i] <= {LINE_W{1'b0}};
      end
    end else begin
      line_reg[0] <= {cnd_gate, cnd_erase, cnd_data};
      for (i = 1; i < MAIN_DELAY; i = i + 1) begin
        line_reg[i] <= line_reg[i-1];
      end
    end
  end

  wire [  BEAT_W-1:0] main_data = line_reg[MAIN_DELAY-1][0+:BEAT_W];
  wire [   LANES-1:0] main_erase = line_reg[MAIN_DELAY-1][BEAT_W+:LANES];
  wire                main_gate = line_reg[MAIN_DELAY-1][LINE_W-1];

  // Detect the gate edges and load the settings
  reg                 preview_prev_reg;
  reg                 main_prev_reg;
  wire                preview_start = cnd_gate & ~preview_prev_reg;
  wire                main_start = main_gate & ~main_prev_reg;
  reg  [  STEP_W-1:0] preview_step_reg;
  reg                 preview_band_reg;
  reg  [  STEP_W-1:0] step_reg;
  reg  [TARGET_W-1:0] target_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      preview_prev_reg <= 1'b0;
      main_prev_reg    <= 1'b0;
      preview_step_reg <= {STEP_W{1'b0}};
      preview_band_reg <= 1'b0;
      step_reg         <= {STEP_W{1'b0}};
      target_reg       <= {TARGET_W{1'b0}};
    end else begin
      preview_prev_reg <= cnd_gate;
      main_prev_reg    <= main_gate;
      if (preview_start) begin
        preview_step_reg <= cfg_step;
        preview_band_reg <= cfg_step >= BAND_STEP;
        target_reg       <= cfg_target;
      end
      if (main_start) begin
        step_reg <= cfg_step;
      end
    end
  end

  // Form the preview step
  wire [STEP_W-1:0] preview_step_used = preview_start ? cfg_step : preview_step_reg;
  wire [SUM_W-1:0] preview_sum = {3'b000, preview_step_used, 7'd0};
  reg [S_W-1:0] preview_nco_step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      preview_nco_step_reg <= S_MIN[S_W-1:0];
    end else if (preview_sum < S_MIN) begin
      preview_nco_step_reg <= S_MIN[S_W-1:0];
    end else if (preview_sum > S_MAX) begin
      preview_nco_step_reg <= S_MAX[S_W-1:0];
    end else begin
      preview_nco_step_reg <= preview_sum[S_W-1:0];
    end
  end

  // Form the main step
  // The loop correction comes straight from the timing loop's output
  // register, so the step sum is the only logic on that path.
  wire                    freq_on;
  wire       [ NCO_W-1:0] zps_freq;
  wire       [STEP_W-1:0] step_used = main_start ? cfg_step : step_reg;
  reg signed [ NCO_W-1:0] correction;

  always @(*) begin
    if (main_start || !freq_on) begin
      correction = {NCO_W{1'b0}};
    end else if (tl_lock) begin
      correction = tl_adj;
    end else begin
      correction = zps_freq;
    end
  end

  wire signed [SUM_W-1:0] step_sum = $signed(
      {3'b000, step_used, 7'd0}
  ) + {{(SUM_W - NCO_W) {correction[NCO_W-1]}}, correction};
  reg [S_W-1:0] step_reg_nco;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg_nco <= S_MIN[S_W-1:0];
    end else if (step_sum < $signed(S_MIN)) begin
      step_reg_nco <= S_MIN[S_W-1:0];
    end else if (step_sum > $signed(S_MAX)) begin
      step_reg_nco <= S_MAX[S_W-1:0];
    end else begin
      step_reg_nco <= step_sum[S_W-1:0];
    end
  end

  // Preview path for the preamble estimate
  wire                      preview_valid;
  wire        [ BEAT_W-1:0] preview_data;
  wire        [  LANES-1:0] preview_erase;
  wire                      preview_gate;
  // Only the main path's bit count is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [COUNT_W-1:0] preview_count;
  wire signed [ TERM_W-1:0] preview_term;
  /* verilator lint_on UNUSEDSIGNAL */

  wp_interp_path u_preview (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_data    (cnd_data),
      .s_erase   (cnd_erase),
      .s_gate    (cnd_gate),
      .s_start   (preview_start),
      .band      (preview_band_reg),
      .step      (preview_nco_step_reg),
      .jump_valid(1'b0),
      .jump      ({JUMP_W{1'b0}}),
      .m_valid   (preview_valid),
      .m_data    (preview_data),
      .m_erase   (preview_erase),
      .m_gate    (preview_gate),
      .bit_count (preview_count),
      .bit_term  (preview_term)
  );

  // Main path
  wire                      jump_valid;
  wire        [ JUMP_W-1:0] jump;
  wire        [COUNT_W-1:0] main_count;
  wire signed [ TERM_W-1:0] main_term;

  wp_interp_path u_main (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_data    (main_data),
      .s_erase   (main_erase),
      .s_gate    (main_gate),
      .s_start   (main_start),
      .band      (1'b0),
      .step      (step_reg_nco),
      .jump_valid(jump_valid),
      .jump      (jump),
      .m_valid   (ip_valid),
      .m_data    (ip_data),
      .m_erase   (ip_erase),
      .m_gate    (ip_gate),
      .bit_count (main_count),
      .bit_term  (main_term)
  );

  // Measure the preamble phase
  wp_interp_zps u_zps (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (main_start),
      .step      (preview_step_reg),
      .target    (target_reg),
      .bit_term  (main_term),
      .ip_valid  (preview_valid),
      .ip_data   (preview_data),
      .ip_erase  (preview_erase),
      .ip_gate   (preview_gate),
      .freq_on   (freq_on),
      .freq      (zps_freq),
      .jump_valid(jump_valid),
      .jump      (jump),
      .done      (ip_zps_valid)
  );

  // Hold the bit count of the cycle after the jump for the report
  reg [COUNT_W-1:0] zps_bit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      zps_bit_reg <= {COUNT_W{1'b0}};
    end else begin
      zps_bit_reg <= main_count;
    end
  end

  assign ip_zps_bit  = zps_bit_reg;
  assign ip_zps_freq = zps_freq;

endmodule
