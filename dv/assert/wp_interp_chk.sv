// Interpolator checker
module wp_interp_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        cnd_gate,
    input wire [ 3:0] lane_valid_reg,
    input wire [22:0] step_reg_nco,
    input wire        ip_valid,
    input wire        ip_gate,
    input wire        ip_zps_valid
);

  localparam GATE_LOW_MIN = 32;
  localparam EDGE_SPACING_MIN = 64;
  localparam [22:0] STEP_MIN = 23'd2097152;

  // Gate low time between sectors. Reset clears the gate, so a fall in the first
  // cycle after reset is not a gate that the formatter dropped.
  property p_gate_low;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $fell(
        cnd_gate
    ) |-> !cnd_gate [* GATE_LOW_MIN];
  endproperty
  a_gate_low :
  assert property (p_gate_low)
  else $error("wp_interp_chk: read gate low for fewer than %0d cycles", GATE_LOW_MIN);

  // Spacing of the gate rising edges
  property p_edge_spacing;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $rose(
        cnd_gate
    ) |=> !$rose(
        cnd_gate
    ) [* EDGE_SPACING_MIN - 1];
  endproperty
  a_edge_spacing :
  assert property (p_edge_spacing)
  else $error("wp_interp_chk: read gate edges closer than %0d cycles", EDGE_SPACING_MIN);

  // Instants fill the lanes from lane 0
  property p_lanes_packed;
    @(posedge clk) disable iff (!rst_n)
    lane_valid_reg == 4'b0000 || lane_valid_reg == 4'b0001 || lane_valid_reg == 4'b0011
        || lane_valid_reg == 4'b0111 || lane_valid_reg == 4'b1111;
  endproperty
  a_lanes_packed :
  assert property (p_lanes_packed)
  else $error("wp_interp_chk: lane instants not packed from lane 0");

  // Step stays at least one sample
  property p_step_min;
    @(posedge clk) disable iff (!rst_n) step_reg_nco >= STEP_MIN;
  endproperty
  a_step_min :
  assert property (p_step_min)
  else $error("wp_interp_chk: step below one sample");

  // Beats only inside the gate
  property p_beat_gated;
    @(posedge clk) disable iff (!rst_n) ip_valid |-> ip_gate;
  endproperty
  a_beat_gated :
  assert property (p_beat_gated)
  else $error("wp_interp_chk: beat outside the gate");

  // One zero-phase start pulse at a time
  property p_zps_pulse;
    @(posedge clk) disable iff (!rst_n) ip_zps_valid |=> !ip_zps_valid;
  endproperty
  a_zps_pulse :
  assert property (p_zps_pulse)
  else $error("wp_interp_chk: zero-phase start pulse longer than one cycle");

endmodule

bind wp_interp wp_interp_chk u_wp_interp_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cnd_gate      (cnd_gate),
    .lane_valid_reg(u_main.lane_valid_reg),
    .step_reg_nco  (step_reg_nco),
    .ip_valid      (ip_valid),
    .ip_gate       (ip_gate),
    .ip_zps_valid  (ip_zps_valid)
);
