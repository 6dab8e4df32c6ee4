// Scheduler formal harness
`include "wp_defs.vh"

module wp_sched_fv #(
    parameter integer NS    = 2,
    parameter integer QW    = 2,
    parameter integer NST   = 3,
    parameter integer FQ_W  = 2,
    parameter integer RUN_W = 2
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      rgate,
    input wire                      size4k,
    input wire [  `WP_B_GBUD_W-1:0] zone_gbud,
    input wire [  `WP_B_GBUD_W-1:0] retry_gbud,
    input wire                      hold_en,
    input wire                      dp_flush,
    input wire                      sch_cmd_valid,
    input wire [    `WP_SCMD_W-1:0] sch_cmd_op,
    input wire                      sch_held,
    input wire                      fe_beat_valid,
    input wire                      fe_done_valid,
    input wire [   `WP_FE_ST_W-1:0] fe_done_status,
    input wire                      fe_wr_en,
    input wire [    `WP_SLOT_W-1:0] fe_wr_slot,
    input wire                      job_valid,
    input wire                      job_ready,
    input wire [    `WP_SLOT_W-1:0] job_slot,
    input wire                      det_cancel,
    input wire [    `WP_SLOT_W-1:0] det_cancel_slot,
    input wire                      det_cancel_done,
    input wire                      job_done_valid,
    input wire [    `WP_SLOT_W-1:0] job_done_slot,
    input wire                      dec_start_valid,
    input wire                      dec_start_ready,
    input wire [    `WP_SLOT_W-1:0] dec_slot,
    input wire [   `WP_STORE_W-1:0] dec_store,
    input wire                      dec_valid_reg,
    input wire [    `WP_SLOT_W-1:0] dec_slot_reg,
    input wire                      dec_done_valid,
    input wire                      rel_valid,
    input wire                      rel_ready,
    input wire [   `WP_STORE_W-1:0] rel_store,
    input wire                      rel_zero,
    input wire                      rel_size4k,
    input wire [   `WP_TUSER_W-1:0] rel_status,
    input wire                      rel_done,
    input wire                      gate_edge_reg,
    input wire                      flush_reg,
    input wire                      entry_create,
    input wire                      run_merge,
    input wire                      cut_go,
    input wire [              QW:0] used,
    input wire [            QW-1:0] head,
    input wire [            QW-1:0] tail,
    input wire                      pend_valid_reg,
    input wire [            QW-1:0] pend_entry_reg,
    input wire [            QW-1:0] fe_entry,
    input wire                      fe_sector,
    input wire [            NS-1:0] sl_cut,
    input wire [            NS-1:0] sl_cuttable,
    input wire [          NS*4-1:0] sl_state,
    input wire [         NS*QW-1:0] sl_entry,
    input wire [            NS-1:0] sl_store_valid,
    input wire [NS*`WP_STORE_W-1:0] sl_store,
    input wire [            NS-1:0] fin_valid,
    input wire [         NS*QW-1:0] fin_entry,
    input wire [            NS-1:0] fin_store_valid,
    input wire [NS*`WP_STORE_W-1:0] fin_store,
    input wire [            NS-1:0] fin_hold,
    input wire [            NS-1:0] fin_cut,
    input wire [           NST-1:0] store_busy_reg,
    input wire                      rel_busy_reg,
    input wire                      rel_busy_store_valid_reg,
    input wire [   `WP_STORE_W-1:0] rel_busy_store_reg,
    input wire [       (1<<QW)-1:0] e_run,
    input wire [         RUN_W-1:0] e_count                 [0:(1<<QW)-1],
    input wire [         RUN_W-1:0] e_ended                 [0:(1<<QW)-1],
    input wire [  `WP_TU_SEQ_W-1:0] e_seq                   [0:(1<<QW)-1],
    input wire [       (1<<QW)-1:0] e_size,
    input wire [       (1<<QW)-1:0] e_fe_seen,
    input wire [       (1<<QW)-1:0] e_done,
    input wire [       (1<<QW)-1:0] e_hold,
    input wire [       (1<<QW)-1:0] e_store_valid,
    input wire [   `WP_STORE_W-1:0] e_store                 [0:(1<<QW)-1],
    input wire [  `WP_TU_SEQ_W-1:0] seq_reg,
    input wire [            FQ_W:0] fq_head_reg,
    input wire [            FQ_W:0] fq_tail_reg,
    input wire [     (1<<FQ_W)-1:0] fq_ignore,
    input wire [     (1<<FQ_W)-1:0] fq_run,
    input wire [            QW-1:0] fq_entry                [0:(1<<FQ_W)-1],
    input wire                      fq_done_reg,
    input wire                      head_ready,
    input wire [   `WP_FE_ST_W-1:0] fq_status_reg,
    input wire                      rel_valid_reg,
    input wire                      rel_done_reg,
    input wire [     (1<<`WP_TU_SEQ_W)-1:0] size_map,
    input wire [      `WP_TU_SEQ_W-1:0] watched_pick
);

`ifdef FORMAL

  // Fold every check into one output when asked, which suits the PDR engine
`ifdef WP_FV_JOINT
  `define WP_FV_CHECK(name, c) all_ok = all_ok && (c);
`else
  `define WP_FV_CHECK(name, c) name: assert (c);
`endif

  localparam integer QD = 1 << QW;
  localparam integer FQ_D = 1 << FQ_W;
  localparam integer SW = `WP_SLOT_W;
  localparam integer STW = `WP_STORE_W;
  localparam integer SEQ_W = `WP_TU_SEQ_W;
  localparam integer CNT_W = RUN_W + QW + 2;
  localparam integer NREF = 2 * NS + QD + 1;

  localparam [3:0] SL_FREE = 4'd0;
  localparam [3:0] SL_FILL = 4'd1;
  localparam [3:0] SL_WAIT_JOB = 4'd2;
  localparam [3:0] SL_JOB_OFFER = 4'd3;
  localparam [3:0] SL_DETECT = 4'd4;
  localparam [3:0] SL_DEC_OFFER = 4'd6;
  localparam [3:0] SL_DECODE = 4'd7;
  localparam [3:0] SL_CANCEL_REQ = 4'd8;
  localparam [3:0] SL_CANCEL_WAIT = 4'd9;
  localparam [3:0] SL_HELD = 4'd10;

  integer i;
  integer j;

  // Take each slot's own end-status flag by an upward reference
  wire [NS-1:0] sl_fe_seen;
  wire [NS-1:0] sl_aborting;
  wire beat_valid_reg = u_front.beat_valid_reg;
  wire beat_en_reg = u_front.beat_en_reg;
  wire [SW-1:0] beat_slot_reg = u_front.beat_slot_reg;

  genvar g;
  generate
    for (g = 0; g < NS; g = g + 1) begin : g_seen
      assign sl_fe_seen[g] = g_slot[g].u_slot.fe_seen_reg;
      assign sl_aborting[g] = g_slot[g].u_slot.cut_reg || g_slot[g].u_slot.trunc_reg;
    end
  endgenerate

  // Start in reset
  reg init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  always @(*) begin
    if (init_reg) assume (!rst_n);
  end

  wire            job_take = job_valid && job_ready;
  wire            dec_take = dec_start_valid && dec_start_ready;
  wire            rel_take = rel_valid && rel_ready;

  // Front end: gates waiting for their end status
  reg             rgate_prev_reg;
  reg  [     7:0] edge_hist_reg;
  reg  [     3:0] edge_recent;
  reg  [  FQ_W:0] fe_pending_reg;
  reg             fe_beats_reg;
  reg             fe_beats_prev_reg;
  reg  [     3:0] since_done_reg;
  wire            gate_rise = rgate && !rgate_prev_reg;
  wire [FQ_W+1:0] fe_settled = fe_pending_reg - edge_recent;

  // Count gates too young to have output
  always @(*) begin
    edge_recent = 4'd0;
    for (i = 0; i < 8; i = i + 1) edge_recent = edge_recent + edge_hist_reg[i];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rgate_prev_reg <= 1'b0;
      edge_hist_reg  <= 8'd0;
      fe_pending_reg <= {(FQ_W + 1) {1'b0}};
      fe_beats_reg   <= 1'b0;
      fe_beats_prev_reg <= 1'b0;
      since_done_reg <= 4'd15;
    end else begin
      fe_beats_prev_reg <= fe_beats_reg;
      rgate_prev_reg <= rgate;
      edge_hist_reg  <= {edge_hist_reg[6:0], gate_rise};
      fe_pending_reg <= fe_pending_reg + gate_rise - fe_done_valid;
      if (fe_done_valid) begin
        fe_beats_reg   <= 1'b0;
        since_done_reg <= 4'd0;
      end else begin
        if (fe_beat_valid) fe_beats_reg <= 1'b1;
        if (since_done_reg != 4'd15) since_done_reg <= since_done_reg + 1'b1;
      end
    end
  end

  // Keep the front end inside its interface rules
  always @(*) begin
    if (!rst_n) begin
      assume (!fe_done_valid && !fe_beat_valid);
    end else begin
      if (gate_rise) assume (fe_pending_reg != FQ_D[FQ_W:0]);
      if (fe_done_valid) assume (fe_settled != 0);
      if (fe_done_valid) assume (!fe_beat_valid);
      if (fe_done_valid) assume (fe_done_status != 2'd3);
      if (fe_done_valid && fe_beats_reg) assume (fe_done_status != `WP_FE_ST_NOSYNC);
      if (fe_done_valid && !fe_beats_reg) assume (fe_done_status != `WP_FE_ST_OK);
      if (fe_beat_valid) assume (fe_settled != 0 && since_done_reg >= 4'd8);
    end
  end

  // Detector, decoder and release: work handed out and not yet answered
  reg [NS-1:0] job_open_reg;
  reg          cancel_open_reg;
  reg [SW-1:0] cancel_slot_reg;
  reg          dec_open_reg;
  reg [SW-1:0] dec_open_slot_reg;
  reg          rel_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_open_reg    <= {NS{1'b0}};
      cancel_open_reg <= 1'b0;
      dec_open_reg    <= 1'b0;
      rel_open_reg    <= 1'b0;
    end else begin
      for (i = 0; i < NS; i = i + 1) begin
        if (dp_flush) begin
          job_open_reg[i] <= 1'b0;
        end else if (job_take && job_slot == i[SW-1:0]) begin
          job_open_reg[i] <= 1'b1;
        end else if (job_done_valid && job_done_slot == i[SW-1:0]) begin
          job_open_reg[i] <= 1'b0;
        end else if (det_cancel_done && cancel_open_reg && cancel_slot_reg == i[SW-1:0]) begin
          job_open_reg[i] <= 1'b0;
        end
      end
      if (dp_flush || det_cancel_done) begin
        cancel_open_reg <= 1'b0;
      end else if (det_cancel) begin
        cancel_open_reg <= 1'b1;
      end
      if (dp_flush || dec_done_valid) begin
        dec_open_reg <= 1'b0;
      end else if (dec_take) begin
        dec_open_reg <= 1'b1;
      end
      if (rel_done) begin
        rel_open_reg <= 1'b0;
      end else if (rel_take) begin
        rel_open_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (det_cancel) cancel_slot_reg <= det_cancel_slot;
    if (dec_take) dec_open_slot_reg <= dec_slot;
  end

  // Decision store of the open decode and of the open packet
  reg [STW-1:0] dec_open_store_reg;
  reg [STW-1:0] rel_open_store_reg;
  reg           rel_open_stored_reg;

  always @(posedge clk) begin
    if (dec_take) dec_open_store_reg <= dec_store;
    if (rel_take) begin
      rel_open_store_reg  <= rel_store;
      rel_open_stored_reg <= !rel_zero;
    end
  end

  // Answer only work that is open
  always @(*) begin
    if (!rst_n) begin
      assume (!job_done_valid && !det_cancel_done && !dec_done_valid && !rel_done);
    end else begin
      if (job_done_valid) assume (job_done_slot < NS && job_open_reg[job_done_slot]);

      // The last window of a pass reads the last word, so a pass of the
      // sector still arriving cannot end
      if (job_done_valid && fe_sector && !e_fe_seen[fe_entry])
        assume (sl_entry[job_done_slot*QW+:QW] != fe_entry);
      if (det_cancel_done) assume (cancel_open_reg);
      if (dec_done_valid) assume (dec_open_reg);
      if (rel_done) assume (rel_open_reg);
    end
  end

`ifndef WP_FV_FULL_GATE
  // Keep to the limit of the overrun count, which a full queue cannot exceed
  always @(*) begin
    if (rst_n && gate_edge_reg && used == QD[QW:0]) assume (run_merge);
  end
`endif

`ifdef WP_FV_SIZE
  // Follow the sector size of the read gates with one sequence number, chosen
  // freely, which stands for every sequence number
  reg [SEQ_W-1:0] watched_seq;
  reg [SEQ_W-1:0] gate_seq_reg;
  reg             watched_seen_reg;
  reg             watched_size_reg;

  // Take the choice from a free input in the first cycle only. A register
  // that only feeds itself, or loads an undriven net, would be removed by the
  // optimizer and become a free input in every cycle.
  always @(posedge clk) begin
    if (init_reg) watched_seq <= watched_pick;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gate_seq_reg     <= {SEQ_W{1'b0}};
      watched_seen_reg <= 1'b0;
    end else if (gate_edge_reg) begin
      gate_seq_reg <= gate_seq_reg + 1'b1;
      if (gate_seq_reg == watched_seq) begin
        watched_seen_reg <= 1'b1;
        watched_size_reg <= size4k;
      end
    end
  end
`endif

  // Count sectors in and packets out
  reg [CNT_W-1:0] outstanding_reg;
  reg [SEQ_W-1:0] next_seq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {CNT_W{1'b0}};
      next_seq_reg    <= {SEQ_W{1'b0}};
    end else begin
      outstanding_reg <= outstanding_reg + gate_edge_reg - rel_take;
      if (rel_take) next_seq_reg <= next_seq_reg + 1'b1;
    end
  end

  wire [SEQ_W+CNT_W-1:0] outstanding_wide = {{SEQ_W{1'b0}}, outstanding_reg};

  // Describe the queue contents
  reg [   QD-1:0] in_queue;
  reg [CNT_W-1:0] queued;
  reg [   QW-1:0] offset;

  always @(*) begin
    queued = {CNT_W{1'b0}};
    for (i = 0; i < QD; i = i + 1) begin
      offset = i[QW-1:0] - head;
      in_queue[i] = {1'b0, offset} < used;
      if (in_queue[i]) queued = queued + (e_run[i] ? e_count[i] : 1);
    end
  end

  // Count the sectors still waiting for their end report, per queue entry
  reg [CNT_W-1:0] unended;
  reg [CNT_W-1:0] fq_lost;
  reg [ FQ_W-1:0] fq_offset;
  reg [  FQ_D-1:0] fq_live;
  reg [CNT_W-1:0] fq_waiting [0:QD-1];
  reg             fq_typed;
  reg [CNT_W-1:0] e_waiting  [0:QD-1];
  wire [FQ_W:0] fq_used = fq_tail_reg - fq_head_reg;
  wire head_ended = e_run[head] ? e_ended[head] != 0 : e_fe_seen[head];

  always @(*) begin
    fq_lost  = {CNT_W{1'b0}};
    fq_typed = 1'b1;
    for (i = 0; i < FQ_D; i = i + 1) begin
      fq_offset  = i[FQ_W-1:0] - fq_head_reg[FQ_W-1:0];
      fq_live[i] = {1'b0, fq_offset} < fq_used;
      if (fq_live[i] && fq_ignore[i] && !fq_run[i]) fq_lost = fq_lost + 1'b1;

      // A gate that joined a run points to a run, and an admitted gate to a sector
      if (fq_live[i] && (fq_run[i] || !fq_ignore[i]))
        fq_typed = fq_typed && fq_ignore[i] == fq_run[i] && in_queue[fq_entry[i]] &&
            e_run[fq_entry[i]] == fq_run[i];
    end
    unended = {CNT_W{1'b0}};
    for (j = 0; j < QD; j = j + 1) begin
      fq_waiting[j] = {CNT_W{1'b0}};
      for (i = 0; i < FQ_D; i = i + 1) begin
        if (fq_live[i] && (e_run[j] ? fq_run[i] : !fq_ignore[i]) && fq_entry[i] == j[QW-1:0])
          fq_waiting[j] = fq_waiting[j] + 1'b1;
      end
      e_waiting[j] = {CNT_W{1'b0}};
      if (in_queue[j]) e_waiting[j] = e_run[j] ? e_count[j] - e_ended[j] : !e_fe_seen[j];
      unended = unended + e_waiting[j];
    end
  end

  // Decision stores: who refers to each one
  reg [NREF-1:0] ref_valid;
  reg [NREF-1:0] ref_left;
  reg [  QW-1:0] ref_owner   [0:NREF-1];
  reg [ STW-1:0] ref_store   [0:NREF-1];
  reg [ NST-1:0] store_named;

  always @(*) begin
    for (i = 0; i < NS; i = i + 1) begin
      ref_valid[i]    = sl_state[i*4+:4] != SL_FREE && sl_store_valid[i];
      ref_left[i]     = 1'b0;
      ref_owner[i]    = sl_entry[i*QW+:QW];
      ref_store[i]    = sl_store[i*STW+:STW];
      ref_valid[NS+i] = fin_valid[i] && fin_store_valid[i];
      ref_left[NS+i]  = 1'b0;
      ref_owner[NS+i] = fin_entry[i*QW+:QW];
      ref_store[NS+i] = fin_store[i*STW+:STW];
    end
    for (i = 0; i < QD; i = i + 1) begin
      ref_valid[2*NS+i] = in_queue[i] && !e_run[i] && e_store_valid[i];
      ref_left[2*NS+i]  = 1'b0;
      ref_owner[2*NS+i] = i[QW-1:0];
      ref_store[2*NS+i] = e_store[i];
    end
    ref_valid[NREF-1] = rel_busy_reg && rel_busy_store_valid_reg;
    ref_left[NREF-1] = 1'b1;
    ref_owner[NREF-1] = {QW{1'b0}};
    ref_store[NREF-1] = rel_busy_store_reg;
    store_named = {NST{1'b0}};
    for (i = 0; i < NREF; i = i + 1) begin
      for (j = 0; j < NST; j = j + 1) begin
        if (ref_valid[i] && ref_store[i] == j[STW-1:0]) store_named[j] = 1'b1;
      end
    end
  end

  // Check the invariants, those over every entry or slot gathered by name
  reg all_ok;
  reg run_counted;
  reg run_ended;
  reg fq_waiting_ok;
  reg seq_chain;
  reg slot_in_queue;
  reg pend_owner;
  reg slot_owner;
  reg slot_undone;
  reg slot_streaming;
  reg first_beat_ok;
  reg fin_owner;
  reg held_not_cut;
  reg cut_not_hold;
  reg job_owned;
  reg ref_range;
  reg store_exclusive;
  reg store_kept;
  reg size_kept;

  always @(*) begin
    all_ok = 1'b1;
    if (rst_n) begin
`ifdef WP_FV_QUEUE
      // Order queue: one record per gate, none lost or doubled
      if (gate_edge_reg)
        `WP_FV_CHECK(a_one_record, (entry_create ? 1 : 0) + (run_merge ? 1 : 0) == 1)
      `WP_FV_CHECK(a_queue_bound, used <= QD)
      `WP_FV_CHECK(a_accounting, outstanding_reg == queued)
      if (rel_valid) `WP_FV_CHECK(a_one_release, !rel_open_reg)
      `WP_FV_CHECK(a_rel_busy, rel_busy_reg == (rel_open_reg || rel_done_reg) &&
                   !(rel_open_reg && rel_done_reg) && !(rel_valid_reg && rel_busy_reg))
`ifdef WP_FV_SIZE
      if (rel_take && rel_zero && rel_status[`WP_TU_SEQ_LSB+:SEQ_W] == watched_seq)
        `WP_FV_CHECK(a_packet_size, rel_size4k == watched_size_reg)

      // Sizes of the watched gate kept in the queue and in the release offer
      `WP_FV_CHECK(a_size_seq, gate_seq_reg == seq_reg)
      if (SEQ_W'(seq_reg - watched_seq - 1'b1) < outstanding_wide[SEQ_W-1:0])
        `WP_FV_CHECK(a_size_seen, watched_seen_reg)
      if (watched_seen_reg) `WP_FV_CHECK(a_size_map, size_map[watched_seq] == watched_size_reg)
      size_kept = 1'b1;
      for (i = 0; i < QD; i = i + 1) begin
        if (in_queue[i] && !e_run[i] && e_seq[i] == watched_seq)
          size_kept = size_kept && watched_seen_reg && e_size[i] == watched_size_reg;
      end
      `WP_FV_CHECK(a_size_kept, size_kept)
      if (rel_valid_reg && rel_zero && rel_status[`WP_TU_SEQ_LSB+:SEQ_W] == watched_seq)
        `WP_FV_CHECK(a_size_offer, watched_seen_reg && rel_size4k == watched_size_reg)
`endif
      run_counted = 1'b1;
      for (i = 0; i < QD; i = i + 1) begin
        if (in_queue[i] && e_run[i]) run_counted = run_counted && e_count[i] != 0;
      end
      `WP_FV_CHECK(a_run_counted, run_counted)
`endif

`ifdef WP_FV_RELEASE
      // Runs: a packet leaves only after its own sector's end report. The end
      // reports received less the packets taken equal the sectors recorded
      // less the gates still waiting for their report, the newest gate edge
      // included.
      run_ended = 1'b1;
      for (i = 0; i < QD; i = i + 1) begin
        if (in_queue[i] && e_run[i]) run_ended = run_ended && e_ended[i] <= e_count[i];
      end
      `WP_FV_CHECK(a_run_ended, run_ended)
      `WP_FV_CHECK(a_fq_bound, fe_pending_reg <= FQ_D && edge_recent <= fe_pending_reg)
      `WP_FV_CHECK(a_fq_pending,
                   {1'b0, fe_pending_reg} == fq_used + gate_edge_reg - fq_done_reg)
      `WP_FV_CHECK(a_unended, {{(CNT_W - FQ_W - 1) {1'b0}}, fq_used} == unended + fq_lost)
`ifndef WP_FV_FULL_GATE
      `WP_FV_CHECK(a_none_lost, fq_lost == 0)
`endif
      fq_waiting_ok = 1'b1;
      for (j = 0; j < QD; j = j + 1) fq_waiting_ok = fq_waiting_ok && fq_waiting[j] == e_waiting[j];
      `WP_FV_CHECK(a_fq_waiting, fq_waiting_ok)
      `WP_FV_CHECK(a_fq_typed, fq_typed)
      if (rel_valid_reg) `WP_FV_CHECK(a_rel_ended, used != 0 && head_ended)
      if (rel_take)
        `WP_FV_CHECK(a_release_after_done,
                     {1'b0, outstanding_reg} + gate_edge_reg > {{(CNT_W - FQ_W) {1'b0}}, fe_pending_reg})
`endif

`ifdef WP_FV_ORDER
      // Packets: in read-gate order
      if (rel_take) `WP_FV_CHECK(a_seq_order, rel_status[`WP_TU_SEQ_LSB+:SEQ_W] == next_seq_reg)
      if (used != 0) `WP_FV_CHECK(a_head_seq, e_seq[head] == next_seq_reg)
      `WP_FV_CHECK(a_gate_seq, seq_reg == next_seq_reg + outstanding_wide[SEQ_W-1:0])
      if (used != 0)
        `WP_FV_CHECK(a_tail_seq, seq_reg == SEQ_W'(e_seq[tail-1'b1] +
                     (e_run[tail-1'b1] ? e_count[tail-1'b1] : 1)))
      if (rel_valid_reg)
        `WP_FV_CHECK(a_rel_seq, used != 0 && rel_status[`WP_TU_SEQ_LSB+:SEQ_W] == e_seq[head])
      seq_chain = 1'b1;
      for (i = 0; i < QD; i = i + 1) begin
        if (in_queue[i] && in_queue[(i+1)%QD] && i[QW-1:0] != tail - 1'b1)
          seq_chain = seq_chain &&
              e_seq[(i+1)%QD] == SEQ_W'(e_seq[i] + (e_run[i] ? e_count[i] : 1));
      end
      `WP_FV_CHECK(a_seq_chain, seq_chain)
`endif

`ifdef WP_FV_SLOT
      // Slots: one sector each, and every one inside the queue
      slot_in_queue = 1'b1;
      pend_owner = 1'b1;
      slot_owner = 1'b1;
      for (i = 0; i < NS; i = i + 1) begin
        if (sl_state[i*4+:4] != SL_FREE) begin
          slot_in_queue = slot_in_queue && in_queue[sl_entry[i*QW+:QW]] &&
              !e_run[sl_entry[i*QW+:QW]];
          if (pend_valid_reg) pend_owner = pend_owner && sl_entry[i*QW+:QW] != pend_entry_reg;
          for (j = i + 1; j < NS; j = j + 1) begin
            if (sl_state[j*4+:4] != SL_FREE)
              slot_owner = slot_owner && sl_entry[i*QW+:QW] != sl_entry[j*QW+:QW];
          end
        end
      end
      `WP_FV_CHECK(a_slot_in_queue, slot_in_queue)
      `WP_FV_CHECK(a_pend_owner, pend_owner)
      `WP_FV_CHECK(a_slot_owner, slot_owner)
      if (pend_valid_reg)
        `WP_FV_CHECK(a_pend_in_queue, in_queue[pend_entry_reg] && !e_run[pend_entry_reg])

      // Strengthening: a sector keeps its entry open until its finish report
      // lands, and a held sector's entry is done and held
      slot_undone = 1'b1;
      fin_owner = 1'b1;
      for (i = 0; i < NS; i = i + 1) begin
        if (sl_state[i*4+:4] == SL_HELD)
          slot_undone = slot_undone && (fin_valid[i] ? fin_hold[i] &&
              fin_entry[i*QW+:QW] == sl_entry[i*QW+:QW] && !e_done[sl_entry[i*QW+:QW]] :
              e_done[sl_entry[i*QW+:QW]] && e_hold[sl_entry[i*QW+:QW]]);
        else if (sl_state[i*4+:4] != SL_FREE)
          slot_undone = slot_undone && !e_done[sl_entry[i*QW+:QW]] && !fin_valid[i];
        if (fin_valid[i]) begin
          fin_owner = fin_owner && in_queue[fin_entry[i*QW+:QW]] && !e_run[fin_entry[i*QW+:QW]] &&
              !e_done[fin_entry[i*QW+:QW]] && fin_hold[i] == (sl_state[i*4+:4] == SL_HELD);
          if (pend_valid_reg) fin_owner = fin_owner && fin_entry[i*QW+:QW] != pend_entry_reg;
          for (j = 0; j < NS; j = j + 1) begin
            if (j != i && sl_state[j*4+:4] != SL_FREE)
              fin_owner = fin_owner && fin_entry[i*QW+:QW] != sl_entry[j*QW+:QW];
            if (j != i && fin_valid[j])
              fin_owner = fin_owner && fin_entry[i*QW+:QW] != fin_entry[j*QW+:QW];
          end
        end
      end
      `WP_FV_CHECK(a_slot_undone, slot_undone)

      // Strengthening: a sector still arriving is the front end's sector, its
      // slot has not left the detector pass, and its end status follows its beats
      slot_streaming = 1'b1;
      for (i = 0; i < NS; i = i + 1) begin
        if (sl_state[i*4+:4] != SL_FREE)
          slot_streaming = slot_streaming && sl_fe_seen[i] == e_fe_seen[sl_entry[i*QW+:QW]];
        if (sl_state[i*4+:4] == SL_HELD || (sl_state[i*4+:4] != SL_FREE && sl_aborting[i]))
          slot_streaming = slot_streaming && e_fe_seen[sl_entry[i*QW+:QW]];
        if (sl_state[i*4+:4] != SL_FREE && sl_state[i*4+:4] != SL_HELD) begin
          if (sl_state[i*4+:4] != SL_FILL && !e_fe_seen[sl_entry[i*QW+:QW]])
            slot_streaming = slot_streaming && fe_sector && fe_entry == sl_entry[i*QW+:QW] &&
                sl_state[i*4+:4] >= SL_WAIT_JOB && sl_state[i*4+:4] <= SL_DETECT &&
                (fq_done_reg ? fe_beats_prev_reg : fe_beats_reg);
        end
      end
      `WP_FV_CHECK(a_slot_streaming, slot_streaming)

      // Strengthening: a sector still waiting for its slot or its first beat
      // has had no beat, but for one now registered
      first_beat_ok = 1'b1;
      for (i = 0; i < NS; i = i + 1) begin
        if (sl_state[i*4+:4] == SL_FILL && fe_sector && fe_entry == sl_entry[i*QW+:QW])
          first_beat_ok = first_beat_ok && (!fe_beats_reg || beat_valid_reg);
      end
      if (pend_valid_reg && fe_sector && fe_entry == pend_entry_reg)
        first_beat_ok = first_beat_ok && (!fe_beats_reg || beat_valid_reg);
      `WP_FV_CHECK(a_first_beat, first_beat_ok)
      if (fe_beats_reg) `WP_FV_CHECK(a_beats_head, fq_used != 0 && !fq_done_reg)
      if (fq_done_reg && fe_beats_prev_reg)
        `WP_FV_CHECK(a_fe_status_beats, fq_status_reg != `WP_FE_ST_NOSYNC)
      if (fq_done_reg && !fe_beats_prev_reg)
        `WP_FV_CHECK(a_fe_status_none, fq_status_reg != `WP_FE_ST_OK)
      `WP_FV_CHECK(a_fin_owner, fin_owner)
      if (rel_valid_reg) `WP_FV_CHECK(a_rel_ready, head_ready)
      if (pend_valid_reg)
        `WP_FV_CHECK(a_pend_undone, !e_done[pend_entry_reg] && !e_fe_seen[pend_entry_reg])
      if (fe_beat_valid && fe_wr_en && sl_state[fe_wr_slot*4+:4] != SL_FREE)
        `WP_FV_CHECK(a_fe_write_owner,
                     sl_entry[fe_wr_slot*QW+:QW] == fe_entry && !e_fe_seen[fe_entry])
`endif
`ifdef WP_FV_BEAT
      // A registered beat reaches only the slot of the sector it belongs to
      if (beat_valid_reg && beat_en_reg && sl_state[beat_slot_reg*4+:4] != SL_FREE)
        `WP_FV_CHECK(a_beat_owner, sl_entry[beat_slot_reg*QW+:QW] == fe_entry)
`endif

`ifdef WP_FV_HELD
      // Cut: never a held sector
      held_not_cut = 1'b1;
      cut_not_hold = 1'b1;
      for (i = 0; i < NS; i = i + 1) begin
        if (sl_cut[i])
          held_not_cut = held_not_cut && sl_state[i*4+:4] != SL_HELD && sl_state[i*4+:4] != SL_FREE;
        if (fin_valid[i] && fin_cut[i]) cut_not_hold = cut_not_hold && !fin_hold[i];
      end
      `WP_FV_CHECK(a_held_not_cut, held_not_cut)
      `WP_FV_CHECK(a_cut_not_hold, cut_not_hold)
`endif

`ifdef WP_FV_WORK
      // Neighbours: work out belongs to the sector in the slot
      job_owned = 1'b1;
      for (i = 0; i < NS; i = i + 1) begin
        if (job_open_reg[i])
          job_owned = job_owned && (sl_state[i*4+:4] == SL_DETECT ||
              sl_state[i*4+:4] == SL_CANCEL_REQ || sl_state[i*4+:4] == SL_CANCEL_WAIT);
      end
      `WP_FV_CHECK(a_job_owned, job_owned)
      if (cancel_open_reg)
        `WP_FV_CHECK(a_cancel_owned, sl_state[cancel_slot_reg*4+:4] == SL_CANCEL_WAIT)
      if (flush_reg) `WP_FV_CHECK(a_cancel_after_flush, !det_cancel)
      if (dec_open_reg) `WP_FV_CHECK(a_dec_owned, sl_state[dec_open_slot_reg*4+:4] == SL_DECODE)
      if (job_valid) `WP_FV_CHECK(a_job_offer, sl_state[job_slot*4+:4] == SL_JOB_OFFER)
      if (dec_start_valid) `WP_FV_CHECK(a_dec_offer, sl_state[dec_slot*4+:4] == SL_DEC_OFFER)
      if (dec_start_valid) `WP_FV_CHECK(a_dec_after_pass, !job_open_reg[dec_slot])
      if (job_valid)
        `WP_FV_CHECK(a_pass_after_dec, !(dec_open_reg && dec_open_slot_reg == job_slot))
`endif

`ifdef WP_FV_STORE
      // Decision stores: one owner each, and none lost
      ref_range = 1'b1;
      store_exclusive = 1'b1;
      for (i = 0; i < NREF; i = i + 1) begin
        if (ref_valid[i]) ref_range = ref_range && ref_store[i] < NST && store_busy_reg[ref_store[i]];
        for (j = i + 1; j < NREF; j = j + 1) begin
          if (ref_valid[i] && ref_valid[j] && (ref_left[i] || ref_left[j] || ref_owner[i] != ref_owner[j]))
            store_exclusive = store_exclusive && ref_store[i] != ref_store[j];
        end
      end
      `WP_FV_CHECK(a_ref_range, ref_range)
      `WP_FV_CHECK(a_store_exclusive, store_exclusive)
      `WP_FV_CHECK(a_store_named, store_named == store_busy_reg)
      if (dec_start_valid) `WP_FV_CHECK(a_dec_store, store_busy_reg[dec_store])

      // Strengthening: an entry's store is the one its slot or finish report holds
      store_kept = 1'b1;
      for (i = 0; i < NS; i = i + 1) begin
        if (sl_state[i*4+:4] != SL_FREE && e_store_valid[sl_entry[i*QW+:QW]])
          store_kept = store_kept && sl_store_valid[i] &&
              sl_store[i*STW+:STW] == e_store[sl_entry[i*QW+:QW]];
        if (sl_state[i*4+:4] == SL_FILL) store_kept = store_kept && !sl_store_valid[i];
        if (sl_state[i*4+:4] == SL_HELD && !fin_valid[i])
          store_kept = store_kept && e_store_valid[sl_entry[i*QW+:QW]] == sl_store_valid[i];
        if (fin_valid[i] && e_store_valid[fin_entry[i*QW+:QW]])
          store_kept = store_kept && fin_store_valid[i] &&
              fin_store[i*STW+:STW] == e_store[fin_entry[i*QW+:QW]];
      end
      if (pend_valid_reg) store_kept = store_kept && !e_store_valid[pend_entry_reg];
      `WP_FV_CHECK(a_store_kept, store_kept)

      // Strengthening: the release offer carries the head's store
      if (rel_valid_reg)
        `WP_FV_CHECK(a_rel_offer_store, rel_zero == (e_run[head] || !e_store_valid[head]) &&
                     (rel_zero || rel_store == e_store[head]))

      // Strengthening: the decode offer names its slot's own store
      if (dec_valid_reg)
        `WP_FV_CHECK(a_dec_offer_store, sl_state[dec_slot_reg*4+:4] == SL_DEC_OFFER &&
                     sl_store_valid[dec_slot_reg] && sl_store[dec_slot_reg*STW+:STW] == dec_store)
      if (rel_take && !rel_zero)
        `WP_FV_CHECK(a_rel_store, rel_store < NST && store_busy_reg[rel_store])

      // Decoder writes and release reads of a store never overlap
      if (rel_take && !rel_zero)
        `WP_FV_CHECK(a_rel_after_dec, !(dec_open_reg && dec_open_store_reg == rel_store))
      if (dec_start_valid)
        `WP_FV_CHECK(a_dec_after_rel, !(rel_open_reg && rel_open_stored_reg &&
                                        rel_open_store_reg == dec_store))

      // Strengthening: the open decode writes its slot's store, and the open
      // packet reads the store that the release holds
      if (dec_open_reg)
        `WP_FV_CHECK(a_dec_open_store, sl_state[dec_open_slot_reg*4+:4] == SL_DECODE &&
                     sl_store_valid[dec_open_slot_reg] &&
                     sl_store[dec_open_slot_reg*STW+:STW] == dec_open_store_reg)
      if (rel_open_reg)
        `WP_FV_CHECK(a_rel_open_store, rel_busy_store_valid_reg == rel_open_stored_reg &&
                     (!rel_open_stored_reg || rel_busy_store_reg == rel_open_store_reg))
`endif
    end
  end

`ifdef WP_FV_JOINT
  always @(*) begin
    if (rst_n) assert (all_ok);
  end
`endif

`ifdef WP_FV_COVER
  // Reach the cases that the bounded proofs must include
  always @(posedge clk) begin
    if (rst_n) begin
      c_packet : cover (rel_take && !rel_zero);
      c_cut : cover (cut_go);
      c_held : cover (sch_held);
      c_retry : cover (sch_cmd_valid && sch_held && sch_cmd_op == `WP_SCMD_RETRY);
      c_run : cover (run_merge);
      c_run_packet : cover (rel_take && e_run[head] && e_count[head] != 1);
      c_flush_store : cover (flush_reg && rel_busy_reg && rel_busy_store_valid_reg);
      c_two_slots : cover (sl_state[3:0] != SL_FREE && sl_state[7:4] != SL_FREE);
      c_cancel : cover (det_cancel_done && cancel_open_reg);
      c_packet_beside_decode : cover (rel_take && !rel_zero && dec_open_reg);
      c_decode_beside_packet : cover (dec_take && rel_open_reg && rel_open_stored_reg);
    end
  end
`endif

`ifdef WP_FV_PROGRESS
`ifndef WP_FV_ANSWER
  `define WP_FV_ANSWER 3
`endif
  localparam integer ANSWER = `WP_FV_ANSWER;
  localparam integer HEAD_WAIT = `WP_FV_PROGRESS;

  // Age every request that a neighbour must answer
  reg [3:0] job_wait_reg;
  reg [3:0] dec_wait_reg;
  reg [3:0] rel_wait_reg;
  reg [NS*4-1:0] job_age_reg;
  reg [3:0] cancel_age_reg;
  reg [3:0] dec_age_reg;
  reg [3:0] rel_age_reg;
  reg [3:0] fe_age_reg;
  reg [3:0] held_age_reg;
  reg       retried_reg;
  reg       flushed_reg;
  reg [9:0] head_wait_reg;
  reg [NS-1:0] job_streaming;
  reg       job_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_wait_reg   <= 4'd0;
      dec_wait_reg   <= 4'd0;
      rel_wait_reg   <= 4'd0;
      cancel_age_reg <= 4'd0;
      dec_age_reg    <= 4'd0;
      rel_age_reg    <= 4'd0;
      fe_age_reg     <= 4'd0;
      held_age_reg   <= 4'd0;
      retried_reg    <= 1'b0;
      flushed_reg    <= 1'b0;
      head_wait_reg  <= 10'd0;
      job_age_reg    <= {NS{4'd0}};
    end else begin
      job_wait_reg   <= (job_valid && !job_ready) ? job_wait_reg + 1'b1 : 4'd0;
      dec_wait_reg   <= (dec_start_valid && !dec_start_ready) ? dec_wait_reg + 1'b1 : 4'd0;
      rel_wait_reg   <= (rel_valid && !rel_ready) ? rel_wait_reg + 1'b1 : 4'd0;
      cancel_age_reg <= (cancel_open_reg && !det_cancel_done) ? cancel_age_reg + 1'b1 : 4'd0;
      dec_age_reg    <= (dec_open_reg && !dec_done_valid) ? dec_age_reg + 1'b1 : 4'd0;
      rel_age_reg    <= (rel_open_reg && !rel_done) ? rel_age_reg + 1'b1 : 4'd0;
      fe_age_reg     <= (fe_settled != 0 && !fe_done_valid) ? fe_age_reg + 1'b1 : 4'd0;
      held_age_reg   <= (sch_held && !sch_cmd_valid) ? held_age_reg + 1'b1 : 4'd0;

      // Saturate, because a pass of the sector still arriving may stay open
      for (i = 0; i < NS; i = i + 1) begin
        if (!job_open_reg[i] || (job_done_valid && job_done_slot == i[SW-1:0]))
          job_age_reg[i*4+:4] <= 4'd0;
        else if (job_age_reg[i*4+:4] != 4'd15) job_age_reg[i*4+:4] <= job_age_reg[i*4+:4] + 1'b1;
      end

      // Count every retry command. The registered sch_held rises a cycle after
      // the hold, and a command in that cycle already reaches the sector.
      if (rel_take) begin
        retried_reg <= 1'b0;
      end else if (sch_cmd_valid && sch_cmd_op == `WP_SCMD_RETRY) begin
        retried_reg <= 1'b1;
      end

      // Note a flush since the last packet
      if (rel_take) begin
        flushed_reg <= 1'b0;
      end else if (dp_flush) begin
        flushed_reg <= 1'b1;
      end
      head_wait_reg <= (used == 0 || rel_take) ? 10'd0 : head_wait_reg + 1'b1;
    end
  end

  // Answer every request within the bound
  always @(*) begin
    job_due = 1'b0;
    for (i = 0; i < NS; i = i + 1) begin
      job_streaming[i] = fe_sector && !e_fe_seen[fe_entry] && sl_entry[i*QW+:QW] == fe_entry;
      if (job_open_reg[i] && job_age_reg[i*4+:4] >= ANSWER && !job_streaming[i]) job_due = 1'b1;
    end
    if (rst_n) begin
      if (job_valid && job_wait_reg >= ANSWER) assume (job_ready);
      if (dec_start_valid && dec_wait_reg >= ANSWER) assume (dec_start_ready);
      if (rel_valid && rel_wait_reg >= ANSWER) assume (rel_ready);
      if (cancel_open_reg && cancel_age_reg >= ANSWER) assume (det_cancel_done);
      if (dec_open_reg && dec_age_reg >= ANSWER) assume (dec_done_valid);
      if (rel_open_reg && rel_age_reg >= ANSWER) assume (rel_done);
      if (fe_settled != 0 && fe_age_reg >= ANSWER) assume (fe_done_valid);
      if (sch_held && held_age_reg >= ANSWER) assume (sch_cmd_valid);
      if (sch_cmd_valid && sch_cmd_op == `WP_SCMD_RETRY) assume (!retried_reg);

      // One detector report per cycle, so a due pass is answered first
      if (job_due) assume (job_done_valid && job_age_reg[job_done_slot*4+:4] >= ANSWER);

      // Allow one flush per packet taken, because a flush withdraws the offer
      if (dp_flush) assume (!flushed_reg);
`ifdef WP_FV_GBUD
      assume (zone_gbud <= `WP_FV_GBUD && retry_gbud <= `WP_FV_GBUD);
`endif
`ifdef WP_FV_NO_RETRY
      if (sch_cmd_valid) assume (sch_cmd_op != `WP_SCMD_RETRY);
`endif
    end
  end

  // Release a packet within the bound
  always @(posedge clk) begin
    if (rst_n) a_head_progress : assert (head_wait_reg < HEAD_WAIT);
  end
`endif

`endif

endmodule

bind wp_sched wp_sched_fv #(
    .NS   (NS),
    .QW   (QW),
    .NST  (NST),
    .FQ_W (FQ_W),
    .RUN_W(RUN_W)
) u_wp_sched_fv (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .rgate                   (rgate),
    .size4k                  (gate_bind_reg[`WP_B_SIZE4K_BIT]),
    .zone_gbud               (zone_bind[`WP_B_GBUD_LSB+:`WP_B_GBUD_W]),
    .retry_gbud              (retry_tune[`WP_B_GBUD_LSB-`WP_B_TUNE_LSB+:`WP_B_GBUD_W]),
    .hold_en                 (hold_en),
    .dp_flush                (dp_flush),
    .sch_cmd_valid           (sch_cmd_valid),
    .sch_cmd_op              (sch_cmd_op),
    .sch_held                (sch_held),
    .fe_beat_valid           (fe_beat_valid),
    .fe_done_valid           (fe_done_valid),
    .fe_done_status          (fe_done_status),
    .fe_wr_en                (fe_wr_en),
    .fe_wr_slot              (fe_wr_slot),
    .job_valid               (job_valid),
    .job_ready               (job_ready),
    .job_slot                (job_slot),
    .det_cancel              (det_cancel),
    .det_cancel_slot         (det_cancel_slot),
    .det_cancel_done         (det_cancel_done),
    .job_done_valid          (job_done_valid),
    .job_done_slot           (job_done_slot),
    .dec_start_valid         (dec_start_valid),
    .dec_start_ready         (dec_start_ready),
    .dec_slot                (dec_slot),
    .dec_store               (dec_store),
    .dec_valid_reg           (dec_valid_reg),
    .dec_slot_reg            (dec_slot_reg),
    .dec_done_valid          (dec_done_valid),
    .rel_valid               (rel_valid),
    .rel_ready               (rel_ready),
    .rel_store               (rel_store),
    .rel_zero                (rel_zero),
    .rel_size4k              (rel_bind[`WP_B_SIZE4K_BIT]),
    .rel_status              (rel_status),
    .rel_done                (rel_done),
    .gate_edge_reg           (gate_edge_reg),
    .flush_reg               (flush_reg),
    .entry_create            (entry_create),
    .run_merge               (run_merge),
    .cut_go                  (cut_go),
    .used                    (used),
    .head                    (head),
    .tail                    (tail),
    .pend_valid_reg          (pend_valid_reg),
    .pend_entry_reg          (pend_entry_reg),
    .fe_entry                (fe_entry),
    .fe_sector               (fe_sector),
    .sl_cut                  (sl_cut),
    .sl_cuttable             (sl_cuttable),
    .sl_state                (sl_state),
    .sl_entry                (sl_entry),
    .sl_store_valid          (sl_store_valid),
    .sl_store                (sl_store),
    .fin_valid               (fin_valid),
    .fin_entry               (fin_entry),
    .fin_store_valid         (fin_store_valid),
    .fin_store               (fin_store),
    .fin_hold                (fin_hold),
    .fin_cut                 (fin_cut),
    .store_busy_reg          (u_store.store_busy_reg),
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
    .head_ready              (head_ready),
    .fq_status_reg           (u_front.status_reg),
    .rel_valid_reg           (u_store.rel_valid_reg),
    .rel_done_reg            (rel_done_reg),
    .size_map                (u_queue.size_map),
    .watched_pick            (zone_bind[`WP_TU_SEQ_W-1:0])
);
