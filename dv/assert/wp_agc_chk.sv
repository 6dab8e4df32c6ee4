// AGC checker
module wp_agc_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        ip_valid,
    input wire        ip_gate,
    input wire        ag_valid,
    input wire        ag_gate,
    input wire [19:0] gain_reg
);

  localparam [19:0] GAIN_MIN = 20'h04000;

  // Beats and gate delayed by two cycles, where no reset lies between them
  property p_latency;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $past(
        rst_n, 2
    ) |-> ag_valid == $past(
        ip_valid, 2
    ) && ag_gate == $past(
        ip_gate, 2
    );
  endproperty
  a_latency :
  assert property (p_latency)
  else $error("wp_agc_chk: ag beat or gate not two cycles behind ip");

  // Beats only inside the gate
  property p_beat_gated;
    @(posedge clk) disable iff (!rst_n) ag_valid |-> ag_gate;
  endproperty
  a_beat_gated :
  assert property (p_beat_gated)
  else $error("wp_agc_chk: beat outside the gate");

  // Gain stays in its clamp range
  property p_gain_range;
    @(posedge clk) disable iff (!rst_n) gain_reg >= GAIN_MIN;
  endproperty
  a_gain_range :
  assert property (p_gain_range)
  else $error("wp_agc_chk: gain below its lower limit");

endmodule

bind wp_agc wp_agc_chk u_wp_agc_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .ip_valid(ip_valid),
    .ip_gate (ip_gate),
    .ag_valid(ag_valid),
    .ag_gate (ag_gate),
    .gain_reg(gain_reg)
);
