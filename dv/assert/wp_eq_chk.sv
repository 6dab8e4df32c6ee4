// Equalizer checker
`include "wp_defs.vh"

module wp_eq_chk (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`WP_FECFG_W-1:0] fe_cfg,
    input wire                   ag_valid,
    input wire                   ag_gate,
    input wire                   eq_valid,
    input wire [ `WP_BEAT_W-1:0] eq_data,
    input wire [ `WP_BEAT_W-1:0] eq_ideal,
    input wire [  `WP_LANES-1:0] eq_dec,
    input wire [  `WP_LANES-1:0] eq_erase,
    input wire                   eq_tone,
    input wire                   eq_gate,
    input wire                   eq_base_valid,
    input wire [ `WP_BASE_W-1:0] eq_base_error,
    input wire                   dec_trained
);

  localparam [3:0] LATENCY = 4'd9;
  localparam [3:0] GATE_HOLD = 4'd12;
  localparam int TRAIN_FIRST = 4;

  // Count cycles out of reset and since the last gate change
  reg   [3:0] warm_reg;
  reg   [3:0] hold_reg;
  reg         gate_prev_reg;
  reg   [1:0] seen_reg;
  wire        rise = ag_gate && !gate_prev_reg;
  wire  [1:0] seen = rise ? 2'd0 : seen_reg;
  wire        tone_allowed = ag_valid && ag_gate && (seen == 2'd3);

  // Gated beat count and training limit of the sector
  int         gated_reg;
  int         acq_len_reg;
  logic       has_tone_reg;
  int         gated;
  int         acq_len;
  logic       has_tone;
  logic       train_allowed;
  logic       settled_allowed;
  int         beat_error;

  always_comb begin
    gated    = rise ? 0 : gated_reg;
    acq_len  = rise ? int'(fe_cfg[`WP_F_ACQ_LEN_LSB+:8]) : acq_len_reg;
    has_tone = rise ? tone_reference(fe_cfg[`WP_F_TARGET_LSB+:`WP_TARGET_W]) : has_tone_reg;
    train_allowed = ag_valid && ag_gate && gated >= TRAIN_FIRST && 4 * gated < acq_len;
    settled_allowed = ag_valid && ag_gate && 4 * gated >= acq_len;
    beat_error = 0;
    for (int i = 0; i < `WP_LANES; i++) begin
      beat_error += int'($signed(eq_data[8*i+:8])) - int'($signed(eq_ideal[8*i+:8]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gated_reg    <= 0;
      acq_len_reg  <= 0;
      has_tone_reg <= 1'b0;
    end else begin
      gated_reg    <= (ag_valid && ag_gate && gated < 64) ? gated + 1 : gated;
      acq_len_reg  <= acq_len;
      has_tone_reg <= has_tone;
    end
  end

  // Preamble tone reference not zero
  function automatic logic tone_reference(input logic [`WP_TARGET_W-1:0] taps);
    int g[5];
    for (int i = 0; i < 5; i++) g[i] = int'($signed(taps[i*`WP_TAP_W+:`WP_TAP_W]));
    return (g[0] - g[2] + g[4]) != 0 || (g[3] - g[1]) != 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      warm_reg      <= 4'd0;
      hold_reg      <= 4'hF;
      gate_prev_reg <= 1'b0;
      seen_reg      <= 2'd0;
    end else begin
      if (ag_valid && ag_gate && seen != 2'd3) seen_reg <= seen + 2'd1;
      else seen_reg <= seen;
      if (warm_reg != 4'hF) warm_reg <= warm_reg + 4'd1;
      gate_prev_reg <= ag_gate;
      if (ag_gate != gate_prev_reg) hold_reg <= 4'd1;
      else if (hold_reg != 4'hF) hold_reg <= hold_reg + 4'd1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Fixed latency from the input beat
  a_valid_latency :
  assert property (warm_reg >= LATENCY |-> eq_valid == $past(ag_valid, LATENCY));

  a_gate_latency :
  assert property (warm_reg >= LATENCY |-> eq_gate == $past(ag_gate, LATENCY));

  // Known outputs on every beat
  a_known :
  assert property (eq_valid |-> !$isunknown({eq_data, eq_ideal, eq_dec, eq_erase, eq_gate}));

  // Tone flag only after three gated beats of the sector
  a_tone_window :
  assert property (warm_reg >= LATENCY && eq_tone |-> eq_valid && $past(tone_allowed, LATENCY));

  // Training exactly on the allowed beats of a sector with a tone reference
  a_train_window :
  assert property (warm_reg >= LATENCY && eq_valid |-> dec_trained == $past(
      train_allowed && has_tone, LATENCY
  ));

  // A trained beat carries a rotation of 1100
  a_train_pattern :
  assert property (eq_valid && dec_trained |-> eq_dec inside {4'b1100, 4'b0110, 4'b0011, 4'b1001});

  // Baseline error only for a settled, gated beat without erasure, and zero otherwise
  a_base_zero :
  assert property (!eq_base_valid |-> eq_base_error == '0);

  a_base_window :
  assert property (warm_reg > LATENCY && eq_base_valid |-> $past(
      eq_valid && eq_gate && eq_erase == '0
  ) && $past(
      settled_allowed, LATENCY + 1
  ));

  a_base_value :
  assert property (warm_reg != 4'd0 && eq_base_valid |->
                   int'($signed(eq_base_error)) == $past(beat_error));

  // Dropping stale tap updates relies on the gate holding its level this long
  a_gate_hold :
  assert property (ag_gate != gate_prev_reg |-> hold_reg >= GATE_HOLD);

endmodule

bind wp_eq wp_eq_chk u_wp_eq_chk (.*);
