// Scheduler order queue
`include "wp_defs.vh"

module wp_sched_queue #(
    parameter integer QW = 4,
    parameter integer NS = 4,
    parameter integer RUN_W = 16
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         flush,
    input  wire                         gate,
    input  wire                         create,
    input  wire                         create_run,
    input  wire                         create_waits,
    input  wire [     `WP_TU_SEQ_W-1:0] create_seq,
    input  wire                         create_size,
    input  wire                         run_add,
    input  wire                         release_take,
    input  wire [               QW-1:0] fe_entry,
    input  wire                         fe_done,
    input  wire                         fe_nosync,
    input  wire                         fe_trunc,
    input  wire                         fe_pend,
    input  wire                         fe_backup,
    input  wire                         fe_ta,
    input  wire                         fe_drop,
    input  wire                         fe_run_done,
    input  wire [               NS-1:0] fin_valid,
    input  wire [            NS*QW-1:0] fin_entry,
    input  wire [     NS*`WP_OUT_W-1:0] fin_outcome,
    input  wire [               NS-1:0] fin_cut,
    input  wire [               NS-1:0] fin_retry,
    input  wire [               NS-1:0] fin_hold,
    input  wire [ NS*`WP_TU_GLOB_W-1:0] fin_glob,
    input  wire [  NS*`WP_TU_LOC_W-1:0] fin_loc,
    input  wire [NS*`WP_TU_UNSAT_W-1:0] fin_unsat,
    input  wire [               NS-1:0] fin_store_valid,
    input  wire [   NS*`WP_STORE_W-1:0] fin_store,
    input  wire                         retry,
    input  wire                         release_held,
    output wire [                 QW:0] used,
    output wire [               QW-1:0] head,
    output wire [               QW-1:0] tail,
    output wire                         fe_entry_done,
    output wire                         run_open,
    output wire                         head_ready,
    output wire                         head_held,
    output wire                         head_zero,
    output wire [      `WP_STORE_W-1:0] head_store,
    output wire                         head_size,
    output wire [     `WP_TU_SEQ_W-1:0] head_seq,
    output reg  [      `WP_TUSER_W-1:0] head_status
);

  localparam integer QD = 1 << QW;
  localparam [RUN_W-1:0] RUN_MAX = {RUN_W{1'b1}};
  localparam integer SEQ_W = `WP_TU_SEQ_W;
  localparam integer GW = `WP_TU_GLOB_W;
  localparam integer LW = `WP_TU_LOC_W;
  localparam integer UW = `WP_TU_UNSAT_W;
  localparam integer OW = `WP_OUT_W;
  localparam integer STW = `WP_STORE_W;
  localparam integer QSIZE = 1 << `WP_TU_SEQ_W;

  integer             i;
  integer             s;

  reg     [     QW:0] head_reg;
  reg     [     QW:0] tail_reg;
  reg     [   QD-1:0] e_run;
  reg     [RUN_W-1:0] e_count                                         [0:QD-1];
  reg     [RUN_W-1:0] e_flushed                                       [0:QD-1];
  reg     [RUN_W-1:0] e_ended                                         [0:QD-1];
  reg     [SEQ_W-1:0] e_seq                                           [0:QD-1];
  reg     [   QD-1:0] e_size;
  reg     [   QD-1:0] e_fe_seen;
  reg     [   QD-1:0] e_done;
  reg     [   QD-1:0] e_hold;
  reg     [   QD-1:0] e_store_valid;
  reg     [  STW-1:0] e_store                                         [0:QD-1];
  reg     [   OW-1:0] e_outcome                                       [0:QD-1];
  reg     [   QD-1:0] e_cut;
  reg     [   QD-1:0] e_backup;
  reg     [   QD-1:0] e_ta;
  reg     [   QD-1:0] e_retry;
  reg     [   GW-1:0] e_glob                                          [0:QD-1];
  reg     [   LW-1:0] e_loc                                           [0:QD-1];
  reg     [   UW-1:0] e_unsat                                         [0:QD-1];

  wire    [   QW-1:0] newest = tail - 1'b1;
  wire                empty = used == {(QW + 1) {1'b0}};
  wire    [RUN_W-1:0] head_count_next;
  wire    [RUN_W-1:0] head_ended_next;
  wire                head_retire;
  wire                head_flushed = e_flushed[head] != {RUN_W{1'b0}};
  reg     [QSIZE-1:0] size_map;

  assign used = tail_reg - head_reg;
  assign head = head_reg[QW-1:0];
  assign tail = tail_reg[QW-1:0];
  assign fe_entry_done = e_done[fe_entry];

  // Describe the newest run for merging
  assign run_open = !empty && e_run[newest] && e_count[newest] != RUN_MAX;

  // Describe the head for release and commands
  assign head_ready = !empty && (e_run[head] ? e_ended[head] != {RUN_W{1'b0}} :
      e_done[head] && e_fe_seen[head] && !e_hold[head]);
  assign head_held = !empty && !e_run[head] && e_done[head] && e_hold[head] && e_fe_seen[head];
  assign head_zero = e_run[head] || !e_store_valid[head];
  assign head_store = e_store[head];
  assign head_size = e_run[head] ? size_map[e_seq[head]] : e_size[head];
  assign head_seq = e_seq[head];

  always @(*) begin
    head_status = {`WP_TUSER_W{1'b0}};
    head_status[`WP_TU_OUT_LSB+:OW] = e_outcome[head];
    if (e_run[head]) begin
      head_status[`WP_TU_OUT_LSB+:OW] = head_flushed ? `WP_OUT_FLUSHED : `WP_OUT_OVERRUN;
    end
    head_status[`WP_TU_CUT_BIT] = e_cut[head];
    head_status[`WP_TU_BACKUP_BIT] = e_backup[head] && !e_run[head];
    head_status[`WP_TU_TA_BIT] = e_ta[head] && !e_run[head];
    head_status[`WP_TU_RETRY_BIT] = e_retry[head];
    head_status[`WP_TU_SEQ_LSB+:SEQ_W] = e_seq[head];
    head_status[`WP_TU_GLOB_LSB+:GW] = e_glob[head];
    head_status[`WP_TU_LOC_LSB+:LW] = e_loc[head];
    head_status[`WP_TU_UNSAT_LSB+:UW] = e_unsat[head];
  end

  // Retire the head once its last sector is taken
  assign head_count_next = e_count[head] - {{(RUN_W - 1) {1'b0}}, release_take} +
      {{(RUN_W - 1) {1'b0}}, run_add && newest == head};
  assign head_ended_next = e_ended[head] - {{(RUN_W - 1) {1'b0}}, release_take} +
      {{(RUN_W - 1) {1'b0}}, fe_run_done && fe_entry == head};
  assign head_retire = release_take && (!e_run[head] || head_count_next == {RUN_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {(QW + 1) {1'b0}};
      tail_reg <= {(QW + 1) {1'b0}};
    end else begin
      head_reg <= head_reg + {{QW{1'b0}}, head_retire};
      tail_reg <= tail_reg + {{QW{1'b0}}, create};
    end
  end

  // Record the sector size of every read gate by its sequence number
  always @(posedge clk) begin
    if (gate) size_map[create_seq] <= create_size;
  end

  // Update the entries
  always @(posedge clk) begin
    if (!rst_n) begin
      e_run         <= {QD{1'b0}};
      e_fe_seen     <= {QD{1'b0}};
      e_done        <= {QD{1'b0}};
      e_hold        <= {QD{1'b0}};
      e_store_valid <= {QD{1'b0}};
    end else begin
      for (i = 0; i < QD; i = i + 1) begin
        if (fe_done && fe_entry == i[QW-1:0]) begin
          e_fe_seen[i] <= 1'b1;
          e_backup[i]  <= fe_backup;
          e_ta[i]      <= fe_ta;
        end

        if (flush) begin
          e_outcome[i]     <= `WP_OUT_FLUSHED;
          e_done[i]        <= 1'b1;
          e_hold[i]        <= 1'b0;
          e_store_valid[i] <= 1'b0;
          e_cut[i]         <= 1'b0;
          e_retry[i]       <= 1'b0;
          e_glob[i]        <= {GW{1'b0}};
          e_loc[i]         <= {LW{1'b0}};
          e_unsat[i]       <= {UW{1'b0}};
        end else begin
          // Record outcomes seen by the front end
          if (fe_done && fe_entry == i[QW-1:0] && !e_done[i]) begin
            if (fe_nosync) begin
              e_done[i]    <= 1'b1;
              e_outcome[i] <= `WP_OUT_NOSYNC;
            end else if (fe_pend) begin
              e_done[i]    <= 1'b1;
              e_outcome[i] <= fe_trunc ? `WP_OUT_TRUNC : `WP_OUT_OVERRUN;
            end
          end
          if (fe_drop && fe_entry == i[QW-1:0]) begin
            e_done[i]    <= 1'b1;
            e_outcome[i] <= `WP_OUT_OVERRUN;
          end

          // Record the end of processing
          for (s = 0; s < NS; s = s + 1) begin
            if (fin_valid[s] && fin_entry[s*QW+:QW] == i[QW-1:0]) begin
              e_done[i]        <= 1'b1;
              e_outcome[i]     <= fin_outcome[s*OW+:OW];
              e_cut[i]         <= fin_cut[s];
              e_retry[i]       <= fin_retry[s];
              e_hold[i]        <= fin_hold[s];
              e_glob[i]        <= fin_glob[s*GW+:GW];
              e_loc[i]         <= fin_loc[s*LW+:LW];
              e_unsat[i]       <= fin_unsat[s*UW+:UW];
              e_store_valid[i] <= fin_store_valid[s];
              e_store[i]       <= fin_store[s*STW+:STW];
            end
          end

          // Apply firmware commands to the held sector
          if (retry && head == i[QW-1:0]) begin
            e_done[i]  <= 1'b0;
            e_hold[i]  <= 1'b0;
            e_retry[i] <= 1'b1;
          end
          if (release_held && head == i[QW-1:0]) e_hold[i] <= 1'b0;
        end

        // Count overruns on a run and step it as it leaves
        if (head == i[QW-1:0] && e_run[i]) begin
          e_count[i] <= head_count_next;
          if (release_take) e_seq[i] <= e_seq[i] + 1'b1;
        end else if (run_add && newest == i[QW-1:0]) begin
          e_count[i] <= e_count[i] + 1'b1;
        end

        // Count the sectors of a run that the front end has ended
        if (head == i[QW-1:0] && e_run[i]) begin
          e_ended[i] <= head_ended_next;
        end else if (fe_run_done && fe_entry == i[QW-1:0]) begin
          e_ended[i] <= e_ended[i] + 1'b1;
        end

        // Keep the flushed sectors of a run ahead of later overruns
        if (flush) begin
          e_flushed[i] <= e_run[i] ? e_count[i] : {RUN_W{1'b0}};
        end else if (head == i[QW-1:0] && release_take && head_flushed) begin
          e_flushed[i] <= e_flushed[i] - 1'b1;
        end

        // Open a new entry at the tail
        if (create && tail == i[QW-1:0]) begin
          e_run[i]         <= create_run;
          e_count[i]       <= {{(RUN_W - 1) {1'b0}}, 1'b1};
          e_flushed[i]     <= {RUN_W{1'b0}};
          e_ended[i]       <= {RUN_W{1'b0}};
          e_seq[i]         <= create_seq;
          e_size[i]        <= create_size;
          e_fe_seen[i]     <= 1'b0;
          e_done[i]        <= create_run || !create_waits;
          e_hold[i]        <= 1'b0;
          e_store_valid[i] <= 1'b0;
          e_outcome[i]     <= create_waits ? `WP_OUT_GOOD : `WP_OUT_OVERRUN;
          e_cut[i]         <= 1'b0;
          e_backup[i]      <= 1'b0;
          e_ta[i]          <= 1'b0;
          e_retry[i]       <= 1'b0;
          e_glob[i]        <= {GW{1'b0}};
          e_loc[i]         <= {LW{1'b0}};
          e_unsat[i]       <= {UW{1'b0}};
        end
      end
    end
  end

endmodule
