// Slot picks for the scheduler
`include "wp_defs.vh"

module wp_sched_pick #(
    parameter integer QW = 4,
    parameter integer NS = `WP_SLOTS
) (
    input  wire [            NS*4-1:0] sl_state,
    input  wire [           NS*QW-1:0] sl_entry,
    input  wire [              NS-1:0] sl_store_valid,
    input  wire [              NS-1:0] sl_cuttable,
    input  wire [              QW-1:0] head,
    input  wire [     `WP_STORE_W-1:0] free_stores,
    output reg  [              NS-1:0] slot_free,
    output reg  [              NS-1:0] slot_busy,
    output reg  [              NS-1:0] slot_filling,
    output wire [       `WP_SLOT_W:0] free_pick,
    output wire [       `WP_SLOT_W:0] held_pick,
    output wire [       `WP_SLOT_W:0] cut_pick,
    output wire [       `WP_SLOT_W:0] job_pick,
    output wire [       `WP_SLOT_W:0] cancel_pick,
    output wire [       `WP_SLOT_W:0] dec_pick,
    output wire [       `WP_SLOT_W:0] oldest_busy
);

  localparam integer SW = `WP_SLOT_W;
  localparam integer STW = `WP_STORE_W;

  localparam [3:0] SL_FREE = 4'd0;
  localparam [3:0] SL_FILL = 4'd1;
  localparam [3:0] SL_WAIT_JOB = 4'd2;
  localparam [3:0] SL_DETECT = 4'd4;
  localparam [3:0] SL_WAIT_DEC = 4'd5;
  localparam [3:0] SL_CANCEL_REQ = 4'd8;
  localparam [3:0] SL_HELD = 4'd10;

  integer s;
  integer t;

  // Slot status
  reg [   NS-1:0] slot_needs_store;
  reg [NS*QW-1:0] slot_age;
  reg [   QW-1:0] age_a;
  reg [   QW-1:0] age_b;

  always @(*) begin
    for (s = 0; s < NS; s = s + 1) begin
      slot_free[s] = sl_state[s*4+:4] == SL_FREE;
      slot_busy[s] = !slot_free[s] && sl_state[s*4+:4] != SL_HELD;
      slot_filling[s] = sl_state[s*4+:4] >= SL_FILL && sl_state[s*4+:4] <= SL_DETECT;
      slot_needs_store[s] = slot_busy[s] && !sl_store_valid[s];
      slot_age[s*QW+:QW] = sl_entry[s*QW+:QW] - head;
    end
  end

  // Pick the oldest slot of a set
  function automatic [SW:0] oldest;
    input [NS-1:0] mask;
    input [NS*QW-1:0] ages;
    integer k;
    reg found;
    reg [QW-1:0] best;
    reg [SW-1:0] pick;
    begin
      found = 1'b0;
      best  = {QW{1'b0}};
      pick  = {SW{1'b0}};
      for (k = 0; k < NS; k = k + 1) begin
        if (mask[k] && (!found || ages[k*QW+:QW] < best)) begin
          found = 1'b1;
          best  = ages[k*QW+:QW];
          pick  = k[SW-1:0];
        end
      end
      oldest = {found, pick};
    end
  endfunction

  // Pick the lowest set bit
  function automatic [SW:0] lowest_slot;
    input [NS-1:0] mask;
    integer k;
    begin
      lowest_slot = {1'b0, {SW{1'b0}}};
      for (k = NS - 1; k >= 0; k = k - 1) begin
        if (mask[k]) lowest_slot = {1'b1, k[SW-1:0]};
      end
    end
  endfunction

  // Mark the slots of each request
  reg [NS-1:0] held_mask;
  reg [NS-1:0] wait_job_mask;
  reg [NS-1:0] cancel_mask;
  reg [NS-1:0] wait_dec_mask;
  reg [NS-1:0] dec_ok_mask;
  reg [ STW:0] older_needers;

  always @(*) begin
    for (s = 0; s < NS; s = s + 1) begin
      wait_job_mask[s] = sl_state[s*4+:4] == SL_WAIT_JOB;
      cancel_mask[s]   = sl_state[s*4+:4] == SL_CANCEL_REQ;
      wait_dec_mask[s] = sl_state[s*4+:4] == SL_WAIT_DEC;
      held_mask[s]     = sl_state[s*4+:4] == SL_HELD && sl_entry[s*QW+:QW] == head;

      // Keep a store for every older sector that still needs one
      older_needers    = {(STW + 1) {1'b0}};
      for (t = 0; t < NS; t = t + 1) begin
        age_a = slot_age[t*QW+:QW];
        age_b = slot_age[s*QW+:QW];
        if (t != s && slot_needs_store[t] && age_a < age_b) begin
          older_needers = older_needers + 1'b1;
        end
      end
      dec_ok_mask[s] = wait_dec_mask[s] &&
          (sl_store_valid[s] || {1'b0, free_stores} > older_needers);
    end
  end

  assign free_pick   = lowest_slot(slot_free);
  assign held_pick   = lowest_slot(held_mask);
  assign cut_pick    = oldest(sl_cuttable, slot_age);
  assign job_pick    = oldest(wait_job_mask, slot_age);
  assign cancel_pick = lowest_slot(cancel_mask);
  assign dec_pick    = oldest(dec_ok_mask, slot_age);
  assign oldest_busy = oldest(slot_busy, slot_age);

endmodule
