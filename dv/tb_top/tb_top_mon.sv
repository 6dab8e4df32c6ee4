// Buffer-port monitor
`include "wp_defs.vh"

module tb_top_mon (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  fe_beat_valid,
    input logic [                `WP_BEAT_W-1:0] fe_beat_data,
    input logic [                 `WP_LANES-1:0] fe_beat_erase,
    input logic [            `WP_BEAT_IDX_W-1:0] fe_beat_index,
    input logic                                  fe_wr_en,
    input logic [                `WP_SLOT_W-1:0] fe_wr_slot,
    input logic                                  job_valid,
    input logic                                  job_ready,
    input logic [                `WP_SLOT_W-1:0] job_slot,
    input logic                                  job_first,
    input logic [               `WP_ENGINES-1:0] dwr_valid,
    input logic [               `WP_ENGINES-1:0] dwr_ready,
    input logic [    `WP_ENGINES*`WP_SLOT_W-1:0] dwr_slot,
    input logic [`WP_ENGINES*`WP_WORD_IDX_W-1:0] dwr_word,
    input logic [   `WP_ENGINES*`WP_LWORD_W-1:0] dwr_data,
    input logic                                  fe_lead,
    input logic                                  det_cancel,
    input logic                                  dec_stop,
    input logic                                  dec_start_valid,
    input logic                                  dec_start_ready,
    input logic                                  dec_done_valid
);
  import tb_pkg::*;

  int ordinal;
  int slot_sector[`WP_SLOTS];
  bit slot_first[`WP_SLOTS];
  longint cycle;

  // Record the events the scoreboard checks cuts against
  longint lead_cycles[$];
  longint cut_cycles[$];
  bit dec_stop_previous;
  longint llr_words;
  longint decode_cycles;
  int decode_cuts;
  int cancel_cuts;
  bit decoding;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      ordinal <= 0;
      cycle <= 0;
      dec_stop_previous <= 1'b0;
      llr_words <= 0;
      decode_cycles <= 0;
      decode_cuts <= 0;
      cancel_cuts <= 0;
      decoding <= 1'b0;
      lead_cycles.delete();
      cut_cycles.delete();
      for (int s = 0; s < `WP_SLOTS; s++) begin
        slot_sector[s] <= -1;
        slot_first[s]  <= 1'b0;
      end
    end else begin
      cycle <= cycle + 1;

      // Number codeword-carrying sectors as they start
      if (fe_beat_valid === 1'b1) begin
        if (fe_beat_index == 0) begin
          ordinal <= ordinal + 1;
          if (fe_wr_en === 1'b1) slot_sector[fe_wr_slot] <= ordinal;
          tb_dut_beat(ordinal, 0, int'(fe_beat_data), int'(fe_beat_erase));
        end else begin
          tb_dut_beat(ordinal - 1, int'(fe_beat_index), int'(fe_beat_data), int'(fe_beat_erase));
        end
      end

      // Track which slots run their first pass
      if (job_valid === 1'b1 && job_ready === 1'b1) slot_first[job_slot] <= job_first;

      // Capture first-pass LLR words
      llr_words <= llr_words + longint'($countones(dwr_valid & dwr_ready));
      for (int e = 0; e < `WP_ENGINES; e++) begin
        if (dwr_valid[e] === 1'b1 && dwr_ready[e] === 1'b1) begin
          if (slot_first[dwr_slot[e*`WP_SLOT_W+:`WP_SLOT_W]] &&
              slot_sector[dwr_slot[e*`WP_SLOT_W+:`WP_SLOT_W]] >= 0)
            tb_dut_llr(slot_sector[dwr_slot[e*`WP_SLOT_W+:`WP_SLOT_W]],
                       int'(dwr_word[e*`WP_WORD_IDX_W+:`WP_WORD_IDX_W]),
                       dwr_data[e*`WP_LWORD_W+:`WP_LWORD_W]);
        end
      end

      // Note lead points and cut actions
      if (fe_lead === 1'b1) lead_cycles.push_back(cycle);
      if (det_cancel === 1'b1 || (dec_stop === 1'b1 && !dec_stop_previous))
        cut_cycles.push_back(cycle);
      if (det_cancel === 1'b1) cancel_cuts <= cancel_cuts + 1;
      if (dec_stop === 1'b1 && !dec_stop_previous) decode_cuts <= decode_cuts + 1;
      dec_stop_previous <= (dec_stop === 1'b1);

      // Measure decoder occupancy
      if (dec_start_valid === 1'b1 && dec_start_ready === 1'b1) decoding <= 1'b1;
      else if (dec_done_valid === 1'b1) decoding <= 1'b0;
      if (decoding) decode_cycles <= decode_cycles + 1;
    end
  end
endmodule

bind wp_top tb_top_mon u_tb_top_mon (
    .clk            (clk),
    .rst_n          (rst_n),
    .fe_beat_valid  (fe_beat_valid),
    .fe_beat_data   (fe_beat_data),
    .fe_beat_erase  (fe_beat_erase),
    .fe_beat_index  (fe_beat_index),
    .fe_wr_en       (fe_wr_en),
    .fe_wr_slot     (fe_wr_slot),
    .job_valid      (job_valid),
    .job_ready      (job_ready),
    .job_slot       (job_slot),
    .job_first      (job_first),
    .dwr_valid      (dwr_valid),
    .dwr_ready      (dwr_ready),
    .dwr_slot       (dwr_slot),
    .dwr_word       (dwr_word),
    .dwr_data       (dwr_data),
    .fe_lead        (fe_lead),
    .det_cancel     (det_cancel),
    .dec_stop       (dec_stop),
    .dec_start_valid(dec_start_valid),
    .dec_start_ready(dec_start_ready),
    .dec_done_valid (dec_done_valid)
);
