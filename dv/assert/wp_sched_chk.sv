// Scheduler checker
`include "wp_defs.vh"

module wp_sched_chk #(
    parameter integer NS = 4,
    parameter integer QW = 4
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      dp_flush,
    input wire                      flush_reg,
    input wire                      gate_edge_reg,
    input wire                      sch_cmd_valid,
    input wire                      sch_cmd_done,
    input wire                      job_valid,
    input wire                      job_ready,
    input wire [    `WP_SLOT_W-1:0] job_slot,
    input wire                      job_first,
    input wire                      det_cancel,
    input wire                      det_cancel_done,
    input wire                      dec_start_valid,
    input wire                      dec_start_ready,
    input wire [   `WP_STORE_W-1:0] dec_store,
    input wire                      dec_done_valid,
    input wire                      rel_valid,
    input wire                      rel_ready,
    input wire                      rel_zero,
    input wire [   `WP_STORE_W-1:0] rel_store,
    input wire [   `WP_TUSER_W-1:0] rel_status,
    input wire                      rel_done,
    input wire                      fq_full,
    input wire [              QW:0] used,
    input wire                      entry_create,
    input wire                      cut_go,
    input wire [            NS-1:0] slot_free,
    input wire [            NS-1:0] sl_cut,
    input wire [          NS*4-1:0] sl_state,
    input wire [         NS*QW-1:0] sl_entry,
    input wire [            NS-1:0] sl_store_valid,
    input wire [NS*`WP_STORE_W-1:0] sl_store,
    input wire                      pend_valid_reg,
    input wire [            QW-1:0] pend_entry_reg,
    input wire [    `WP_STORES-1:0] store_busy_reg
);

  localparam [3:0] SL_FREE = 4'd0;
  localparam [3:0] SL_HELD = 4'd10;

  // Count sectors in and packets out
  reg [`WP_TU_SEQ_W-1:0] next_seq;
  integer in_flight;
  reg cancel_open;
  reg dec_open;
  reg rel_open;
  wire job_take = job_valid && job_ready;
  wire dec_take = dec_start_valid && dec_start_ready;
  wire rel_take = rel_valid && rel_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_seq    <= '0;
      in_flight   <= 0;
      cancel_open <= 1'b0;
      dec_open    <= 1'b0;
      rel_open    <= 1'b0;
    end else begin
      if (rel_take) next_seq <= next_seq + 1'b1;
      in_flight <= in_flight + (gate_edge_reg ? 1 : 0) - (rel_take ? 1 : 0);
      if (flush_reg) cancel_open <= 1'b0;
      else if (det_cancel) cancel_open <= 1'b1;
      else if (det_cancel_done) cancel_open <= 1'b0;
      if (flush_reg) dec_open <= 1'b0;
      else if (dec_take) dec_open <= 1'b1;
      else if (dec_done_valid) dec_open <= 1'b0;
      if (rel_take) rel_open <= 1'b1;
      else if (rel_done) rel_open <= 1'b0;
    end
  end

  // Packets leave in read-gate order, once each
  a_seq_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_take |-> rel_status[`WP_TU_SEQ_LSB+:`WP_TU_SEQ_W] == next_seq);
  a_no_extra_packet :
  assert property (@(posedge clk) disable iff (!rst_n) rel_take |-> in_flight > 0);
  a_in_flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight >= 0 && in_flight <= 16 * 65535);

  // The order queue and the front-end list never overflow
  a_fq_room :
  assert property (@(posedge clk) disable iff (!rst_n) gate_edge_reg |-> !fq_full);
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) entry_create |-> used < 16);

  // A slot belongs to one sector at a time
  genvar s, t;
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_slot_a
      for (t = s + 1; t < NS; t = t + 1) begin : g_slot_b
        a_slot_owner :
        assert property (@(posedge clk) disable iff (!rst_n)
      sl_state[s*4+:4] != SL_FREE && sl_state[t*4+:4] != SL_FREE |->
            sl_entry[s*QW+:QW] != sl_entry[t*QW+:QW]);
        a_store_owner :
        assert property (@(posedge clk) disable iff (!rst_n)
      sl_state[s*4+:4] != SL_FREE && sl_state[t*4+:4] != SL_FREE &&
            sl_store_valid[s] && sl_store_valid[t] |-> sl_store[s*3+:3] != sl_store[t*3+:3]);
      end
      a_pend_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
      pend_valid_reg && sl_state[s*4+:4] != SL_FREE |->
          sl_entry[s*QW+:QW] != pend_entry_reg);
      a_store_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
      sl_state[s*4+:4] != SL_FREE && sl_store_valid[s] |->
          store_busy_reg[sl_store[s*3+:3]]);
      a_held_not_cut :
      assert property (@(posedge clk) disable iff (!rst_n)
      sl_cut[s] |-> sl_state[s*4+:4] != SL_HELD && sl_state[s*4+:4] != SL_FREE);
    end
  endgenerate

  // A decode gets a store that is taken for it
  a_dec_store :
  assert property (@(posedge clk) disable iff (!rst_n) dec_take |-> store_busy_reg[dec_store]);
  a_rel_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_take && !rel_zero |-> store_busy_reg[rel_store]);

  // The cut only acts when no slot is free
  a_cut_pressure :
  assert property (@(posedge clk) disable iff (!rst_n) cut_go |-> slot_free == '0);

  // One request at a time to the decoder, the release and the cancel port
  a_one_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) det_cancel |-> !cancel_open);
  a_one_decode :
  assert property (@(posedge clk) disable iff (!rst_n) dec_start_valid |-> !dec_open);
  a_one_release :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> !rel_open);

  // Offers hold until taken, except across a flush
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n || dp_flush || flush_reg)
      job_valid && !job_ready |=> job_valid && $stable(
      job_slot
  ) && $stable(
      job_first
  ));
  a_dec_hold :
  assert property (@(posedge clk) disable iff (!rst_n || dp_flush || flush_reg)
      dec_start_valid && !dec_start_ready |=> dec_start_valid && $stable(
      dec_store
  ));
  a_rel_hold :
  assert property (@(posedge clk) disable iff (!rst_n || dp_flush || flush_reg)
      rel_valid && !rel_ready |=> rel_valid && $stable(
      rel_status
  ) && $stable(
      rel_zero
  ));
  a_no_offer_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_flush || flush_reg |-> !job_valid && !dec_start_valid && !rel_valid);

  // Every command gets one answer
  a_cmd_answer :
  assert property (@(posedge clk) disable iff (!rst_n) sch_cmd_valid |-> ##2 sch_cmd_done);
  a_cmd_cause :
  assert property (@(posedge clk) disable iff (!rst_n) sch_cmd_done |-> $past(sch_cmd_valid, 2));

endmodule

bind wp_sched wp_sched_chk u_wp_sched_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .dp_flush       (dp_flush),
    .flush_reg      (flush_reg),
    .gate_edge_reg  (gate_edge_reg),
    .sch_cmd_valid  (sch_cmd_valid),
    .sch_cmd_done   (sch_cmd_done),
    .job_valid      (job_valid),
    .job_ready      (job_ready),
    .job_slot       (job_slot),
    .job_first      (job_first),
    .det_cancel     (det_cancel),
    .det_cancel_done(det_cancel_done),
    .dec_start_valid(dec_start_valid),
    .dec_start_ready(dec_start_ready),
    .dec_store      (dec_store),
    .dec_done_valid (dec_done_valid),
    .rel_valid      (rel_valid),
    .rel_ready      (rel_ready),
    .rel_zero       (rel_zero),
    .rel_store      (rel_store),
    .rel_status     (rel_status),
    .rel_done       (rel_done),
    .fq_full        (fq_full),
    .used           (used),
    .entry_create   (entry_create),
    .cut_go         (cut_go),
    .slot_free      (slot_free),
    .sl_cut         (sl_cut),
    .sl_state       (sl_state),
    .sl_entry       (sl_entry),
    .sl_store_valid (sl_store_valid),
    .sl_store       (sl_store),
    .pend_valid_reg (pend_valid_reg),
    .pend_entry_reg (pend_entry_reg),
    .store_busy_reg (store_busy_reg)
);
