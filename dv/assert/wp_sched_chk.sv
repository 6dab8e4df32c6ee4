// Scheduler checker
`include "wp_defs.vh"

`ifndef WP_SCHED_CHK_HEAD_WAIT
`define WP_SCHED_CHK_HEAD_WAIT 0
`endif

module wp_sched_chk #(
    parameter integer NS = 4,
    parameter integer QW = 4,
    parameter integer NST = 6,
    parameter integer FQ_W = 3,
    parameter integer RUN_W = 16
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
    input wire [           NST-1:0] store_busy_reg,
    input wire                      rgate,
    input wire                      size4k,
    input wire                      rel_size4k,
    input wire                      fe_beat_valid,
    input wire                      fe_done_valid,
    input wire                      fe_wr_en,
    input wire [    `WP_SLOT_W-1:0] fe_wr_slot,
    input wire [            QW-1:0] fe_entry,
    input wire                      job_done_valid,
    input wire [    `WP_SLOT_W-1:0] job_done_slot,
    input wire [    `WP_SLOT_W-1:0] det_cancel_slot,
    input wire [    `WP_SLOT_W-1:0] dec_slot,
    input wire                      run_merge,
    input wire [            QW-1:0] head,
    input wire [            QW-1:0] tail,
    input wire [            NS-1:0] fin_valid,
    input wire [         NS*QW-1:0] fin_entry,
    input wire [            NS-1:0] fin_store_valid,
    input wire [NS*`WP_STORE_W-1:0] fin_store,
    input wire [            NS-1:0] fin_hold,
    input wire [            NS-1:0] fin_cut,
    input wire                      rel_busy_reg,
    input wire                      rel_busy_store_valid_reg,
    input wire [   `WP_STORE_W-1:0] rel_busy_store_reg,
    input wire [       (1<<QW)-1:0] e_run,
    input wire [         RUN_W-1:0] e_count                 [(1<<QW)],
    input wire [         RUN_W-1:0] e_ended                 [(1<<QW)],
    input wire [  `WP_TU_SEQ_W-1:0] e_seq                   [(1<<QW)],
    input wire [       (1<<QW)-1:0] e_size,
    input wire [       (1<<QW)-1:0] e_fe_seen,
    input wire [       (1<<QW)-1:0] e_done,
    input wire [       (1<<QW)-1:0] e_hold,
    input wire [       (1<<QW)-1:0] e_store_valid,
    input wire [   `WP_STORE_W-1:0] e_store                 [(1<<QW)],
    input wire [  `WP_TU_SEQ_W-1:0] seq_reg,
    input wire [            FQ_W:0] fq_head_reg,
    input wire [            FQ_W:0] fq_tail_reg,
    input wire [     (1<<FQ_W)-1:0] fq_ignore,
    input wire [     (1<<FQ_W)-1:0] fq_run,
    input wire [            QW-1:0] fq_entry                [(1<<FQ_W)],
    input wire                      fq_done_reg,
    input wire [   `WP_FE_ST_W-1:0] fq_status_reg,
    input wire                      head_ready,
    input wire                      fe_sector,
    input wire                      beat_valid_reg,
    input wire                      beat_en_reg,
    input wire [    `WP_SLOT_W-1:0] beat_slot_reg,
    input wire                      dec_valid_reg,
    input wire [    `WP_SLOT_W-1:0] dec_slot_reg,
    input wire                      rel_valid_reg,
    input wire                      rel_done_reg
);

  localparam integer QD = 1 << QW;
  localparam integer STW = `WP_STORE_W;
  localparam integer SEQ_W = `WP_TU_SEQ_W;
  localparam integer NREF = 2 * NS + QD + 1;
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
  assert property (@(posedge clk) disable iff (!rst_n) in_flight >= 0 && in_flight <= QD * ((1 << RUN_W) - 1));

  // The order queue and the front-end list never overflow
  a_fq_room :
  assert property (@(posedge clk) disable iff (!rst_n) gate_edge_reg |-> !fq_full);
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(used) <= QD);
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) entry_create |-> int'(used) < QD);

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
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(rst_n, 2) && sch_cmd_done |-> $past(sch_cmd_valid, 2));


  localparam [3:0] SL_JOB_OFFER = 4'd3;
  localparam [3:0] SL_DETECT = 4'd4;
  localparam [3:0] SL_DEC_OFFER = 4'd6;
  localparam [3:0] SL_DECODE = 4'd7;
  localparam [3:0] SL_CANCEL_REQ = 4'd8;
  localparam [3:0] SL_CANCEL_WAIT = 4'd9;

  // Track work handed to the detector and the decoder
  reg [NS-1:0] job_open;
  reg cancel_live;
  reg [`WP_SLOT_W-1:0] cancel_live_slot;
  reg [`WP_SLOT_W-1:0] dec_open_slot;
  integer outstanding;
  integer ended_ahead;
  integer head_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_open     <= '0;
      cancel_live  <= 1'b0;
      outstanding  <= 0;
      ended_ahead  <= 0;
      head_wait    <= 0;
    end else begin
      for (int k = 0; k < NS; k++) begin
        if (dp_flush) job_open[k] <= 1'b0;
        else if (job_take && job_slot == k[`WP_SLOT_W-1:0]) job_open[k] <= 1'b1;
        else if (job_done_valid && job_done_slot == k[`WP_SLOT_W-1:0]) job_open[k] <= 1'b0;
        else if (det_cancel_done && cancel_live && cancel_live_slot == k[`WP_SLOT_W-1:0])
          job_open[k] <= 1'b0;
      end
      if (dp_flush || det_cancel_done) begin
        cancel_live <= 1'b0;
      end else if (det_cancel) begin
        cancel_live <= 1'b1;
      end
      outstanding <= outstanding + (gate_edge_reg ? 1 : 0) - (rel_take ? 1 : 0);
      ended_ahead <= ended_ahead + (fe_done_valid ? 1 : 0) - (rel_take ? 1 : 0);
      head_wait   <= (used == '0 || rel_take) ? 0 : head_wait + 1;
    end
  end

  always @(posedge clk) begin
    if (det_cancel) cancel_live_slot <= det_cancel_slot;
    if (dec_take) dec_open_slot <= dec_slot;
  end

  // Keep the decision store of the open decode and of the open packet
  reg [`WP_STORE_W-1:0] dec_open_store;
  reg [`WP_STORE_W-1:0] rel_open_store;
  reg                   rel_open_stored;

  always @(posedge clk) begin
    if (dec_take) dec_open_store <= dec_store;
    if (rel_take) begin
      rel_open_store  <= rel_store;
      rel_open_stored <= !rel_zero;
    end
  end

  // Sum the sectors recorded in the queue
  logic [QD-1:0] in_queue;
  integer queued;

  always_comb begin
    queued = 0;
    for (int k = 0; k < QD; k++) begin
      in_queue[k] = {1'b0, QW'(k[QW-1:0] - head)} < used;
      if (in_queue[k]) queued += e_run[k] ? int'(e_count[k]) : 1;
    end
  end

  // Every gate is recorded once and leaves once, in order
  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_edge_reg |-> entry_create != run_merge);
  a_accounting :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding == queued);

  // Remember the sector size of each read gate by its sequence number
  logic [SEQ_W-1:0] gate_seq;
  logic gate_size[1 << SEQ_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      gate_seq <= '0;
    end else if (gate_edge_reg) begin
      gate_seq <= gate_seq + 1'b1;
      gate_size[gate_seq] <= size4k;
    end
  end

  // A zero-payload packet has its own sector's length
  a_packet_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_take && rel_zero && outstanding <= (1 << SEQ_W) |->
      rel_size4k == gate_size[rel_status[`WP_TU_SEQ_LSB+:SEQ_W]]);

  // A packet leaves only after its sector's end report, in a run as well
  a_release_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) rel_take |-> ended_ahead > 0);
  a_head_seq :
  assert property (@(posedge clk) disable iff (!rst_n) used != '0 |-> e_seq[head] == next_seq);

  generate
    for (s = 0; s < QD; s = s + 1) begin : g_entry
      localparam [QW-1:0] NEXT = QW'((s + 1) % QD);
      a_seq_chain :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_queue[s] && in_queue[NEXT] && QW'(s) != QW'(tail - 1'b1) |->
          e_seq[NEXT] == e_seq[s] + (e_run[s] ? SEQ_W'(e_count[s]) : SEQ_W'(1)));
      a_run_counted :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_queue[s] && e_run[s] |-> e_count[s] != '0);
      a_run_ended :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_queue[s] && e_run[s] |-> e_ended[s] <= e_count[s]);
    end
  endgenerate

  // A slot and its neighbours serve the sector that owns it
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_slot_q
      a_slot_in_queue :
      assert property (@(posedge clk) disable iff (!rst_n)
          sl_state[s*4+:4] != SL_FREE |->
          in_queue[sl_entry[s*QW+:QW]] && !e_run[sl_entry[s*QW+:QW]]);
      a_job_owned :
      assert property (@(posedge clk) disable iff (!rst_n)
          job_open[s] |-> sl_state[s*4+:4] inside {SL_DETECT, SL_CANCEL_REQ, SL_CANCEL_WAIT});
      a_cut_not_hold :
      assert property (@(posedge clk) disable iff (!rst_n) fin_valid[s] && fin_cut[s] |-> !fin_hold[s]);
    end
  endgenerate

  a_pend_in_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      pend_valid_reg |-> in_queue[pend_entry_reg] && !e_run[pend_entry_reg]);
  a_cancel_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_live |-> sl_state[cancel_live_slot*4+:4] == SL_CANCEL_WAIT);
  a_cancel_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush_reg |-> !det_cancel);
  a_dec_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_open |-> sl_state[dec_open_slot*4+:4] == SL_DECODE);
  a_job_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> sl_state[job_slot*4+:4] == SL_JOB_OFFER);
  a_dec_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_start_valid |-> sl_state[dec_slot*4+:4] == SL_DEC_OFFER);

  // A slot's decode follows the end of its pass, and its next pass the end of
  // the decode, so the buffer serves the two one after the other
  a_dec_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) dec_start_valid |-> !job_open[dec_slot]);
  a_pass_after_dec :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> !(dec_open && dec_open_slot == job_slot));
  // A packet is taken from a store only when no decode writes it, and a
  // decode is started on a store only when no packet reads it
  a_rel_after_dec :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_take && !rel_zero |-> !(dec_open && dec_open_store == rel_store));
  a_dec_after_rel :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_start_valid |-> !(rel_open && rel_open_stored && rel_open_store == dec_store));
  a_fe_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_beat_valid && fe_wr_en && sl_state[fe_wr_slot*4+:4] != SL_FREE |->
      sl_entry[fe_wr_slot*QW+:QW] == fe_entry && !e_fe_seen[fe_entry]);

  // List every holder of a decision store
  logic [NREF-1:0] ref_valid;
  logic [NREF-1:0] ref_left;
  logic [QW-1:0] ref_owner[NREF];
  logic [STW-1:0] ref_store[NREF];
  logic [NST-1:0] store_named;

  always_comb begin
    for (int k = 0; k < NS; k++) begin
      ref_valid[k]    = sl_state[k*4+:4] != SL_FREE && sl_store_valid[k];
      ref_left[k]     = 1'b0;
      ref_owner[k]    = sl_entry[k*QW+:QW];
      ref_store[k]    = sl_store[k*STW+:STW];
      ref_valid[NS+k] = fin_valid[k] && fin_store_valid[k];
      ref_left[NS+k]  = 1'b0;
      ref_owner[NS+k] = fin_entry[k*QW+:QW];
      ref_store[NS+k] = fin_store[k*STW+:STW];
    end
    for (int k = 0; k < QD; k++) begin
      ref_valid[2*NS+k] = in_queue[k] && !e_run[k] && e_store_valid[k];
      ref_left[2*NS+k]  = 1'b0;
      ref_owner[2*NS+k] = QW'(k);
      ref_store[2*NS+k] = e_store[k];
    end
    ref_valid[NREF-1] = rel_busy_reg && rel_busy_store_valid_reg;
    ref_left[NREF-1] = 1'b1;
    ref_owner[NREF-1] = '0;
    ref_store[NREF-1] = rel_busy_store_reg;
    store_named = '0;
    for (int k = 0; k < NREF; k++) begin
      if (ref_valid[k] && int'(ref_store[k]) < NST) store_named[ref_store[k]] = 1'b1;
    end
  end

  // A decision store has one owner, and a taken store has one
  a_store_named :
  assert property (@(posedge clk) disable iff (!rst_n) store_named == store_busy_reg);

  generate
    for (s = 0; s < NREF; s = s + 1) begin : g_ref_a
      a_ref_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          ref_valid[s] |-> int'(ref_store[s]) < NST);
      for (t = s + 1; t < NREF; t = t + 1) begin : g_ref_b
        a_store_exclusive :
        assert property (@(posedge clk) disable iff (!rst_n)
            ref_valid[s] && ref_valid[t] && (ref_left[s] || ref_left[t] || ref_owner[s] != ref_owner[t])
            |-> ref_store[s] != ref_store[t]);
      end
    end
  endgenerate

  // Strengthening invariants of the unbounded proofs
  localparam integer FQ_D = 1 << FQ_W;

  logic rgate_prev;
  integer fe_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      rgate_prev <= 1'b0;
      fe_pending <= 0;
    end else begin
      rgate_prev <= rgate;
      fe_pending <= fe_pending + ((rgate && !rgate_prev) ? 1 : 0) - (fe_done_valid ? 1 : 0);
    end
  end

  // Describe the gates waiting for their end report, per queue entry
  logic [FQ_W:0] fq_used;
  logic [FQ_D-1:0] fq_live;
  logic fq_typed;
  integer fq_lost;
  integer unended;
  integer fq_waiting[QD];
  integer e_waiting[QD];
  logic head_ended;

  always_comb begin
    fq_used = fq_tail_reg - fq_head_reg;
    fq_lost = 0;
    fq_typed = 1'b1;
    for (int f = 0; f < FQ_D; f++) begin
      fq_live[f] = {1'b0, FQ_W'(FQ_W'(f) - fq_head_reg[FQ_W-1:0])} < fq_used;
      if (fq_live[f] && fq_ignore[f] && !fq_run[f]) fq_lost++;
      if (fq_live[f] && (fq_run[f] || !fq_ignore[f]))
        fq_typed &= fq_ignore[f] == fq_run[f] && in_queue[fq_entry[f]] &&
            e_run[fq_entry[f]] == fq_run[f];
    end
    unended = 0;
    for (int k = 0; k < QD; k++) begin
      fq_waiting[k] = 0;
      for (int f = 0; f < FQ_D; f++) begin
        if (fq_live[f] && (e_run[k] ? fq_run[f] : !fq_ignore[f]) && fq_entry[f] == QW'(k))
          fq_waiting[k]++;
      end
      e_waiting[k] = !in_queue[k] ? 0 : e_run[k] ? int'(e_count[k]) - int'(e_ended[k]) :
          int'(!e_fe_seen[k]);
      unended += e_waiting[k];
    end
    head_ended = e_run[head] ? e_ended[head] != '0 : e_fe_seen[head];
  end

  a_fq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fe_pending >= 0 && fe_pending <= FQ_D);
  a_fq_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_pending == int'(fq_used) + int'(gate_edge_reg) - int'(fq_done_reg));
  a_unended :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fq_used) == unended + fq_lost);
  a_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n) fq_lost == 0);
  a_fq_typed :
  assert property (@(posedge clk) disable iff (!rst_n) fq_typed);
  a_rel_ended :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid_reg |-> used != '0 && head_ended);
  a_rel_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_busy_reg == (rel_open || rel_done_reg) && !(rel_open && rel_done_reg) &&
      !(rel_valid_reg && rel_busy_reg));
  a_gate_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_reg == SEQ_W'(int'(next_seq) + outstanding));
  a_rel_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid_reg |-> used != '0 && rel_status[`WP_TU_SEQ_LSB+:SEQ_W] == e_seq[head]);

  generate
    for (s = 0; s < QD; s = s + 1) begin : g_waiting
      a_fq_waiting :
      assert property (@(posedge clk) disable iff (!rst_n) fq_waiting[s] == e_waiting[s]);
    end
  endgenerate

  // Strengthening invariants of the slot and store proofs
  localparam [3:0] SL_FILL = 4'd1;
  localparam [3:0] SL_WAIT_JOB = 4'd2;

  logic fe_beats;
  logic fe_beats_prev;
  logic [NS-1:0] sl_fe_seen;
  logic [NS-1:0] sl_aborting;

  always @(posedge clk) begin
    if (!rst_n) begin
      fe_beats      <= 1'b0;
      fe_beats_prev <= 1'b0;
    end else begin
      fe_beats_prev <= fe_beats;
      if (fe_done_valid) fe_beats <= 1'b0;
      else if (fe_beat_valid) fe_beats <= 1'b1;
    end
  end

  // Take each slot's own end-status and abort flags
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_slot_flags
      assign sl_fe_seen[s]  = g_slot[s].u_slot.fe_seen_reg;
      assign sl_aborting[s] = g_slot[s].u_slot.cut_reg || g_slot[s].u_slot.trunc_reg;
    end
  endgenerate

  generate
    for (s = 0; s < NS; s = s + 1) begin : g_slot_inv
      localparam [`WP_SLOT_W-1:0] SLOT = `WP_SLOT_W'(s);
      wire [3:0] state = sl_state[s*4+:4];
      wire [QW-1:0] entry = sl_entry[s*QW+:QW];
      wire [QW-1:0] fin_at = fin_entry[s*QW+:QW];

      a_slot_undone :
      assert property (@(posedge clk) disable iff (!rst_n)
          (state != SL_HELD || (fin_valid[s] ? fin_hold[s] && fin_at == entry && !e_done[entry] :
          e_done[entry] && e_hold[entry])) &&
          (state == SL_FREE || state == SL_HELD || (!e_done[entry] && !fin_valid[s])));
      a_slot_streaming :
      assert property (@(posedge clk) disable iff (!rst_n)
          (state == SL_FREE || sl_fe_seen[s] == e_fe_seen[entry]) &&
          (!(state == SL_HELD || (state != SL_FREE && sl_aborting[s])) || e_fe_seen[entry]) &&
          (state == SL_FREE || state == SL_HELD || state == SL_FILL || e_fe_seen[entry] ||
          (fe_sector && fe_entry == entry && state >= SL_WAIT_JOB && state <= SL_DETECT &&
          (fq_done_reg ? fe_beats_prev : fe_beats))));
      a_first_beat :
      assert property (@(posedge clk) disable iff (!rst_n)
          state == SL_FILL && fe_sector && fe_entry == entry |-> !fe_beats || beat_valid_reg);
      a_store_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          (!(state != SL_FREE && e_store_valid[entry]) ||
          (sl_store_valid[s] && sl_store[s*STW+:STW] == e_store[entry])) &&
          (state != SL_FILL || !sl_store_valid[s]) &&
          (!(state == SL_HELD && !fin_valid[s]) || e_store_valid[entry] == sl_store_valid[s]) &&
          (!(fin_valid[s] && e_store_valid[fin_at]) ||
          (fin_store_valid[s] && fin_store[s*STW+:STW] == e_store[fin_at])));
      a_fin_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
          fin_valid[s] |-> in_queue[fin_at] && !e_run[fin_at] && !e_done[fin_at] &&
          fin_hold[s] == (state == SL_HELD) && !(pend_valid_reg && fin_at == pend_entry_reg));
      for (t = 0; t < NS; t = t + 1) begin : g_fin_other
        if (t != s) begin : g_other
          a_fin_owner :
          assert property (@(posedge clk) disable iff (!rst_n)
              fin_valid[s] |->
              !(sl_state[t*4+:4] != SL_FREE && sl_entry[t*QW+:QW] == fin_at) &&
              !(fin_valid[t] && fin_entry[t*QW+:QW] == fin_at));
        end
      end
    end
  endgenerate

  a_pend_undone :
  assert property (@(posedge clk) disable iff (!rst_n)
      pend_valid_reg |-> !e_done[pend_entry_reg] && !e_fe_seen[pend_entry_reg] &&
      !e_store_valid[pend_entry_reg] && (!(fe_sector && fe_entry == pend_entry_reg) ||
      !fe_beats || beat_valid_reg));
  a_beats_head :
  assert property (@(posedge clk) disable iff (!rst_n) fe_beats |-> fq_used != '0 && !fq_done_reg);
  a_fe_status_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      fq_done_reg && fe_beats_prev |-> fq_status_reg != `WP_FE_ST_NOSYNC);
  a_fe_status_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      fq_done_reg && !fe_beats_prev |-> fq_status_reg != `WP_FE_ST_OK);
  a_rel_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid_reg |-> head_ready);
  a_rel_offer_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid_reg |-> rel_zero == (e_run[head] || !e_store_valid[head]) &&
      (rel_zero || rel_store == e_store[head]));
  a_dec_offer_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid_reg |-> sl_state[dec_slot_reg*4+:4] == SL_DEC_OFFER && sl_store_valid[dec_slot_reg] &&
      sl_store[dec_slot_reg*STW+:STW] == dec_store);

  // A registered beat reaches only the slot of the sector it belongs to
  a_beat_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_reg && beat_en_reg && sl_state[beat_slot_reg*4+:4] != SL_FREE |->
      sl_entry[beat_slot_reg*QW+:QW] == fe_entry);

  // Release a packet within the given number of cycles of the previous one
  a_head_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      `WP_SCHED_CHK_HEAD_WAIT == 0 || head_wait < `WP_SCHED_CHK_HEAD_WAIT);

