// Timing loop checker
module wp_timing_loop_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        eq_gate,
    input wire        ip_zps_valid,
    input wire [23:0] tl_adj,
    input wire        tl_lock
);

  // No correction without lock
  property p_adj_unlocked;
    @(posedge clk) disable iff (!rst_n) !tl_lock |-> tl_adj == 24'd0;
  endproperty
  a_adj_unlocked :
  assert property (p_adj_unlocked)
  else $error("wp_timing_loop_chk: correction while not locked");

  // Lock follows a zero-phase start inside the gate
  property p_lock_cause;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $rose(
        tl_lock
    ) |-> $past(
        ip_zps_valid
    ) && $past(
        eq_gate
    );
  endproperty
  a_lock_cause :
  assert property (p_lock_cause)
  else $error("wp_timing_loop_chk: lock without a zero-phase start in the gate");

  // Lock ends with the gate
  property p_lock_gate;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $fell(
        eq_gate
    ) |-> ##1 !tl_lock;
  endproperty
  a_lock_gate :
  assert property (p_lock_gate)
  else $error("wp_timing_loop_chk: lock held past the gate");

endmodule

bind wp_timing_loop wp_timing_loop_chk u_wp_timing_loop_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .eq_gate     (eq_gate),
    .ip_zps_valid(ip_zps_valid),
    .tl_adj      (tl_adj),
    .tl_lock     (tl_lock)
);
