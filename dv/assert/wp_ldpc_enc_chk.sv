// LDPC encoder checker
`include "wp_defs.vh"

module wp_ldpc_enc_chk (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 enc_start,
    input logic                 enc_abort,
    input logic                 enc_busy,
    input logic                 enc_done,
    input logic                 buf_en,
    input logic                 buf_we,
    input logic [`WP_BLK_W-1:0] buf_addr,
    input logic [ `WP_NB_W-1:0] nsys_reg,
    input logic [ `WP_MB_W-1:0] mb_reg,
    input logic                 sum_write,
    input logic                 sum_read,
    input logic                 pattern_write
);

  localparam int BUSY_LIMIT = 2000;

  // Start only when idle, done is one cycle
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) enc_start && !enc_abort |-> !enc_busy);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) enc_done |=> !enc_done);

  // Writes go to parity columns only, reads stay inside the code
  a_write_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_en && buf_we |-> buf_addr >= nsys_reg && buf_addr < nsys_reg + 7'(mb_reg));

  a_read_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_en && !buf_we |-> buf_addr < nsys_reg + 7'(mb_reg));

  // A layer sum is never written in a cycle with a block read
  a_port_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(sum_write && sum_read));

  // The chain reads the layer sums back, so they are written without the pattern
  a_sum_plain :
  assert property (@(posedge clk) disable iff (!rst_n) sum_write |-> !pattern_write);

  // A sector is encoded within a bounded time
  int busy_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || !enc_busy) busy_cycles <= 0;
    else busy_cycles <= busy_cycles + 1;
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles < BUSY_LIMIT);

endmodule

bind wp_ldpc_enc wp_ldpc_enc_chk u_wp_ldpc_enc_chk (.*);

bind wp_ldpc_enc wp_ldpc_mask_chk u_wp_ldpc_enc_mask_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .parity(pattern_write),
    .index (pattern_index),
    .mask  (pattern_mask)
);