endmodule

bind wp_sched wp_sched_chk #(
    .NS   (NS),
    .QW   (QW),
    .NST  (NST),
    .FQ_W (FQ_W),
    .RUN_W(RUN_W)
) u_wp_sched_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .dp_flush                (dp_flush),
    .flush_reg               (flush_reg),
    .gate_edge_reg           (gate_edge_reg),
    .sch_cmd_valid           (sch_cmd_valid),
    .sch_cmd_done            (sch_cmd_done),
    .job_valid               (job_valid),
    .job_ready               (job_ready),
    .job_slot                (job_slot),
    .job_first               (job_first),
    .det_cancel              (det_cancel),
    .det_cancel_done         (det_cancel_done),
    .dec_start_valid         (dec_start_valid),
    .dec_start_ready         (dec_start_ready),
    .dec_store               (dec_store),
    .dec_done_valid          (dec_done_valid),
    .rel_valid               (rel_valid),
    .rel_ready               (rel_ready),
    .rel_zero                (rel_zero),
    .rel_store               (rel_store),
    .rel_status              (rel_status),
    .rel_done                (rel_done),
    .fq_full                 (u_front.fq_full),
    .used                    (used),
    .entry_create            (entry_create),
    .cut_go                  (cut_go),
    .slot_free               (slot_free),
    .sl_cut                  (sl_cut),
    .sl_state                (sl_state),
    .sl_entry                (sl_entry),
    .sl_store_valid          (sl_store_valid),
    .sl_store                (sl_store),
    .pend_valid_reg          (pend_valid_reg),
    .pend_entry_reg          (pend_entry_reg),
    .store_busy_reg          (u_store.store_busy_reg),
    .rgate                   (rgate),
    .size4k                  (gate_bind_reg[`WP_B_SIZE4K_BIT]),
    .rel_size4k              (rel_bind[`WP_B_SIZE4K_BIT]),
    .fe_beat_valid           (fe_beat_valid),
    .fe_done_valid           (fe_done_valid),
    .fe_wr_en                (fe_wr_en),
    .fe_wr_slot              (fe_wr_slot),
    .fe_entry                (fe_entry),
    .job_done_valid          (job_done_valid),
    .job_done_slot           (job_done_slot),
    .det_cancel_slot         (det_cancel_slot),
    .dec_slot                (dec_slot),
    .run_merge               (run_merge),
    .head                    (head),
    .tail                    (tail),
    .fin_valid               (fin_valid),
    .fin_entry               (fin_entry),
    .fin_store_valid         (fin_store_valid),
    .fin_store               (fin_store),
    .fin_hold                (fin_hold),
    .fin_cut                 (fin_cut),
    .rel_busy_reg            (u_store.rel_busy_reg),
    .rel_busy_store_valid_reg(u_store.rel_busy_store_valid_reg),
    .rel_busy_store_reg      (u_store.rel_busy_store_reg),
    .e_run                   (u_queue.e_run),
    .e_count                 (u_queue.e_count),
    .e_ended                 (u_queue.e_ended),
    .e_seq                   (u_queue.e_seq),
    .e_size                  (u_queue.e_size),
    .e_fe_seen               (u_queue.e_fe_seen),
    .e_done                  (u_queue.e_done),
    .e_hold                  (u_queue.e_hold),
    .e_store_valid           (u_queue.e_store_valid),
    .e_store                 (u_queue.e_store),
    .seq_reg                 (seq_reg),
    .fq_head_reg             (u_front.fq_head_reg),
    .fq_tail_reg             (u_front.fq_tail_reg),
    .fq_ignore               (u_front.fq_ignore),
    .fq_run                  (u_front.fq_run),
    .fq_entry                (u_front.fq_entry),
    .fq_done_reg             (u_front.done_reg),
    .fq_status_reg           (u_front.status_reg),
    .head_ready              (head_ready),
    .fe_sector               (fe_sector),
    .beat_valid_reg          (u_front.beat_valid_reg),
    .beat_en_reg             (u_front.beat_en_reg),
    .beat_slot_reg           (u_front.beat_slot_reg),
    .dec_valid_reg           (dec_valid_reg),
    .dec_slot_reg            (dec_slot_reg),
    .rel_valid_reg           (u_store.rel_valid_reg),
    .rel_done_reg            (rel_done_reg)
);
