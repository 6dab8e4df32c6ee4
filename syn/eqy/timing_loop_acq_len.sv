// Timing loop acquisition length reset miter
`include "wp_defs.vh"

module timing_loop_acq_len (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`WP_FECFG_W-1:0] fe_cfg,
    input wire                   eq_valid,
    input wire [ `WP_BEAT_W-1:0] eq_data,
    input wire [ `WP_BEAT_W-1:0] eq_ideal,
    input wire [  `WP_LANES-1:0] eq_erase,
    input wire [  `WP_LANES-1:0] eq_dec,
    input wire                   eq_gate,
    input wire                   ip_zps_valid,
    input wire [           15:0] ip_zps_bit,
    input wire [  `WP_NCO_W-1:0] ip_zps_freq
);

  wire [`WP_NCO_W-1:0] gold_adj;
  wire                 gold_lock;
  wire [         15:0] gold_freq;
  wire [`WP_NCO_W-1:0] mutant_adj;
  wire                 mutant_lock;
  wire [         15:0] mutant_freq;

  wp_timing_loop gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .fe_cfg      (fe_cfg),
      .eq_valid    (eq_valid),
      .eq_data     (eq_data),
      .eq_ideal    (eq_ideal),
      .eq_erase    (eq_erase),
      .eq_dec      (eq_dec),
      .eq_gate     (eq_gate),
      .ip_zps_valid(ip_zps_valid),
      .ip_zps_bit  (ip_zps_bit),
      .ip_zps_freq (ip_zps_freq),
      .tl_adj      (gold_adj),
      .tl_lock     (gold_lock),
      .tl_freq     (gold_freq)
  );

  wp_timing_loop_mutant mutant (
      .clk         (clk),
      .rst_n       (rst_n),
      .fe_cfg      (fe_cfg),
      .eq_valid    (eq_valid),
      .eq_data     (eq_data),
      .eq_ideal    (eq_ideal),
      .eq_erase    (eq_erase),
      .eq_dec      (eq_dec),
      .eq_gate     (eq_gate),
      .ip_zps_valid(ip_zps_valid),
      .ip_zps_bit  (ip_zps_bit),
      .ip_zps_freq (ip_zps_freq),
      .tl_adj      (mutant_adj),
      .tl_lock     (mutant_lock),
      .tl_freq     (mutant_freq)
  );

  // Start both copies in reset
  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;
  always @(*) if (first_reg) assume (!rst_n);

  // Count cycles since the first gate rising edge after reset, the level before reset
  // counting as low, up to past the depth of the gain pipeline
  reg       gate_prev_reg;
  reg [2:0] since_rise_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      gate_prev_reg  <= 1'b0;
      since_rise_reg <= 3'd0;
    end else begin
      gate_prev_reg <= eq_gate;
      if (since_rise_reg != 3'd0 && since_rise_reg != 3'd7) since_rise_reg <= since_rise_reg + 3'd1;
      else if (eq_gate && !gate_prev_reg) since_rise_reg <= 3'd1;
    end
  end

  // Both copies power up in the same state, and registers without a reset keep it
  always @(*) begin
    if (first_reg) begin
      assume (gold.freq_out_reg == mutant.freq_out_reg);
      assume (gold.adj_reg == mutant.adj_reg);
      assume (gold.prop_reg == mutant.prop_reg);
      assume (gold.freq_reg == mutant.freq_reg);
      assume (gold.start_pos_reg == mutant.start_pos_reg);
      assume (gold.lock_reg == mutant.lock_reg);
      assume (gold.held_reg == mutant.held_reg);
      assume (gold.active_reg == mutant.active_reg);
      assume (gold.int_step_reg == mutant.int_step_reg);
      assume (gold.prop_step_reg == mutant.prop_step_reg);
      assume (gold.ki_reg == mutant.ki_reg);
      assume (gold.kp_reg == mutant.kp_reg);
      assume (gold.err_reg == mutant.err_reg);
      assume (gold.pair_high_reg == mutant.pair_high_reg);
      assume (gold.pair_low_reg == mutant.pair_low_reg);
      assume (gold.late_reg == mutant.late_reg);
      assume (gold.early_reg == mutant.early_reg);
      assume (gold.last_erase_reg == mutant.last_erase_reg);
      assume (gold.last_ideal_reg == mutant.last_ideal_reg);
      assume (gold.last_data_reg == mutant.last_data_reg);
      assume (gold.pos_reg == mutant.pos_reg);
      assume (gold.ki_trk_reg == mutant.ki_trk_reg);
      assume (gold.kp_trk_reg == mutant.kp_trk_reg);
      assume (gold.ki_acq_reg == mutant.ki_acq_reg);
      assume (gold.kp_acq_reg == mutant.kp_acq_reg);
      assume (gold.gate_prev_reg == mutant.gate_prev_reg);
      assume (gold.acq_len_reg == mutant.acq_len_reg);
      assume (gold.kp_stage_reg[0] == mutant.kp_stage_reg[0]);
      assume (gold.ki_stage_reg[0] == mutant.ki_stage_reg[0]);
      assume (gold.kp_stage_reg[1] == mutant.kp_stage_reg[1]);
      assume (gold.ki_stage_reg[1] == mutant.ki_stage_reg[1]);
    end
  end

  // Outputs and every other register agree, the acquisition length once an edge has loaded it
  always @(*) begin
    if (!first_reg) begin
      assert (gold_adj == mutant_adj);
      assert (gold_lock == mutant_lock);
      assert (gold_freq == mutant_freq);
      assert (since_rise_reg < 3'd1 || gold.acq_len_reg == mutant.acq_len_reg);
      assert (since_rise_reg < 3'd1 || gold.kp_stage_reg[0] == mutant.kp_stage_reg[0]);
      assert (since_rise_reg < 3'd1 || gold.ki_stage_reg[0] == mutant.ki_stage_reg[0]);
      assert (since_rise_reg < 3'd2 || gold.kp_stage_reg[1] == mutant.kp_stage_reg[1]);
      assert (since_rise_reg < 3'd2 || gold.ki_stage_reg[1] == mutant.ki_stage_reg[1]);
      assert (gold.gate_prev_reg == gate_prev_reg);
      assert (gold.freq_out_reg == mutant.freq_out_reg);
      assert (gold.adj_reg == mutant.adj_reg);
      assert (gold.prop_reg == mutant.prop_reg);
      assert (gold.freq_reg == mutant.freq_reg);
      assert (gold.start_pos_reg == mutant.start_pos_reg);
      assert (gold.lock_reg == mutant.lock_reg);
      assert (gold.held_reg == mutant.held_reg);
      assert (gold.u_quiet.hist_reg == mutant.u_quiet.hist_reg);
      assert (gold.active_reg == mutant.active_reg);
      assert (since_rise_reg < 3'd4 || gold.int_step_reg == mutant.int_step_reg);
      assert (since_rise_reg < 3'd4 || gold.prop_step_reg == mutant.prop_step_reg);
      assert (since_rise_reg != 3'd0 || !gate_prev_reg);
      assert (since_rise_reg != 3'd0 || !gold.lock_reg);
      assert (since_rise_reg != 3'd0 || !gold.active_reg);
      assert (since_rise_reg == 3'd0 || since_rise_reg == 3'd7 || gold.pos_reg <= 4 * since_rise_reg);
      assert (since_rise_reg < 3'd3 || gold.ki_reg == mutant.ki_reg);
      assert (since_rise_reg < 3'd3 || gold.kp_reg == mutant.kp_reg);
      assert (gold.err_reg == mutant.err_reg);
      assert (gold.pair_high_reg == mutant.pair_high_reg);
      assert (gold.pair_low_reg == mutant.pair_low_reg);
      assert (gold.late_reg == mutant.late_reg);
      assert (gold.early_reg == mutant.early_reg);
      assert (gold.last_erase_reg == mutant.last_erase_reg);
      assert (gold.last_ideal_reg == mutant.last_ideal_reg);
      assert (gold.last_data_reg == mutant.last_data_reg);
      assert (gold.pos_reg == mutant.pos_reg);
      assert (gold.ki_trk_reg == mutant.ki_trk_reg);
      assert (gold.kp_trk_reg == mutant.kp_trk_reg);
      assert (gold.ki_acq_reg == mutant.ki_acq_reg);
      assert (gold.kp_acq_reg == mutant.kp_acq_reg);
      assert (gold.gate_prev_reg == mutant.gate_prev_reg);
    end
  end

endmodule
