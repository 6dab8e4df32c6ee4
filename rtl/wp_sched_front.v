// Scheduler front-end tracking
`include "wp_defs.vh"

module wp_sched_front #(
    parameter integer QW   = 4,
    parameter integer NS   = `WP_SLOTS,
    parameter integer FQ_W = 3
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             flush,
    input  wire                             gate,
    input  wire                             gate_admit,
    input  wire                             gate_run,
    input  wire [                   QW-1:0] gate_entry,
    input  wire                             fe_beat_valid,
    input  wire [       `WP_BEAT_IDX_W-1:0] fe_beat_index,
    input  wire                             fe_beat_last,
    input  wire                             fe_done_valid,
    input  wire [          `WP_FE_ST_W-1:0] fe_done_status,
    input  wire                             fe_done_backup,
    input  wire                             fe_done_ta,
    input  wire [                   NS-1:0] slot_filling,
    input  wire [                NS*QW-1:0] slot_entry,
    input  wire [                   NS-1:0] slot_alloc,
    input  wire                             entry_done,
    output wire [                   QW-1:0] fe_entry,
    output wire                             fe_sector,
    output wire                             done_seen,
    output wire                             done_sector,
    output wire                             done_run,
    output wire [          `WP_FE_ST_W-1:0] done_status,
    output wire                             done_backup,
    output wire                             done_ta,
    output wire                             beat_valid,
    output wire                             beat_en,
    output wire [           `WP_SLOT_W-1:0] beat_slot,
    output wire [NS*(`WP_WORD_IDX_W+1)-1:0] slot_words,
    output wire                             fe_wr_en,
    output wire [           `WP_SLOT_W-1:0] fe_wr_slot
);

  localparam integer FQ_D = 1 << FQ_W;
  localparam integer SW = `WP_SLOT_W;
  localparam integer WCW = `WP_WORD_IDX_W + 1;

  integer                      s;

  // Register the front-end reports
  reg                          done_reg;
  reg     [   `WP_FE_ST_W-1:0] status_reg;
  reg                          backup_reg;
  reg                          ta_reg;
  reg                          beat_valid_reg;
  reg                          beat_end_reg;
  reg     [`WP_WORD_IDX_W-1:0] beat_word_reg;
  reg                          beat_en_reg;
  reg     [            SW-1:0] beat_slot_reg;
  reg                          wr_en_reg;
  reg     [            SW-1:0] wr_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg       <= 1'b0;
      beat_valid_reg <= 1'b0;
    end else begin
      done_reg       <= fe_done_valid;
      beat_valid_reg <= fe_beat_valid;
    end
  end

  always @(posedge clk) begin
    if (fe_done_valid) begin
      status_reg <= fe_done_status;
      backup_reg <= fe_done_backup;
      ta_reg     <= fe_done_ta;
    end
    if (fe_beat_valid) begin
      beat_end_reg  <= fe_beat_index[2:0] == 3'd7 || fe_beat_last;
      beat_word_reg <= fe_beat_index[`WP_BEAT_IDX_W-1:3];
      beat_en_reg   <= wr_en_reg && !slot_alloc[wr_slot_reg];
      beat_slot_reg <= wr_slot_reg;
    end
  end

  // Read gates waiting for their end status
  reg  [  QW-1:0] fq_entry                                              [0:FQ_D-1];
  reg  [FQ_D-1:0] fq_ignore;
  reg  [FQ_D-1:0] fq_run;
  reg  [  FQ_W:0] fq_head_reg;
  reg  [  FQ_W:0] fq_tail_reg;
  wire            fq_empty = fq_head_reg == fq_tail_reg;
  wire            fe_ignore = fq_ignore[fq_head_reg[FQ_W-1:0]];
  wire            done = done_reg && !fq_empty;
  wire            fq_full = (fq_tail_reg - fq_head_reg) == FQ_D[FQ_W:0];

  assign fe_entry  = fq_entry[fq_head_reg[FQ_W-1:0]];
  assign fe_sector = !fq_empty && !fe_ignore;

  always @(posedge clk) begin
    if (!rst_n) begin
      fq_head_reg <= {(FQ_W + 1) {1'b0}};
      fq_tail_reg <= {(FQ_W + 1) {1'b0}};
    end else begin
      fq_head_reg <= fq_head_reg + {{FQ_W{1'b0}}, done};
      fq_tail_reg <= fq_tail_reg + {{FQ_W{1'b0}}, gate && !fq_full};
    end
  end

  // Point a gate that joins a run at the run's entry, which counts its end status
  always @(posedge clk) begin
    if (gate && !fq_full) begin
      fq_entry[fq_tail_reg[FQ_W-1:0]]  <= gate_entry;
      fq_ignore[fq_tail_reg[FQ_W-1:0]] <= !gate_admit;
      fq_run[fq_tail_reg[FQ_W-1:0]]    <= gate_run;
    end
  end

  // Count the words written to each slot
  reg [NS*WCW-1:0] slot_words_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      slot_words_reg <= {NS * WCW{1'b0}};
    end else begin
      for (s = 0; s < NS; s = s + 1) begin
        if (slot_alloc[s]) begin
          slot_words_reg[s*WCW+:WCW] <= {WCW{1'b0}};
        end else if (beat_valid_reg && beat_en_reg && beat_end_reg &&
                     beat_slot_reg == s[SW-1:0]) begin
          slot_words_reg[s*WCW+:WCW] <= {1'b0, beat_word_reg} + 1'b1;
        end
      end
    end
  end

  // Steer front-end beats to the receiving slot
  reg          slot_found;
  reg [SW-1:0] slot_pick;

  always @(*) begin
    slot_found = 1'b0;
    slot_pick  = {SW{1'b0}};
    for (s = 0; s < NS; s = s + 1) begin
      if (slot_filling[s] && slot_entry[s*QW+:QW] == fe_entry) begin
        slot_found = 1'b1;
        slot_pick  = s[SW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_en_reg   <= 1'b0;
      wr_slot_reg <= {SW{1'b0}};
    end else begin
      wr_en_reg   <= fe_sector && slot_found && !entry_done && !flush;
      wr_slot_reg <= slot_pick;
    end
  end

  assign done_seen   = done_reg;
  assign done_sector = done && !fe_ignore;
  assign done_run    = done && fq_run[fq_head_reg[FQ_W-1:0]];
  assign done_status = status_reg;
  assign done_backup = backup_reg;
  assign done_ta     = ta_reg;
  assign beat_valid  = beat_valid_reg;
  assign beat_en     = beat_en_reg;
  assign beat_slot   = beat_slot_reg;
  assign slot_words  = slot_words_reg;
  assign fe_wr_en    = wr_en_reg;
  assign fe_wr_slot  = wr_slot_reg;

endmodule
