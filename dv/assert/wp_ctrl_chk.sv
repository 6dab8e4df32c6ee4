// Register block checker
`include "wp_defs.vh"

module wp_ctrl_chk (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 s_apb_psel,
    input logic                 s_apb_penable,
    input logic                 s_apb_pwrite,
    input logic [         15:0] s_apb_paddr,
    input logic [         31:0] s_apb_pwdata,
    input logic [          3:0] s_apb_pstrb,
    input logic                 s_apb_pready,
    input logic                 s_apb_pslverr,
    input logic                 irq,
    input logic                 rgate,
    input logic [`WP_FECFG_W-1:0] fe_cfg,
    input logic [ `WP_BIND_W-1:0] zone_bind,
    input logic                 dp_flush,
    input logic                 sch_cmd_valid,
    input logic                 tbl_wr_valid,
    input logic [`WP_TSEL_W-1:0] tbl_wr_sel,
    input logic                 tbl_wr_bank,
    input logic [          5:0] bank_use,
    input logic [          5:0] bank_open,
    input logic [          5:0] active_uses,
    input logic [          5:0] armed_uses,
    input logic [ `WP_IRQ_W-1:0] irq_status_reg,
    input logic [ `WP_IRQ_W-1:0] irq_enable_reg,
    input logic                 cmd_wait_reg
);

  wire access = s_apb_psel && s_apb_penable;

  // In reset every access ends at once with an error
  a_reset_answer :
  assert property (@(posedge clk) !rst_n |-> s_apb_pready && s_apb_pslverr);

  // PREADY and PSLVERR only in the access phase
  a_idle_quiet :
  assert property (@(posedge clk) rst_n && !access |-> !s_apb_pready && !s_apb_pslverr);

  // Setup is followed by access
  a_setup_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  // Transfer holds through wait states
  a_wait_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !s_apb_pready |=> access && $stable(s_apb_paddr) && $stable(s_apb_pwrite) &&
      $stable(s_apb_pwdata) && $stable(s_apb_pstrb));

  // Only scheduler commands wait
  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) access && !cmd_wait_reg |-> s_apb_pready);

  // Pulses last one cycle
  a_cmd_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sch_cmd_valid |=> !sch_cmd_valid);

  a_cmd_waits :
  assert property (@(posedge clk) disable iff (!rst_n) sch_cmd_valid |-> cmd_wait_reg);

  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dp_flush |=> !dp_flush);

  // At most one open bank per table
  a_one_bank_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bank_open[0] && bank_open[1]) && !(bank_open[2] && bank_open[3]) &&
      !(bank_open[4] && bank_open[5]));

  // No zone and no sector in flight uses an open bank
  a_zone_bank_closed :
  assert property (@(posedge clk) disable iff (!rst_n) ((active_uses | armed_uses) & bank_open) == 0);

  a_sector_bank_closed :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_use & bank_open) == 0);

  // Table writes reach only an open bank
  a_write_open_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_wr_valid |-> tbl_wr_sel != 2'd3 && bank_open[{tbl_wr_sel, tbl_wr_bank}]);

  // Interrupt follows status and enable by one cycle
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> irq == |($past(irq_status_reg) & $past(irq_enable_reg)));

  a_irq_reset :
  assert property (@(posedge clk) !rst_n |-> !irq);

  // Interrupt low in the first cycle after reset. a_irq cannot cover this cycle, because the
  // sampled status and enable of the last reset cycle are still those from before the reset.
  a_irq_after_reset :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !irq);

  // Read gate edges, with the gate low during reset
  logic rgate_prev;

  always_ff @(posedge clk) rgate_prev <= rst_n && rgate;

  wire rgate_edge = rst_n && rgate && !rgate_prev;

  // Front-end settings change only in the cycle after an rgate edge
  a_fe_cfg_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && fe_cfg != $past(fe_cfg) |-> $past(rgate_edge));

  // They come from the set that the same edge binds for the back end
  a_fe_cfg_bind :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rgate_edge) |->
      fe_cfg[`WP_F_TARGET_LSB+:`WP_TARGET_W] == $past(zone_bind[`WP_B_TARGET_LSB+:`WP_TARGET_W]) &&
      fe_cfg[`WP_F_NB_LSB+:`WP_NB_W] == $past(zone_bind[`WP_B_NB_LSB+:`WP_NB_W]));

endmodule

bind wp_ctrl wp_ctrl_chk u_wp_ctrl_chk (.*);
