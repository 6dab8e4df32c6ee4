// Scheduler working slot
`include "wp_defs.vh"

module wp_sched_slot #(
    parameter integer ENTRY_W = 4
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      flush,
    input  wire                      hold_en,
    input  wire                      alloc,
    input  wire [       ENTRY_W-1:0] alloc_entry,
    input  wire [  `WP_TU_SEQ_W-1:0] alloc_seq,
    input  wire [    `WP_BIND_W-1:0] alloc_bind,
    input  wire                      first_beat,
    input  wire                      drop,
    input  wire                      fe_done,
    input  wire                      nosync,
    input  wire                      trunc,
    input  wire                      cut,
    input  wire                      job_offer,
    input  wire                      job_accept,
    input  wire                      job_done,
    input  wire                      cancel_issue,
    input  wire                      cancel_done,
    input  wire                      dec_offer,
    input  wire [   `WP_STORE_W-1:0] dec_offer_store,
    input  wire                      dec_accept,
    input  wire                      dec_done,
    input  wire                      dec_conv,
    input  wire [  `WP_TU_LOC_W-1:0] dec_iters,
    input  wire [`WP_TU_UNSAT_W-1:0] dec_unsat,
    input  wire                      retry,
    input  wire [    `WP_TUNE_W-1:0] retry_tune,
    input  wire                      release_held,
    output wire [               3:0] state,
    output wire [       ENTRY_W-1:0] entry,
    output wire [  `WP_TU_SEQ_W-1:0] seq,
    output wire [    `WP_BIND_W-1:0] binding,
    output wire                      first,
    output wire                      cutting,
    output wire                      cuttable,
    output wire                      last_global,
    output wire                      store_valid,
    output wire [   `WP_STORE_W-1:0] store,
    output reg                       fin_valid,
    output reg  [       ENTRY_W-1:0] fin_entry,
    output reg  [     `WP_OUT_W-1:0] fin_outcome,
    output reg                       fin_cut,
    output reg                       fin_retry,
    output reg                       fin_hold,
    output reg  [ `WP_TU_GLOB_W-1:0] fin_glob,
    output reg  [  `WP_TU_LOC_W-1:0] fin_loc,
    output reg  [`WP_TU_UNSAT_W-1:0] fin_unsat,
    output reg                       fin_store_valid,
    output reg  [   `WP_STORE_W-1:0] fin_store
);

  localparam [3:0] SL_FREE = 4'd0;
  localparam [3:0] SL_FILL = 4'd1;
  localparam [3:0] SL_WAIT_JOB = 4'd2;
  localparam [3:0] SL_JOB_OFFER = 4'd3;
  localparam [3:0] SL_DETECT = 4'd4;
  localparam [3:0] SL_WAIT_DEC = 4'd5;
  localparam [3:0] SL_DEC_OFFER = 4'd6;
  localparam [3:0] SL_DECODE = 4'd7;
  localparam [3:0] SL_CANCEL_REQ = 4'd8;
  localparam [3:0] SL_CANCEL_WAIT = 4'd9;
  localparam [3:0] SL_HELD = 4'd10;

  localparam integer GW = `WP_TU_GLOB_W;

  reg  [               3:0] state_reg;
  reg  [               3:0] state_next;
  reg  [       ENTRY_W-1:0] entry_reg;
  reg  [  `WP_TU_SEQ_W-1:0] seq_reg;
  reg  [    `WP_BIND_W-1:0] bind_reg;
  reg                       first_reg;
  reg                       first_next;
  reg                       cut_reg;
  reg                       cut_next;
  reg                       trunc_reg;
  reg                       trunc_next;
  reg                       fe_seen_reg;
  reg                       retry_reg;
  reg                       retry_next;
  reg  [            GW-1:0] glob_reg;
  reg  [            GW-1:0] glob_next;
  reg  [  `WP_TU_LOC_W-1:0] loc_reg;
  reg  [  `WP_TU_LOC_W-1:0] loc_next;
  reg  [`WP_TU_UNSAT_W-1:0] unsat_reg;
  reg  [`WP_TU_UNSAT_W-1:0] unsat_next;
  reg                       store_valid_reg;
  reg                       store_valid_next;
  reg  [   `WP_STORE_W-1:0] store_reg;
  reg  [   `WP_STORE_W-1:0] store_next;
  reg                       finish;
  reg                       finish_hold;
  reg  [     `WP_OUT_W-1:0] finish_outcome;
  wire [            GW-1:0] budget;
  wire [            GW-1:0] glob_after;
  reg                       abort;

  // Treat a zero global budget as one
  assign budget = (bind_reg[`WP_B_GBUD_LSB+:GW] == {GW{1'b0}}) ?
      {{(GW - 1) {1'b0}}, 1'b1} : bind_reg[`WP_B_GBUD_LSB+:GW];
  assign glob_after = glob_reg + 1'b1;

  // Step the slot through its global iterations
  always @(*) begin
    state_next       = state_reg;
    first_next       = first_reg;
    cut_next         = cut_reg;
    trunc_next       = trunc_reg;
    retry_next       = retry_reg;
    glob_next        = glob_reg;
    loc_next         = loc_reg;
    unsat_next       = unsat_reg;
    store_valid_next = store_valid_reg;
    store_next       = store_reg;
    finish           = 1'b0;
    finish_hold      = 1'b0;
    finish_outcome   = `WP_OUT_NOCONV;

    // Mark a truncation or a cut
    if (trunc) trunc_next = 1'b1;
    if (cut) cut_next = 1'b1;

    // Take events on the current state
    case (state_reg)
      SL_FREE: begin
        if (alloc) begin
          state_next       = SL_FILL;
          first_next       = 1'b1;
          cut_next         = 1'b0;
          trunc_next       = 1'b0;
          retry_next       = 1'b0;
          glob_next        = {GW{1'b0}};
          loc_next         = {`WP_TU_LOC_W{1'b0}};
          unsat_next       = {`WP_TU_UNSAT_W{1'b0}};
          store_valid_next = 1'b0;
        end
      end
      SL_FILL: begin
        if (drop || nosync) begin
          state_next = SL_FREE;
        end else if (first_beat) begin
          state_next = SL_WAIT_JOB;
        end
      end
      SL_WAIT_JOB: begin
        if (job_offer) state_next = SL_JOB_OFFER;
      end
      SL_JOB_OFFER: begin
        if (job_accept) state_next = SL_DETECT;
      end
      SL_DETECT: begin
        if (job_done) state_next = SL_WAIT_DEC;
      end
      SL_WAIT_DEC: begin
        if (dec_offer) begin
          state_next = SL_DEC_OFFER;
          if (!store_valid_reg) begin
            store_valid_next = 1'b1;
            store_next       = dec_offer_store;
          end
        end
      end
      SL_DEC_OFFER: begin
        if (dec_accept) state_next = SL_DECODE;
      end
      SL_DECODE: begin
        if (dec_done) begin
          glob_next  = glob_after;
          loc_next   = dec_iters;
          unsat_next = dec_unsat;
          first_next = 1'b0;
          if (dec_conv) begin
            finish         = 1'b1;
            finish_outcome = `WP_OUT_GOOD;
          end else if (cut_next || glob_after >= budget) begin
            finish      = 1'b1;
            finish_hold = hold_en && !cut_next;
          end else begin
            state_next = SL_WAIT_JOB;
          end
        end
      end
      SL_CANCEL_REQ: begin
        if (cancel_issue) state_next = SL_CANCEL_WAIT;
      end
      SL_CANCEL_WAIT: begin
        if (cancel_done) begin
          finish         = 1'b1;
          finish_outcome = trunc_reg ? `WP_OUT_TRUNC : `WP_OUT_NOCONV;
        end
      end
      SL_HELD: begin
        if (release_held) begin
          state_next = SL_FREE;
        end else if (retry) begin
          state_next = SL_WAIT_JOB;
          first_next = 1'b1;
          retry_next = 1'b1;
          glob_next  = {GW{1'b0}};
          loc_next   = {`WP_TU_LOC_W{1'b0}};
          unsat_next = {`WP_TU_UNSAT_W{1'b0}};
        end
      end
      default: state_next = SL_FREE;
    endcase

    // Abort a sector that is not in a decode
    abort = cut_next || trunc_next;
    if (!finish && abort) begin
      case (state_next)
        SL_FILL, SL_WAIT_JOB, SL_WAIT_DEC: begin
          finish         = 1'b1;
          finish_outcome = trunc_next ? `WP_OUT_TRUNC : `WP_OUT_NOCONV;
        end
        SL_DETECT: state_next = SL_CANCEL_REQ;
        default:   ;
      endcase
    end

    if (finish) state_next = finish_hold ? SL_HELD : SL_FREE;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg <= SL_FREE;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      first_reg       <= 1'b0;
      cut_reg         <= 1'b0;
      trunc_reg       <= 1'b0;
      fe_seen_reg     <= 1'b0;
      retry_reg       <= 1'b0;
      glob_reg        <= {GW{1'b0}};
      loc_reg         <= {`WP_TU_LOC_W{1'b0}};
      unsat_reg       <= {`WP_TU_UNSAT_W{1'b0}};
      store_valid_reg <= 1'b0;
      store_reg       <= {`WP_STORE_W{1'b0}};
      entry_reg       <= {ENTRY_W{1'b0}};
      seq_reg         <= {`WP_TU_SEQ_W{1'b0}};
    end else begin
      first_reg       <= first_next;
      cut_reg         <= cut_next;
      trunc_reg       <= trunc_next;
      retry_reg       <= retry_next;
      glob_reg        <= glob_next;
      loc_reg         <= loc_next;
      unsat_reg       <= unsat_next;
      store_valid_reg <= store_valid_next && !flush;
      store_reg       <= store_next;
      if (state_reg == SL_FREE && alloc) begin
        entry_reg   <= alloc_entry;
        seq_reg     <= alloc_seq;
        fe_seen_reg <= 1'b0;
      end else if (fe_done) begin
        fe_seen_reg <= 1'b1;
      end
    end
  end

  // Keep the binding, with the retry tuning when asked
  always @(posedge clk) begin
    if (state_reg == SL_FREE && alloc) begin
      bind_reg <= alloc_bind;
    end else if (state_reg == SL_HELD && retry && !release_held) begin
      bind_reg[`WP_B_TUNE_LSB+:`WP_TUNE_W] <= retry_tune;
    end
  end

  // Report the end of the sector's processing
  always @(posedge clk) begin
    if (!rst_n) begin
      fin_valid <= 1'b0;
    end else begin
      fin_valid <= finish && !flush;
    end
  end

  always @(posedge clk) begin
    if (finish) begin
      fin_entry       <= entry_reg;
      fin_outcome     <= finish_outcome;
      fin_cut         <= cut_next;
      fin_retry       <= retry_reg;
      fin_hold        <= finish_hold;
      fin_glob        <= glob_next;
      fin_loc         <= loc_next;
      fin_unsat       <= unsat_next;
      fin_store_valid <= store_valid_next;
      fin_store       <= store_next;
    end
  end

  assign state = state_reg;
  assign entry = entry_reg;
  assign seq = seq_reg;
  assign binding = bind_reg;
  assign first = first_reg;
  assign cutting = cut_reg && state_reg != SL_FREE;
  assign cuttable    = fe_seen_reg && !cut_reg && !trunc_reg && !retry_reg &&
      state_reg >= SL_WAIT_JOB && state_reg <= SL_DECODE;
  assign last_global = glob_after >= budget;
  assign store_valid = store_valid_reg;
  assign store = store_reg;

endmodule
