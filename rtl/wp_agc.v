// Automatic gain control
`include "wp_defs.vh"

module wp_agc (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [`WP_FECFG_W-1:0] fe_cfg,
    input  wire                   ip_valid,
    input  wire [ `WP_BEAT_W-1:0] ip_data,
    input  wire [  `WP_LANES-1:0] ip_erase,
    input  wire                   ip_gate,
    input  wire                   eq_valid,
    input  wire [ `WP_BEAT_W-1:0] eq_data,
    input  wire [ `WP_BEAT_W-1:0] eq_ideal,
    input  wire [  `WP_LANES-1:0] eq_erase,
    input  wire [  `WP_LANES-1:0] eq_dec,
    input  wire                   eq_gate,
    output wire                   ag_valid,
    output wire [ `WP_BEAT_W-1:0] ag_data,
    output wire [  `WP_LANES-1:0] ag_erase,
    output wire                   ag_gate,
    output wire [           11:0] agc_gain
);

  localparam LANES = `WP_LANES;
  localparam SMP_W = `WP_SMP_W;
  localparam BEAT_W = `WP_BEAT_W;
  localparam GAIN_W = 20;
  localparam USED_W = 12;
  localparam PROD_W = 21;
  localparam SQ_W = 15;
  localparam PAIR_W = 17;
  localparam DIFF_W = 9;
  localparam TERM_W = 17;
  localparam TPAIR_W = 18;
  localparam ERR_W = 20;
  localparam LEN_W = 8;
  localparam TGT_W = 7;
  localparam SHIFT_W = 4;
  localparam COUNT_W = 8;
  localparam [GAIN_W-1:0] GAIN_ONE = 20'h10000;
  localparam [GAIN_W-1:0] GAIN_MIN = 20'h04000;
  localparam [GAIN_W-1:0] GAIN_MAX = 20'hFFFFF;
  localparam [PROD_W-1:0] ROUND = 21'd128;

  /* verilator lint_off UNUSEDSIGNAL */
  // The settings record carries the fields of every front-end unit.
  wire [`WP_FECFG_W-1:0] cfg = fe_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      LEN_W-1:0] cfg_acq_len = cfg[`WP_F_ACQ_LEN_LSB+:LEN_W];
  wire [      TGT_W-1:0] cfg_target = cfg[`WP_F_AGC_TGT_LSB+:TGT_W];
  wire [    SHIFT_W-1:0] cfg_shift = cfg[`WP_F_AGC_SHIFT_LSB+:SHIFT_W];

  // Load the settings at the gate edge
  reg                    ip_gate_prev_reg;
  wire                   ip_rise = ip_gate & ~ip_gate_prev_reg;
  reg  [      LEN_W-1:0] acq_len_reg;
  reg  [      TGT_W-1:0] target_reg;
  reg  [    SHIFT_W-1:0] shift_reg;
  // Acquisition is counted in whole beats.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      LEN_W-1:0] acq_len_used = ip_rise ? cfg_acq_len : acq_len_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      LEN_W-1:0] acq_beats = {2'b00, acq_len_used[LEN_W-1:2]};

  // Count the sector beats
  reg  [    COUNT_W-1:0] ip_count_reg;
  wire [    COUNT_W-1:0] ip_index = ip_rise ? {COUNT_W{1'b0}} : ip_count_reg;
  wire                   ip_beat = ip_valid & ip_gate;
  wire                   ip_acq = ip_beat && (ip_index < acq_beats) && !(|ip_erase);

  always @(posedge clk) begin
    if (!rst_n) begin
      ip_gate_prev_reg <= 1'b0;
      acq_len_reg      <= {LEN_W{1'b0}};
      target_reg       <= {TGT_W{1'b0}};
      shift_reg        <= {SHIFT_W{1'b0}};
      ip_count_reg     <= {COUNT_W{1'b0}};
    end else begin
      ip_gate_prev_reg <= ip_gate;
      if (ip_rise) begin
        acq_len_reg <= cfg_acq_len;
        target_reg  <= cfg_target;
        shift_reg   <= cfg_shift;
      end
      if (ip_beat && ip_index != {COUNT_W{1'b1}}) begin
        ip_count_reg <= ip_index + 1'b1;
      end else begin
        ip_count_reg <= ip_index;
      end
    end
  end

  // Apply the gain
  reg [GAIN_W-1:0] gain_reg;
  wire [USED_W-1:0] gain_used = gain_reg[GAIN_W-1-:USED_W];
  reg [PROD_W*LANES-1:0] prod_reg;

  genvar g;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_gain
      wire signed [ SMP_W-1:0] sample = ip_data[g*SMP_W+:SMP_W];
      wire signed [  USED_W:0] gain_signed = {1'b0, gain_used};
      wire signed [PROD_W-1:0] product = sample * gain_signed;

      always @(posedge clk) begin
        prod_reg[g*PROD_W+:PROD_W] <= product;
      end
    end
  endgenerate

  reg             valid1_reg;
  reg [LANES-1:0] erase1_reg;
  reg             gate1_reg;
  reg             acq1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
      erase1_reg <= {LANES{1'b0}};
      gate1_reg  <= 1'b0;
      acq1_reg   <= 1'b0;
    end else begin
      valid1_reg <= ip_valid;
      erase1_reg <= ip_erase;
      gate1_reg  <= ip_gate;
      acq1_reg   <= ip_acq;
    end
  end

  // Round and saturate
  reg [BEAT_W-1:0] data2_reg;
  reg              valid2_reg;
  reg [ LANES-1:0] erase2_reg;
  reg              gate2_reg;
  reg              acq2_reg;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_round
      // The fraction bits are dropped by the rounding shift.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [PROD_W-1:0] rounded = prod_reg[g*PROD_W+:PROD_W] + ROUND;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [PROD_W-9:0] scaled = rounded[PROD_W-1:8];

      always @(posedge clk) begin
        if (scaled > 13'sd127) begin
          data2_reg[g*SMP_W+:SMP_W] <= 8'h7f;
        end else if (scaled < -13'sd128) begin
          data2_reg[g*SMP_W+:SMP_W] <= 8'h80;
        end else begin
          data2_reg[g*SMP_W+:SMP_W] <= scaled[SMP_W-1:0];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      valid2_reg <= 1'b0;
      erase2_reg <= {LANES{1'b0}};
      gate2_reg  <= 1'b0;
      acq2_reg   <= 1'b0;
    end else begin
      valid2_reg <= valid1_reg;
      erase2_reg <= erase1_reg;
      gate2_reg  <= gate1_reg;
      acq2_reg   <= acq1_reg;
    end
  end

  assign ag_valid = valid2_reg;
  assign ag_data  = data2_reg;
  assign ag_erase = erase2_reg;
  assign ag_gate  = gate2_reg;

  // Measure the output power
  reg [SQ_W*LANES-1:0] square_reg;
  reg                  acq3_reg;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_square
      wire signed [SMP_W:0] sample = {data2_reg[g*SMP_W+SMP_W-1], data2_reg[g*SMP_W+:SMP_W]};
      // A square of an 8-bit sample fits in 15 bits.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [2*SMP_W+1:0] product = sample * sample;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        square_reg[g*SQ_W+:SQ_W] <= product[SQ_W-1:0];
      end
    end
  endgenerate

  reg [PAIR_W-1:0] power_low_reg;
  reg [PAIR_W-1:0] power_high_reg;
  reg              acq4_reg;

  always @(posedge clk) begin
    power_low_reg  <= {2'b00, square_reg[0+:SQ_W]} + {2'b00, square_reg[SQ_W+:SQ_W]};
    power_high_reg <= {2'b00, square_reg[2*SQ_W+:SQ_W]} + {2'b00, square_reg[3*SQ_W+:SQ_W]};
  end

  wire [2*TGT_W-1:0] target_square = target_reg * target_reg;
  wire signed [ERR_W-1:0] acq_err = $signed(
      {4'd0, target_square, 2'b00}
  ) - $signed(
      {3'd0, power_low_reg}
  ) - $signed(
      {3'd0, power_high_reg}
  );

  // Detect the equalizer gate edge and count its beats
  // Quiet beat: no transition in the decisions of this eq beat and the three before
  // On a channel with DC a long run (the zero pad) sits at a level the equalizer was not fitted
  // to, so tracking there would pull the gain away from the data that follows.
  localparam integer QUIET_W = 16;
  wire eq_quiet;

  wp_quiet #(
      .LANES  (LANES),
      .QUIET_W(QUIET_W)
  ) u_quiet (
      .clk      (clk),
      .rst_n    (rst_n),
      .dec_valid(eq_valid),
      .dec_bits (eq_dec),
      .quiet    (eq_quiet)
  );

  reg eq_gate_prev_reg;
  wire eq_rise = eq_gate & ~eq_gate_prev_reg;
  reg [COUNT_W-1:0] eq_count_reg;
  wire [COUNT_W-1:0] eq_index = eq_rise ? {COUNT_W{1'b0}} : eq_count_reg;
  wire eq_beat = eq_valid & eq_gate;
  wire [LEN_W-1:0] track_first = {2'b00, acq_len_reg[LEN_W-1:2]} + 1'b1;
  wire eq_track = eq_beat && (eq_index >= track_first) && !(|eq_erase) && !eq_quiet;

  always @(posedge clk) begin
    if (!rst_n) begin
      eq_gate_prev_reg <= 1'b0;
      eq_count_reg     <= {COUNT_W{1'b0}};
    end else begin
      eq_gate_prev_reg <= eq_gate;
      if (eq_beat && eq_index != {COUNT_W{1'b1}}) begin
        eq_count_reg <= eq_index + 1'b1;
      end else begin
        eq_count_reg <= eq_index;
      end
    end
  end

  // Measure the equalized amplitude error
  reg [DIFF_W*LANES-1:0] diff_reg;
  reg [ SMP_W*LANES-1:0] ideal_reg;
  reg [TERM_W*LANES-1:0] term_reg;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_track
      wire signed [DIFF_W-1:0] ideal = {eq_ideal[g*SMP_W+SMP_W-1], eq_ideal[g*SMP_W+:SMP_W]};
      wire signed [DIFF_W-1:0] sample = {eq_data[g*SMP_W+SMP_W-1], eq_data[g*SMP_W+:SMP_W]};
      wire signed [ SMP_W-1:0] ideal_held = ideal_reg[g*SMP_W+:SMP_W];
      wire signed [DIFF_W-1:0] diff_held = diff_reg[g*DIFF_W+:DIFF_W];
      wire signed [TERM_W-1:0] term = ideal_held * diff_held;

      always @(posedge clk) begin
        diff_reg[g*DIFF_W+:DIFF_W] <= ideal - sample;
        ideal_reg[g*SMP_W+:SMP_W]  <= eq_ideal[g*SMP_W+:SMP_W];
        term_reg[g*TERM_W+:TERM_W] <= term;
      end
    end
  endgenerate

  reg signed [TPAIR_W-1:0] track_low_reg;
  reg signed [TPAIR_W-1:0] track_high_reg;

  always @(posedge clk) begin
    track_low_reg <= sext_term(term_reg[0+:TERM_W]) + sext_term(term_reg[TERM_W+:TERM_W]);
    track_high_reg <= sext_term(term_reg[2*TERM_W+:TERM_W]) + sext_term(term_reg[3*TERM_W+:TERM_W]);
  end

  wire signed [ERR_W-1:0] track_err = {{(ERR_W - TPAIR_W) {track_low_reg[TPAIR_W-1]}}, track_low_reg}
                                      + {{(ERR_W - TPAIR_W) {track_high_reg[TPAIR_W-1]}}, track_high_reg};

  reg track1_reg;
  reg track2_reg;
  reg track3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      acq3_reg   <= 1'b0;
      acq4_reg   <= 1'b0;
      track1_reg <= 1'b0;
      track2_reg <= 1'b0;
      track3_reg <= 1'b0;
    end else begin
      acq3_reg   <= acq2_reg;
      acq4_reg   <= acq3_reg;
      track1_reg <= eq_track;
      track2_reg <= track1_reg;
      track3_reg <= track2_reg;
    end
  end

  // Select the error of this cycle
  reg signed [ERR_W-1:0] err_reg;
  reg                    err_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_reg       <= {ERR_W{1'b0}};
    end else begin
      err_valid_reg <= acq4_reg | track3_reg;
      err_reg       <= acq4_reg ? acq_err : track_err;
    end
  end

  // Update the gain
  wire signed [ERR_W-1:0] err_step = err_reg >>> shift_reg;
  wire signed [GAIN_W+1:0] gain_sum = $signed(
      {2'b00, gain_reg}
  ) + {{(GAIN_W + 2 - ERR_W) {err_step[ERR_W-1]}}, err_step};

  always @(posedge clk) begin
    if (!rst_n) begin
      gain_reg <= GAIN_ONE;
    end else if (err_valid_reg) begin
      if (gain_sum < $signed({2'b00, GAIN_MIN})) begin
        gain_reg <= GAIN_MIN;
      end else if (gain_sum > $signed({2'b00, GAIN_MAX})) begin
        gain_reg <= GAIN_MAX;
      end else begin
        gain_reg <= gain_sum[GAIN_W-1:0];
      end
    end
  end

  assign agc_gain = gain_used;

  function automatic signed [TPAIR_W-1:0] sext_term;
    input [TERM_W-1:0] value;
    begin
      sext_term = {{(TPAIR_W - TERM_W) {value[TERM_W-1]}}, value};
    end
  endfunction

endmodule
