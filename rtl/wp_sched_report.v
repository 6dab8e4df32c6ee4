// Scheduler status, events and packet report
`include "wp_defs.vh"

module wp_sched_report #(
    parameter integer NS = `WP_SLOTS,
    parameter integer NST = `WP_STORES,
    parameter integer FMT_W = `WP_B_TUNE_LSB
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      flush,
    input  wire                      cmd,
    input  wire                      cmd_ok,
    input  wire                      cmd_applied,
    input  wire                      head_held,
    input  wire [  `WP_TU_SEQ_W-1:0] head_seq,
    input  wire                      busy,
    input  wire [            NS-1:0] slot_used,
    input  wire [      NS*FMT_W-1:0] slot_fmt,
    input  wire [           NST-1:0] store_used,
    input  wire [     NST*FMT_W-1:0] store_fmt,
    input  wire                      pend_used,
    input  wire [         FMT_W-1:0] pend_fmt,
    input  wire                      park,
    input  wire [         FMT_W-1:0] park_fmt,
    input  wire                      packet_take,
    input  wire [ `WP_TU_GLOB_W-1:0] packet_glob,
    input  wire [  `WP_TU_LOC_W-1:0] packet_loc,
    input  wire                      packet_bad,
    input  wire                      packet_cut,
    input  wire                      packet_overrun,
    input  wire [`WP_TU_UNSAT_W-1:0] packet_unsat,
    input  wire                      packet_done,
    input  wire                      packet_fail,
    input  wire                      overrun,
    input  wire                      nosync,
    output wire                      sch_cmd_done,
    output wire                      sch_cmd_ok,
    output wire                      sch_held,
    output wire [  `WP_TU_SEQ_W-1:0] sch_held_seq,
    output wire                      sch_busy,
    output wire [               5:0] bank_use,
    output wire [     `WP_IRQ_W-1:0] sch_events,
    output wire                      met_sec_valid,
    output wire [ `WP_TU_GLOB_W-1:0] met_sec_glob,
    output wire [  `WP_TU_LOC_W-1:0] met_sec_loc,
    output wire                      met_sec_fail,
    output wire                      met_sec_cut,
    output wire                      met_sec_overrun,
    output wire [`WP_TU_UNSAT_W-1:0] met_sec_unsat
);

  localparam integer SEQ_W = `WP_TU_SEQ_W;
  localparam integer GW = `WP_TU_GLOB_W;
  localparam integer LW = `WP_TU_LOC_W;

  integer                      s;
  integer                      t;

  // Report each packet to the metrics
  reg                          met_valid_reg;
  reg     [            GW-1:0] met_glob_reg;
  reg     [            LW-1:0] met_loc_reg;
  reg                          met_fail_reg;
  reg                          met_cut_reg;
  reg                          met_overrun_reg;
  reg     [`WP_TU_UNSAT_W-1:0] met_unsat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      met_valid_reg <= 1'b0;
    end else begin
      met_valid_reg <= packet_take;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      met_glob_reg    <= {GW{1'b0}};
      met_loc_reg     <= {LW{1'b0}};
      met_fail_reg    <= 1'b0;
      met_cut_reg     <= 1'b0;
      met_overrun_reg <= 1'b0;
      met_unsat_reg   <= {`WP_TU_UNSAT_W{1'b0}};
    end else if (packet_take) begin
      met_glob_reg <= packet_glob;
      met_loc_reg <= packet_loc;
      met_fail_reg <= packet_bad;
      met_cut_reg <= packet_cut;
      met_overrun_reg <= packet_overrun;
      met_unsat_reg <= packet_unsat;
    end
  end

  assign met_sec_valid = met_valid_reg;
  assign met_sec_glob = met_glob_reg;
  assign met_sec_loc = met_loc_reg;
  assign met_sec_fail = met_fail_reg;
  assign met_sec_cut = met_cut_reg;
  assign met_sec_overrun = met_overrun_reg;
  assign met_sec_unsat = met_unsat_reg;

  // Answer firmware commands
  reg             cmd_done_reg;
  reg             cmd_ok_reg;
  reg             held_reg;
  reg [SEQ_W-1:0] held_seq_reg;
  reg             busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_done_reg <= 1'b0;
      cmd_ok_reg   <= 1'b0;
      held_reg     <= 1'b0;
      held_seq_reg <= {SEQ_W{1'b0}};
      busy_reg     <= 1'b0;
    end else begin
      cmd_done_reg <= cmd;
      cmd_ok_reg   <= cmd && cmd_ok;
      held_reg     <= head_held && !flush && !cmd_applied;
      held_seq_reg <= head_held ? head_seq : {SEQ_W{1'b0}};
      busy_reg     <= busy;
    end
  end

  assign sch_cmd_done = cmd_done_reg;
  assign sch_cmd_ok   = cmd_ok_reg;
  assign sch_held     = held_reg;
  assign sch_held_seq = held_seq_reg;
  assign sch_busy     = busy_reg;

  // Mark the table banks in use
  reg [5:0] bank_use_reg;
  reg [5:0] bank_use_next;

  // Only the bank fields of the format record are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [5:0] banks_of;
    input [FMT_W-1:0] fmt;
    begin
      banks_of = 6'd0;
      banks_of[{2'd0, fmt[`WP_B_EBANK_BIT]}] = 1'b1;
      if (fmt[`WP_B_BC_EN_BIT]) banks_of[{2'd1, fmt[`WP_B_BC_BANK_BIT]}] = 1'b1;
      if (fmt[`WP_B_BT_EN_BIT]) banks_of[{2'd2, fmt[`WP_B_BT_BANK_BIT]}] = 1'b1;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    bank_use_next = 6'd0;
    for (s = 0; s < NS; s = s + 1) begin
      if (slot_used[s]) bank_use_next = bank_use_next | banks_of(slot_fmt[s*FMT_W+:FMT_W]);
    end
    for (t = 0; t < NST; t = t + 1) begin
      if (store_used[t]) bank_use_next = bank_use_next | banks_of(store_fmt[t*FMT_W+:FMT_W]);
    end
    if (pend_used) bank_use_next = bank_use_next | banks_of(pend_fmt);

    // Mark a sector's banks from the cycle in which it starts to wait. A wgate
    // edge after its rgate edge can already have made another set active.
    if (park) bank_use_next = bank_use_next | banks_of(park_fmt);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_use_reg <= 6'd0;
    end else begin
      bank_use_reg <= bank_use_next;
    end
  end

  assign bank_use = bank_use_reg;

  // Raise interrupt causes
  reg [`WP_IRQ_W-1:0] events_reg;
  reg                 held_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      events_reg    <= {`WP_IRQ_W{1'b0}};
      held_seen_reg <= 1'b0;
    end else begin
      held_seen_reg               <= held_reg;
      events_reg                  <= {`WP_IRQ_W{1'b0}};
      events_reg[`WP_IRQ_DONE]    <= packet_done;
      events_reg[`WP_IRQ_FAIL]    <= packet_done && packet_fail;
      events_reg[`WP_IRQ_HOLD]    <= held_reg && !held_seen_reg;
      events_reg[`WP_IRQ_OVERRUN] <= overrun;
      events_reg[`WP_IRQ_NOSYNC]  <= nosync;
      events_reg[`WP_IRQ_FLUSH]   <= flush;
    end
  end

  assign sch_events = events_reg;

endmodule
