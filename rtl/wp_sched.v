// Iteration scheduler
`include "wp_defs.vh"

module wp_sched #(
    parameter integer QW = 4,
    parameter integer NS = `WP_SLOTS,
    parameter integer NST = `WP_STORES,
    parameter integer FQ_W = 3,
    parameter integer RUN_W = 16
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             rgate,
    input  wire [           `WP_BIND_W-1:0] zone_bind,
    input  wire [           `WP_TUNE_W-1:0] retry_tune,
    input  wire                             hold_en,
    input  wire                             dp_flush,
    input  wire                             sch_cmd_valid,
    input  wire [           `WP_SCMD_W-1:0] sch_cmd_op,
    output wire                             sch_cmd_done,
    output wire                             sch_cmd_ok,
    output wire                             sch_held,
    output wire [         `WP_TU_SEQ_W-1:0] sch_held_seq,
    output wire                             sch_busy,
    output wire [                      5:0] bank_use,
    output wire [            `WP_IRQ_W-1:0] sch_events,
    input  wire                             fe_beat_valid,
    input  wire [       `WP_BEAT_IDX_W-1:0] fe_beat_index,
    input  wire                             fe_beat_last,
    input  wire                             fe_done_valid,
    input  wire [          `WP_FE_ST_W-1:0] fe_done_status,
    input  wire                             fe_done_backup,
    input  wire                             fe_done_ta,
    input  wire                             fe_lead,
    output wire                             fe_wr_en,
    output wire [           `WP_SLOT_W-1:0] fe_wr_slot,
    output wire                             job_valid,
    input  wire                             job_ready,
    output wire [           `WP_SLOT_W-1:0] job_slot,
    output wire [         `WP_TU_SEQ_W-1:0] job_seq,
    output wire                             job_first,
    output wire [           `WP_BIND_W-1:0] job_bind,
    output wire [NS*(`WP_WORD_IDX_W+1)-1:0] slot_words,
    output wire                             res_active,
    output wire [           `WP_SLOT_W-1:0] res_slot,
    output wire [                     15:0] res_cycles,
    output wire                             det_cancel,
    output wire [           `WP_SLOT_W-1:0] det_cancel_slot,
    input  wire                             det_cancel_done,
    input  wire                             job_done_valid,
    input  wire [           `WP_SLOT_W-1:0] job_done_slot,
    output wire                             dec_start_valid,
    input  wire                             dec_start_ready,
    output wire [           `WP_SLOT_W-1:0] dec_slot,
    output wire [          `WP_STORE_W-1:0] dec_store,
    output wire [           `WP_BIND_W-1:0] dec_bind,
    output wire                             dec_stop,
    input  wire                             dec_done_valid,
    input  wire                             dec_done_conv,
    input  wire [         `WP_TU_LOC_W-1:0] dec_done_iters,
    input  wire [       `WP_TU_UNSAT_W-1:0] dec_done_unsat,
    input  wire [                     15:0] dec_iter_cycles,
    output wire                             rel_valid,
    input  wire                             rel_ready,
    output wire [          `WP_STORE_W-1:0] rel_store,
    output wire                             rel_zero,
    output wire [           `WP_BIND_W-1:0] rel_bind,
    output wire [          `WP_TUSER_W-1:0] rel_status,
    input  wire                             rel_done,
    input  wire [            `WP_OUT_W-1:0] rel_outcome,
    output wire                             met_sec_valid,
    output wire [        `WP_TU_GLOB_W-1:0] met_sec_glob,
    output wire [         `WP_TU_LOC_W-1:0] met_sec_loc,
    output wire                             met_sec_fail,
    output wire                             met_sec_cut,
    output wire                             met_sec_overrun,
    output wire [       `WP_TU_UNSAT_W-1:0] met_sec_unsat
);


  // Keep the last quarter of the queue for overrun runs
  localparam [QW:0] QUEUE_FULL = {1'b1, {QW{1'b0}}};
  localparam [QW:0] ADMIT_LIMIT = QUEUE_FULL - (QUEUE_FULL >> 2);
  localparam integer SW = `WP_SLOT_W;
  localparam integer STW = `WP_STORE_W;
  localparam integer BW = `WP_BIND_W;
  localparam integer FMT_W = `WP_B_TUNE_LSB;
  localparam integer SEQ_W = `WP_TU_SEQ_W;
  localparam integer GW = `WP_TU_GLOB_W;
  localparam integer LW = `WP_TU_LOC_W;
  localparam integer UW = `WP_TU_UNSAT_W;
  localparam integer OW = `WP_OUT_W;

  integer s;
  genvar g;

  // Register the inputs
  reg                  rgate_reg;
  reg                  gate_edge_reg;
  reg [        BW-1:0] gate_bind_reg;
  reg                  fe_lead_reg;
  reg                  job_done_reg;
  reg [        SW-1:0] job_done_slot_reg;
  reg                  cancel_done_reg;
  reg                  dec_done_reg;
  reg                  dec_conv_reg;
  reg [        LW-1:0] dec_iters_reg;
  reg [        UW-1:0] dec_unsat_reg;
  reg                  rel_done_reg;
  reg                  rel_fail_reg;
  reg                  cmd_reg;
  reg [`WP_SCMD_W-1:0] cmd_op_reg;
  reg [`WP_TUNE_W-1:0] retry_tune_reg;
  reg                  flush_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rgate_reg       <= 1'b0;
      gate_edge_reg   <= 1'b0;
      fe_lead_reg     <= 1'b0;
      job_done_reg    <= 1'b0;
      cancel_done_reg <= 1'b0;
      dec_done_reg    <= 1'b0;
      rel_done_reg    <= 1'b0;
      rel_fail_reg    <= 1'b0;
      cmd_reg         <= 1'b0;
      flush_reg       <= 1'b0;
    end else begin
      rgate_reg       <= rgate;
      gate_edge_reg   <= rgate && !rgate_reg;
      fe_lead_reg     <= fe_lead;
      job_done_reg    <= job_done_valid;
      cancel_done_reg <= det_cancel_done;
      dec_done_reg    <= dec_done_valid;
      rel_done_reg    <= rel_done;
      // Take FAIL from the TLAST beat, because a flush can turn the packet in
      // the release to flushed after its hand-over
      rel_fail_reg    <= rel_outcome != `WP_OUT_GOOD;
      cmd_reg         <= sch_cmd_valid;
      flush_reg       <= dp_flush;
    end
  end

  // Take the binding in the cycle of the gate edge
  always @(posedge clk) begin
    if (rgate && !rgate_reg) gate_bind_reg <= zone_bind;
    if (job_done_valid) job_done_slot_reg <= job_done_slot;
    if (dec_done_valid) begin
      dec_conv_reg  <= dec_done_conv;
      dec_iters_reg <= dec_done_iters;
      dec_unsat_reg <= dec_done_unsat;
    end
    if (sch_cmd_valid) begin
      cmd_op_reg     <= sch_cmd_op;
      retry_tune_reg <= retry_tune;
    end
  end

  // Order queue
  wire [           QW:0] used;
  wire [         QW-1:0] head;
  wire [         QW-1:0] tail;
  wire                   fe_entry_done;
  wire                   run_open;
  wire                   head_ready;
  wire                   head_held;
  wire                   head_zero;
  wire [        STW-1:0] head_store;
  wire                   head_size;
  wire [      SEQ_W-1:0] head_seq;
  wire [`WP_TUSER_W-1:0] head_status;

  // Front-end sector and its reports
  wire [         QW-1:0] fe_entry;
  wire                   fe_sector;
  wire                   fe_done_seen;
  wire                   fd_sector;
  wire                   fd_run;
  wire [`WP_FE_ST_W-1:0] fe_status;
  wire                   fe_backup;
  wire                   fe_ta;
  wire                   beat_valid;
  wire                   beat_en;
  wire [         SW-1:0] beat_slot;

  // Sector waiting for a slot
  reg                    pend_valid_reg;
  reg  [         QW-1:0] pend_entry_reg;
  reg  [      SEQ_W-1:0] pend_seq_reg;
  reg  [         BW-1:0] pend_bind_reg;
  reg  [      SEQ_W-1:0] seq_reg;

  // Slot outputs
  wire [       NS*4-1:0] sl_state;
  wire [      NS*QW-1:0] sl_entry;
  wire [   NS*SEQ_W-1:0] sl_seq;
  wire [      NS*BW-1:0] sl_bind;
  wire [         NS-1:0] sl_first;
  wire [         NS-1:0] sl_cutting;
  wire [         NS-1:0] sl_cuttable;
  wire [         NS-1:0] sl_last;
  wire [         NS-1:0] sl_store_valid;
  wire [     NS*STW-1:0] sl_store;
  wire [         NS-1:0] fin_valid;
  wire [      NS*QW-1:0] fin_entry;
  wire [      NS*OW-1:0] fin_outcome;
  wire [         NS-1:0] fin_cut;
  wire [         NS-1:0] fin_retry;
  wire [         NS-1:0] fin_hold;
  wire [      NS*GW-1:0] fin_glob;
  wire [      NS*LW-1:0] fin_loc;
  wire [      NS*UW-1:0] fin_unsat;
  wire [         NS-1:0] fin_store_valid;
  wire [     NS*STW-1:0] fin_store;

  // Slot inputs
  reg  [         NS-1:0] sl_alloc;
  reg  [         NS-1:0] sl_first_beat;
  reg  [         NS-1:0] sl_drop;
  reg  [         NS-1:0] sl_fe_done;
  reg  [         NS-1:0] sl_nosync;
  reg  [         NS-1:0] sl_trunc;
  reg  [         NS-1:0] sl_cut;
  reg  [         NS-1:0] sl_job_offer;
  reg  [         NS-1:0] sl_job_accept;
  reg  [         NS-1:0] sl_job_done;
  reg  [         NS-1:0] sl_cancel_issue;
  reg  [         NS-1:0] sl_cancel_done;
  reg  [         NS-1:0] sl_dec_offer;
  reg  [         NS-1:0] sl_dec_accept;
  reg  [         NS-1:0] sl_dec_done;
  reg  [         NS-1:0] sl_retry;
  reg  [         NS-1:0] sl_release;

  // Slot status and picks
  wire [         NS-1:0] slot_free;
  wire [         NS-1:0] slot_busy;
  wire [         NS-1:0] slot_filling;
  wire [           SW:0] free_pick;
  wire [           SW:0] held_pick;
  wire [           SW:0] cut_pick;
  wire [           SW:0] job_pick;
  wire [           SW:0] cancel_pick;
  wire [           SW:0] dec_pick;
  wire [           SW:0] oldest_busy;

  // Decision stores and release
  wire [        NST-1:0] store_busy;
  wire [        STW-1:0] free_stores;
  wire [          STW:0] store_pick;
  wire [  NST*FMT_W-1:0] store_fmt_all;
  wire                   rel_take;
  wire                   rel_busy;

  // Offers and handshakes
  reg job_valid_reg;
  reg [SW-1:0] job_slot_reg;
  reg [SEQ_W-1:0] job_seq_reg;
  reg job_first_reg;
  reg [BW-1:0] job_bind_reg;
  reg dec_valid_reg;
  reg [SW-1:0] dec_slot_reg;
  reg [STW-1:0] dec_store_reg;
  reg [BW-1:0] dec_bind_reg;
  reg dec_busy_reg;
  reg [SW-1:0] dec_busy_slot_reg;
  reg cancel_wait_reg;
  reg [SW-1:0] cancel_slot_reg;
  reg cancel_pulse_reg;

  wire offer_block = dp_flush || flush_reg;
  wire job_take = job_valid_reg && !offer_block && job_ready;
  wire dec_take = dec_valid_reg && !offer_block && dec_start_ready;

  // Front-end end status
  wire fd_nosync = fe_status == `WP_FE_ST_NOSYNC;
  wire fd_trunc = fe_status == `WP_FE_ST_TRUNC;
  wire fd_pend = fd_sector && pend_valid_reg && pend_entry_reg == fe_entry;

  // A beat that found no slot makes its sector an overrun
  wire beat_drop = beat_valid && !beat_en && fe_sector && !fe_entry_done && !flush_reg;
  wire drop_pend = beat_drop && pend_valid_reg && pend_entry_reg == fe_entry;

  // Give a free slot to the waiting sector
  wire pend_alloc = pend_valid_reg && free_pick[SW] && !fd_pend && !drop_pend && !flush_reg;

  // Admit a new sector at the gate edge
  wire gate_admit = gate_edge_reg && used < ADMIT_LIMIT;
  wire pend_room = !pend_valid_reg || pend_alloc || fd_pend || drop_pend || flush_reg;
  wire gate_park = gate_admit && pend_room;
  wire gate_over = gate_edge_reg && !gate_admit;
  wire run_merge = gate_over && run_open;
  wire run_new = gate_over && !run_open && used != QUEUE_FULL;
  wire entry_create = gate_admit || run_new;
  wire gate_run = run_new || run_merge;
  wire [QW-1:0] gate_entry = run_merge ? tail - 1'b1 : tail;

  // Held sector at the head
  wire cmd_ok = head_held && held_pick[SW] && !flush_reg;
  wire retry_go = cmd_reg && cmd_ok && cmd_op_reg == `WP_SCMD_RETRY;
  wire release_go = cmd_reg && cmd_ok && cmd_op_reg == `WP_SCMD_RELEASE;

  // Cut the oldest unheld sector when every slot is taken
  wire cut_go = fe_lead_reg && !flush_reg && !(|slot_free) && !(|sl_cutting) && cut_pick[SW];

  // Detector jobs, cancels and decodes
  wire job_load = (!job_valid_reg || job_take) && job_pick[SW] && !flush_reg;
  wire cancel_issue = !cancel_wait_reg && cancel_pick[SW] && !offer_block;
  wire dec_load = !dec_valid_reg && !dec_busy_reg && dec_pick[SW] && !flush_reg;
  wire dec_new_store = dec_load && !sl_store_valid[dec_pick[SW-1:0]] && store_pick[STW];

  wp_sched_pick #(
      .QW(QW),
      .NS(NS)
  ) u_pick (
      .sl_state      (sl_state),
      .sl_entry      (sl_entry),
      .sl_store_valid(sl_store_valid),
      .sl_cuttable   (sl_cuttable),
      .head          (head),
      .free_stores   (free_stores),
      .slot_free     (slot_free),
      .slot_busy     (slot_busy),
      .slot_filling  (slot_filling),
      .free_pick     (free_pick),
      .held_pick     (held_pick),
      .cut_pick      (cut_pick),
      .job_pick      (job_pick),
      .cancel_pick   (cancel_pick),
      .dec_pick      (dec_pick),
      .oldest_busy   (oldest_busy)
  );

  // Drive the slot inputs
  always @(*) begin
    for (s = 0; s < NS; s = s + 1) begin
      sl_alloc[s] = pend_alloc && free_pick[SW-1:0] == s[SW-1:0];
      sl_first_beat[s] = beat_valid && beat_en && beat_slot == s[SW-1:0];
      sl_drop[s] = beat_drop && sl_entry[s*QW+:QW] == fe_entry;
      sl_fe_done[s] = fd_sector && slot_busy[s] && sl_entry[s*QW+:QW] == fe_entry;
      sl_nosync[s] = sl_fe_done[s] && fd_nosync;
      sl_trunc[s] = sl_fe_done[s] && fd_trunc;
      sl_cut[s] = cut_go && cut_pick[SW-1:0] == s[SW-1:0];
      sl_job_offer[s] = job_load && job_pick[SW-1:0] == s[SW-1:0];
      sl_job_accept[s] = job_take && job_slot_reg == s[SW-1:0];
      sl_job_done[s] = job_done_reg && job_done_slot_reg == s[SW-1:0];
      sl_cancel_issue[s] = cancel_issue && cancel_pick[SW-1:0] == s[SW-1:0];
      sl_cancel_done[s] = cancel_done_reg && cancel_wait_reg && cancel_slot_reg == s[SW-1:0];
      sl_dec_offer[s] = dec_load && dec_pick[SW-1:0] == s[SW-1:0];
      sl_dec_accept[s] = dec_take && dec_slot_reg == s[SW-1:0];
      sl_dec_done[s] = dec_done_reg && dec_busy_reg && dec_busy_slot_reg == s[SW-1:0];
      sl_retry[s] = retry_go && held_pick[SW-1:0] == s[SW-1:0];
      sl_release[s] = release_go && held_pick[SW-1:0] == s[SW-1:0];
    end
  end

  generate
    for (g = 0; g < NS; g = g + 1) begin : g_slot
      wp_sched_slot #(
          .ENTRY_W(QW)
      ) u_slot (
          .clk            (clk),
          .rst_n          (rst_n),
          .flush          (flush_reg),
          .hold_en        (hold_en),
          .alloc          (sl_alloc[g]),
          .alloc_entry    (pend_entry_reg),
          .alloc_seq      (pend_seq_reg),
          .alloc_bind     (pend_bind_reg),
          .first_beat     (sl_first_beat[g]),
          .drop           (sl_drop[g]),
          .fe_done        (sl_fe_done[g]),
          .nosync         (sl_nosync[g]),
          .trunc          (sl_trunc[g]),
          .cut            (sl_cut[g]),
          .job_offer      (sl_job_offer[g]),
          .job_accept     (sl_job_accept[g]),
          .job_done       (sl_job_done[g]),
          .cancel_issue   (sl_cancel_issue[g]),
          .cancel_done    (sl_cancel_done[g]),
          .dec_offer      (sl_dec_offer[g]),
          .dec_offer_store(store_pick[STW-1:0]),
          .dec_accept     (sl_dec_accept[g]),
          .dec_done       (sl_dec_done[g]),
          .dec_conv       (dec_conv_reg),
          .dec_iters      (dec_iters_reg),
          .dec_unsat      (dec_unsat_reg),
          .retry          (sl_retry[g]),
          .retry_tune     (retry_tune_reg),
          .release_held   (sl_release[g]),
          .state          (sl_state[g*4+:4]),
          .entry          (sl_entry[g*QW+:QW]),
          .seq            (sl_seq[g*SEQ_W+:SEQ_W]),
          .binding        (sl_bind[g*BW+:BW]),
          .first          (sl_first[g]),
          .cutting        (sl_cutting[g]),
          .cuttable       (sl_cuttable[g]),
          .last_global    (sl_last[g]),
          .store_valid    (sl_store_valid[g]),
          .store          (sl_store[g*STW+:STW]),
          .fin_valid      (fin_valid[g]),
          .fin_entry      (fin_entry[g*QW+:QW]),
          .fin_outcome    (fin_outcome[g*OW+:OW]),
          .fin_cut        (fin_cut[g]),
          .fin_retry      (fin_retry[g]),
          .fin_hold       (fin_hold[g]),
          .fin_glob       (fin_glob[g*GW+:GW]),
          .fin_loc        (fin_loc[g*LW+:LW]),
          .fin_unsat      (fin_unsat[g*UW+:UW]),
          .fin_store_valid(fin_store_valid[g]),
          .fin_store      (fin_store[g*STW+:STW])
      );
    end
  endgenerate

  wp_sched_queue #(
      .QW   (QW),
      .NS   (NS),
      .RUN_W(RUN_W)
  ) u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush_reg),
      .gate           (gate_edge_reg),
      .create         (entry_create),
      .create_run     (run_new),
      .create_waits   (gate_park),
      .create_seq     (seq_reg),
      .create_size    (gate_bind_reg[`WP_B_SIZE4K_BIT]),
      .run_add        (run_merge),
      .release_take   (rel_take),
      .fe_entry       (fe_entry),
      .fe_done        (fd_sector),
      .fe_nosync      (fd_nosync),
      .fe_trunc       (fd_trunc),
      .fe_pend        (fd_pend),
      .fe_backup      (fe_backup),
      .fe_ta          (fe_ta),
      .fe_drop        (beat_drop),
      .fe_run_done    (fd_run),
      .fin_valid      (fin_valid),
      .fin_entry      (fin_entry),
      .fin_outcome    (fin_outcome),
      .fin_cut        (fin_cut),
      .fin_retry      (fin_retry),
      .fin_hold       (fin_hold),
      .fin_glob       (fin_glob),
      .fin_loc        (fin_loc),
      .fin_unsat      (fin_unsat),
      .fin_store_valid(fin_store_valid),
      .fin_store      (fin_store),
      .retry          (retry_go),
      .release_held   (release_go),
      .used           (used),
      .head           (head),
      .tail           (tail),
      .fe_entry_done  (fe_entry_done),
      .run_open       (run_open),
      .head_ready     (head_ready),
      .head_held      (head_held),
      .head_zero      (head_zero),
      .head_store     (head_store),
      .head_size      (head_size),
      .head_seq       (head_seq),
      .head_status    (head_status)
  );

  // Advance the sequence number
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_reg <= {SEQ_W{1'b0}};
    end else begin
      seq_reg <= seq_reg + {{(SEQ_W - 1) {1'b0}}, gate_edge_reg};
    end
  end

  // Park a new sector until a slot is free
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= 1'b0;
    end else if (gate_park) begin
      pend_valid_reg <= 1'b1;
    end else if (pend_alloc || fd_pend || drop_pend || flush_reg) begin
      pend_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (gate_park) begin
      pend_entry_reg <= tail;
      pend_seq_reg   <= seq_reg;
      pend_bind_reg  <= gate_bind_reg;
    end
  end

  // Track the front-end sector
  wp_sched_front #(
      .QW  (QW),
      .NS  (NS),
      .FQ_W(FQ_W)
  ) u_front (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush_reg),
      .gate          (gate_edge_reg),
      .gate_admit    (gate_admit),
      .gate_run      (gate_run),
      .gate_entry    (gate_entry),
      .fe_beat_valid (fe_beat_valid),
      .fe_beat_index (fe_beat_index),
      .fe_beat_last  (fe_beat_last),
      .fe_done_valid (fe_done_valid),
      .fe_done_status(fe_done_status),
      .fe_done_backup(fe_done_backup),
      .fe_done_ta    (fe_done_ta),
      .slot_filling  (slot_filling),
      .slot_entry    (sl_entry),
      .slot_alloc    (sl_alloc),
      .entry_done    (fe_entry_done),
      .fe_entry      (fe_entry),
      .fe_sector     (fe_sector),
      .done_seen     (fe_done_seen),
      .done_sector   (fd_sector),
      .done_run      (fd_run),
      .done_status   (fe_status),
      .done_backup   (fe_backup),
      .done_ta       (fe_ta),
      .beat_valid    (beat_valid),
      .beat_en       (beat_en),
      .beat_slot     (beat_slot),
      .slot_words    (slot_words),
      .fe_wr_en      (fe_wr_en),
      .fe_wr_slot    (fe_wr_slot)
  );

  // Track the decision stores and offer the head to the release
  wp_sched_store #(
      .NST  (NST),
      .FMT_W(FMT_W)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush_reg),
      .offer_block  (offer_block),
      .take_store   (dec_new_store),
      .take_fmt     (sl_bind[dec_pick[SW-1:0]*BW+:FMT_W]),
      .head_ready   (head_ready),
      .head_zero    (head_zero),
      .head_size    (head_size),
      .head_store   (head_store),
      .head_status  (head_status),
      .rel_ready    (rel_ready),
      .rel_done     (rel_done_reg),
      .rel_valid    (rel_valid),
      .rel_store    (rel_store),
      .rel_zero     (rel_zero),
      .rel_bind     (rel_bind),
      .rel_status   (rel_status),
      .rel_take     (rel_take),
      .rel_busy     (rel_busy),
      .store_busy   (store_busy),
      .free_stores  (free_stores),
      .store_pick   (store_pick),
      .store_fmt_all(store_fmt_all)
  );

  // Offer detector jobs
  always @(posedge clk) begin
    if (!rst_n || flush_reg) begin
      job_valid_reg <= 1'b0;
    end else if (job_load) begin
      job_valid_reg <= 1'b1;
    end else if (job_take) begin
      job_valid_reg <= 1'b0;
    end
  end

  // Reset the offer fields as well, so the outputs are known before the first offer
  always @(posedge clk) begin
    if (!rst_n) begin
      job_slot_reg  <= {SW{1'b0}};
      job_seq_reg   <= {SEQ_W{1'b0}};
      job_first_reg <= 1'b0;
      job_bind_reg  <= {BW{1'b0}};
    end else if (job_load) begin
      job_slot_reg  <= job_pick[SW-1:0];
      job_seq_reg   <= sl_seq[job_pick[SW-1:0]*SEQ_W+:SEQ_W];
      job_first_reg <= sl_first[job_pick[SW-1:0]];
      job_bind_reg  <= sl_bind[job_pick[SW-1:0]*BW+:BW];
    end
  end

  assign job_valid = job_valid_reg && !offer_block;
  assign job_slot  = job_slot_reg;
  assign job_seq   = job_seq_reg;
  assign job_first = job_first_reg;
  assign job_bind  = job_bind_reg;

  // Cancel the windows of an aborted pass
  always @(posedge clk) begin
    if (!rst_n || flush_reg) begin
      cancel_wait_reg  <= 1'b0;
      cancel_pulse_reg <= 1'b0;
    end else begin
      cancel_pulse_reg <= cancel_issue;
      if (cancel_issue) begin
        cancel_wait_reg <= 1'b1;
      end else if (cancel_done_reg) begin
        cancel_wait_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cancel_slot_reg <= {SW{1'b0}};
    end else if (cancel_issue) begin
      cancel_slot_reg <= cancel_pick[SW-1:0];
    end
  end

  assign det_cancel      = cancel_pulse_reg;
  assign det_cancel_slot = cancel_slot_reg;

  // Offer decodes
  always @(posedge clk) begin
    if (!rst_n || flush_reg) begin
      dec_valid_reg <= 1'b0;
      dec_busy_reg  <= 1'b0;
    end else begin
      if (dec_load) begin
        dec_valid_reg <= 1'b1;
      end else if (dec_take) begin
        dec_valid_reg <= 1'b0;
      end
      if (dec_take) begin
        dec_busy_reg <= 1'b1;
      end else if (dec_done_reg) begin
        dec_busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_slot_reg      <= {SW{1'b0}};
      dec_store_reg     <= {STW{1'b0}};
      dec_bind_reg      <= {BW{1'b0}};
      dec_busy_slot_reg <= {SW{1'b0}};
    end else begin
      if (dec_load) begin
        dec_slot_reg <= dec_pick[SW-1:0];
        dec_store_reg <= sl_store_valid[dec_pick[SW-1:0]] ?
            sl_store[dec_pick[SW-1:0]*STW+:STW] : store_pick[STW-1:0];
        dec_bind_reg <= sl_bind[dec_pick[SW-1:0]*BW+:BW];
      end
      if (dec_take) dec_busy_slot_reg <= dec_slot_reg;
    end
  end

  // Stop a decode whose sector is cut
  reg dec_stop_reg;

  always @(posedge clk) begin
    if (!rst_n || flush_reg) begin
      dec_stop_reg <= 1'b0;
    end else begin
      dec_stop_reg <= dec_busy_reg && !dec_done_reg && sl_cutting[dec_busy_slot_reg];
    end
  end

  assign dec_start_valid = dec_valid_reg && !offer_block;
  assign dec_slot        = dec_slot_reg;
  assign dec_store       = dec_store_reg;
  assign dec_bind        = dec_bind_reg;
  assign dec_stop        = dec_stop_reg;

  // Reserve engines for the oldest sector's next pass
  wire reserve = dec_busy_reg && oldest_busy[SW] && oldest_busy[SW-1:0] == dec_busy_slot_reg &&
      !sl_cutting[dec_busy_slot_reg] && !sl_last[dec_busy_slot_reg];

  wp_sched_reserve u_reserve (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush_reg),
      .dec_take       (dec_take),
      .dec_done       (dec_done_reg),
      .dec_lbud       (dec_bind_reg[`WP_B_LBUD_LSB+:4]),
      .dec_nb         (dec_bind_reg[`WP_B_NB_LSB+:`WP_NB_W]),
      .dec_iter_cycles(dec_iter_cycles),
      .reserve        (reserve),
      .dec_busy_slot  (dec_busy_slot_reg),
      .res_active     (res_active),
      .res_slot       (res_slot),
      .res_cycles     (res_cycles)
  );

  // Flatten the format records
  reg [NS*FMT_W-1:0] slot_fmt;

  always @(*) begin
    for (s = 0; s < NS; s = s + 1) slot_fmt[s*FMT_W+:FMT_W] = sl_bind[s*BW+:FMT_W];
  end

  // Report status, events and packets
  wire overrun_event = beat_drop || gate_over || (gate_admit && !gate_park) ||
      (fd_pend && !fd_nosync && !fd_trunc);

  wp_sched_report #(
      .NS   (NS),
      .NST  (NST),
      .FMT_W(FMT_W)
  ) u_report (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush_reg),
      .cmd            (cmd_reg),
      .cmd_ok         (cmd_ok),
      .cmd_applied    (retry_go || release_go),
      .head_held      (head_held),
      .head_seq       (head_seq),
      .busy           (used != {(QW + 1) {1'b0}} || rel_busy || pend_valid_reg),
      .slot_used      (~slot_free),
      .slot_fmt       (slot_fmt),
      .store_used     (store_busy),
      .store_fmt      (store_fmt_all),
      .pend_used      (pend_valid_reg),
      .pend_fmt       (pend_bind_reg[FMT_W-1:0]),
      .park           (gate_park),
      .park_fmt       (gate_bind_reg[FMT_W-1:0]),
      .packet_take    (rel_take),
      .packet_glob    (rel_status[`WP_TU_GLOB_LSB+:GW]),
      .packet_loc     (rel_status[`WP_TU_LOC_LSB+:LW]),
      .packet_bad     (rel_status[`WP_TU_OUT_LSB+:OW] != `WP_OUT_GOOD),
      .packet_cut     (rel_status[`WP_TU_CUT_BIT]),
      .packet_overrun (rel_status[`WP_TU_OUT_LSB+:OW] == `WP_OUT_OVERRUN),
      .packet_unsat   (rel_status[`WP_TU_UNSAT_LSB+:UW]),
      .packet_done    (rel_done_reg && rel_busy),
      .packet_fail    (rel_fail_reg),
      .overrun        (overrun_event),
      .nosync         (fe_done_seen && fd_nosync),
      .sch_cmd_done   (sch_cmd_done),
      .sch_cmd_ok     (sch_cmd_ok),
      .sch_held       (sch_held),
      .sch_held_seq   (sch_held_seq),
      .sch_busy       (sch_busy),
      .bank_use       (bank_use),
      .sch_events     (sch_events),
      .met_sec_valid  (met_sec_valid),
      .met_sec_glob   (met_sec_glob),
      .met_sec_loc    (met_sec_loc),
      .met_sec_fail   (met_sec_fail),
      .met_sec_cut    (met_sec_cut),
      .met_sec_overrun(met_sec_overrun),
      .met_sec_unsat  (met_sec_unsat)
  );

endmodule
