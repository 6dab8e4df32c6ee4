// Write output checker
`include "wp_defs.vh"

module wp_wout_chk (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          wgate,
    input logic                          wphy_pull,
    input logic                          wphy_valid,
    input logic [      `WP_GROUP_W-1:0] wphy_nrz,
    input logic [`WP_GROUP_PCOMP_W-1:0] wphy_precomp,
    input logic                          push,
    input logic                          pop,
    input logic                          pop_data,
    input logic [                   5:0] count_reg,
    input logic [                   1:0] state_reg,
    input logic                          early_now,
    input logic                          underrun_now,
    input logic                          drop_now,
    input logic                          done_now
);

  localparam int DEPTH = 32;
  localparam logic [1:0] ST_WAIT = 2'd2;

  // No transfer during reset
  a_valid_reset :
  assert property (@(posedge clk) !rst_n |-> !wphy_valid);

  a_data_reset :
  assert property (@(posedge clk) !rst_n |-> wphy_nrz == '0 && wphy_precomp == '0);

  // A gate high in the first cycle after reset is an edge with no sector ready
  logic reset_seen;

  always_ff @(posedge clk) reset_seen <= !rst_n;

  a_gate_after_reset :
  assert property (@(posedge clk) reset_seen && rst_n && wgate |-> early_now);

  // FIFO bounds
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= DEPTH);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && count_reg == DEPTH |-> pop);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_reg != 0);

  // A group leaves only inside the gate with valid and pull high
  a_pop_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) pop_data |-> wgate && wphy_pull && wphy_valid);

  // Idle outputs are zero
  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !wphy_valid |-> wphy_nrz == '0 && wphy_precomp == '0);

  // After the last group or a fault the port stays quiet until the gate falls
  a_wait_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg == ST_WAIT |-> !wphy_valid);

  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) done_now && wgate |=> !wphy_valid || !wgate);

  // One fault per cycle at most
  a_one_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({early_now, underrun_now, drop_now}));

  // Valid holds inside the gate until the sector ends or a fault
  a_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wgate && wphy_valid && !wphy_pull |=> wphy_valid || !wgate || state_reg == ST_WAIT);

endmodule

bind wp_wout_phy wp_wout_chk u_wp_wout_chk (.*);
