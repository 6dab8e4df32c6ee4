// Equalizer checker
`include "wp_defs.vh"

module wp_eq_chk (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  ag_valid,
    input wire                  ag_gate,
    input wire                  eq_valid,
    input wire [`WP_BEAT_W-1:0] eq_data,
    input wire [`WP_BEAT_W-1:0] eq_ideal,
    input wire [ `WP_LANES-1:0] eq_dec,
    input wire [ `WP_LANES-1:0] eq_erase,
    input wire                  eq_tone,
    input wire                  eq_gate
);

  localparam [3:0] LATENCY = 4'd9;
  localparam [3:0] GATE_HOLD = 4'd12;

  // Count cycles out of reset and since the last gate change
  reg  [3:0] warm_reg;
  reg  [3:0] hold_reg;
  reg        gate_prev_reg;
  reg  [1:0] seen_reg;
  wire       rise = ag_gate && !gate_prev_reg;
  wire [1:0] seen = rise ? 2'd0 : seen_reg;
  wire       tone_allowed = ag_valid && ag_gate && (seen == 2'd3);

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

  // Dropping stale tap updates relies on the gate holding its level this long
  a_gate_hold :
  assert property (ag_gate != gate_prev_reg |-> hold_reg >= GATE_HOLD);

endmodule

bind wp_eq wp_eq_chk u_wp_eq_chk (.*);
