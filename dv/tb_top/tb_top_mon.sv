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
    input logic [              `WP_TU_SEQ_W-1:0] job_seq,
    input logic                                  job_first,
    input logic                                  job_done_valid,
    input logic [                `WP_SLOT_W-1:0] job_done_slot,
    input logic [               `WP_ENGINES-1:0] dwr_valid,
    input logic [               `WP_ENGINES-1:0] dwr_ready,
    input logic [    `WP_ENGINES*`WP_SLOT_W-1:0] dwr_slot,
    input logic [`WP_ENGINES*`WP_WORD_IDX_W-1:0] dwr_word,
    input logic [   `WP_ENGINES*`WP_LWORD_W-1:0] dwr_data,
    input logic                                  fe_lead,
    input logic                                  det_cancel,
    input logic [                `WP_SLOT_W-1:0] det_cancel_slot,
    input logic                                  dec_stop,
    input logic                                  dec_start_valid,
    input logic                                  dec_start_ready,
    input logic [                `WP_SLOT_W-1:0] dec_slot,
    input logic                                  dec_done_valid,
    input logic                                  fe_done_valid,
    input logic                                  rel_valid,
    input logic                                  rel_ready,
    input logic                                  rel_zero,
    input logic [               `WP_TUSER_W-1:0] rel_status,
    input logic [                `WP_BEAT_W-1:0] cnd_data,
    input logic [                 `WP_LANES-1:0] cnd_erase,
    input logic                                  cnd_gate,
    input logic                                  ip_valid,
    input logic [                `WP_BEAT_W-1:0] ip_data,
    input logic [                 `WP_LANES-1:0] ip_erase,
    input logic                                  ip_gate,
    input logic                                  ip_zps_valid,
    input logic [                          15:0] ip_zps_bit,
    input logic [                 `WP_NCO_W-1:0] ip_zps_freq,
    input logic                                  ag_valid,
    input logic [                `WP_BEAT_W-1:0] ag_data,
    input logic [                 `WP_LANES-1:0] ag_erase,
    input logic                                  ag_gate,
    input logic [                          11:0] agc_gain,
    input logic                                  eq_valid,
    input logic [                `WP_BEAT_W-1:0] eq_data,
    input logic [                `WP_BEAT_W-1:0] eq_ideal,
    input logic [                 `WP_LANES-1:0] eq_dec,
    input logic [                 `WP_LANES-1:0] eq_erase,
    input logic                                  eq_gate,
    input logic [                 `WP_NCO_W-1:0] tl_adj,
    input logic                                  tl_lock,
    input logic [                          15:0] tl_freq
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

  // Cut actions by the sequence number of the sector they act on, and the
  // sectors that wait for the decoder at each lead point, which a cut takes
  // without any action at the ports
  int slot_seq[`WP_SLOTS];
  bit slot_waiting[`WP_SLOTS];
  int decoding_seq;
  int cut_seq[$];
  bit cut_in_decode[$];
  int lead_waiting_seq[$];
  longint lead_waiting_cycle[$];
  int decodes_started[int];

  // Front-end done reports and release handshakes, by read-gate order
  longint fe_done_cycles[$];
  longint rel_cycles[$];
  int rel_seq[$];
  bit rel_zero_seen[$];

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
      cut_seq.delete();
      cut_in_decode.delete();
      lead_waiting_seq.delete();
      lead_waiting_cycle.delete();
      decodes_started.delete();
      decoding_seq <= -1;
      for (int s = 0; s < `WP_SLOTS; s++) begin
        slot_seq[s] <= -1;
        slot_waiting[s] <= 1'b0;
      end
      fe_done_cycles.delete();
      rel_cycles.delete();
      rel_seq.delete();
      rel_zero_seen.delete();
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
      if (det_cancel === 1'b1) begin
        cut_seq.push_back(slot_seq[det_cancel_slot]);
        cut_in_decode.push_back(1'b0);
      end
      if (dec_stop === 1'b1 && !dec_stop_previous) begin
        cut_seq.push_back(decoding ? decoding_seq : slot_seq[dec_slot]);
        cut_in_decode.push_back(1'b1);
      end

      // Follow each slot from its detector pass to its decode
      if (job_valid === 1'b1 && job_ready === 1'b1) begin
        slot_seq[job_slot] <= int'(job_seq);
        slot_waiting[job_slot] <= 1'b0;
      end
      if (job_done_valid === 1'b1) slot_waiting[job_done_slot] <= 1'b1;
      if (dec_start_valid === 1'b1 && dec_start_ready === 1'b1) begin
        slot_waiting[dec_slot] <= 1'b0;
        decoding_seq <= slot_seq[dec_slot];
        if (decodes_started.exists(slot_seq[dec_slot])) decodes_started[slot_seq[dec_slot]]++;
        else decodes_started[slot_seq[dec_slot]] = 1;
      end
      if (fe_lead === 1'b1) begin
        for (int s = 0; s < `WP_SLOTS; s++) begin
          if (slot_waiting[s] && !(dec_start_valid === 1'b1 && dec_slot == s)) begin
            lead_waiting_seq.push_back(slot_seq[s]);
            lead_waiting_cycle.push_back(cycle);
          end
        end
      end
      if (det_cancel === 1'b1) cancel_cuts <= cancel_cuts + 1;
      if (dec_stop === 1'b1 && !dec_stop_previous) decode_cuts <= decode_cuts + 1;
      dec_stop_previous <= (dec_stop === 1'b1);

      // Note where each sector's front end ends and its release starts
      if (fe_done_valid === 1'b1) fe_done_cycles.push_back(cycle);
      if (rel_valid === 1'b1 && rel_ready === 1'b1) begin
        rel_cycles.push_back(cycle);
        rel_seq.push_back(int'(rel_status[`WP_TU_SEQ_LSB+:`WP_TU_SEQ_W]));
        rel_zero_seen.push_back(rel_zero === 1'b1);
      end

      // Measure decoder occupancy
      if (dec_start_valid === 1'b1 && dec_start_ready === 1'b1) decoding <= 1'b1;
      else if (dec_done_valid === 1'b1) decoding <= 1'b0;
      if (decoding) decode_cycles <= decode_cycles + 1;
    end
  end

  // Front-end stage outputs against the model, in flow order
  localparam int STAGES = 23;
  localparam int STAGE_PRINTS = 24;
  string stage_name[STAGES] = '{
      "cnd_data",
      "cnd_erase",
      "cnd_gate",
      "ip_valid",
      "ip_data",
      "ip_erase",
      "ip_gate",
      "ip_zps_valid",
      "ip_zps_bit",
      "ip_zps_freq",
      "ag_valid",
      "ag_data",
      "ag_erase",
      "ag_gate",
      "agc_gain",
      "eq_valid",
      "eq_data",
      "eq_ideal",
      "eq_erase",
      "eq_gate",
      "tl_adj",
      "tl_lock",
      "eq_dec"
  };
  localparam int STAGE_MODEL[STAGES] = '{
      0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 19, 20, 21, 22, 18
  };
  int stage_errors[STAGES];
  bit stage_seen[STAGES];
  int stage_prints;
  int stage_gate;
  bit stage_gate_previous;

  function automatic void stage_clear();
    foreach (stage_errors[i]) begin
      stage_errors[i] = 0;
      stage_seen[i] = 0;
    end
    stage_prints = 0;
    stage_gate = -1;
    stage_gate_previous = 0;
  endfunction

  initial stage_clear();

  // Note the first departure of each output in each sector
  function automatic void stage_compare(int index, bit enable, int device);
    int model;
    if (!enable) return;
    model = tb_fe_out(STAGE_MODEL[index]);
    if (model == device) return;
    stage_errors[index]++;
    if (stage_seen[index]) return;
    stage_seen[index] = 1;
    if (stage_prints < STAGE_PRINTS)
      $display("tb_top:     %s departs from the model at cycle %0d of gate %0d: model 0x%0h, device 0x%0h",
               stage_name[index], cycle, stage_gate, model, device);
    stage_prints++;
  endfunction

  always @(negedge clk) begin
    #3;
    if (rst_n !== 1'b1) stage_clear();
    else if (stage_check) begin
      if (cnd_gate === 1'b1 && !stage_gate_previous) begin
        stage_gate++;
        foreach (stage_seen[i]) stage_seen[i] = 0;
      end
      stage_gate_previous = (cnd_gate === 1'b1);
      stage_compare(0, 1, int'(cnd_data));
      stage_compare(1, 1, int'(cnd_erase));
      stage_compare(2, 1, int'(cnd_gate));
      stage_compare(3, 1, int'(ip_valid));
      stage_compare(4, ip_valid === 1'b1, int'(ip_data));
      stage_compare(5, ip_valid === 1'b1, int'(ip_erase));
      stage_compare(6, 1, int'(ip_gate));
      stage_compare(7, 1, int'(ip_zps_valid));
      stage_compare(8, ip_zps_valid === 1'b1, int'(ip_zps_bit));
      stage_compare(9, ip_zps_valid === 1'b1, int'({{8{ip_zps_freq[23]}}, ip_zps_freq}));
      stage_compare(10, 1, int'(ag_valid));
      stage_compare(11, ag_valid === 1'b1, int'(ag_data));
      stage_compare(12, ag_valid === 1'b1, int'(ag_erase));
      stage_compare(13, 1, int'(ag_gate));
      stage_compare(14, 1, int'(agc_gain));
      stage_compare(15, 1, int'(eq_valid));
      stage_compare(16, eq_valid === 1'b1, int'(eq_data));
      stage_compare(17, eq_valid === 1'b1, int'(eq_ideal));
      stage_compare(18, eq_valid === 1'b1, int'(eq_erase));
      stage_compare(19, 1, int'(eq_gate));
      stage_compare(20, 1, int'({{8{tl_adj[23]}}, tl_adj}));
      stage_compare(21, 1, int'(tl_lock));
      stage_compare(22, eq_valid === 1'b1, int'(eq_dec));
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
    .job_seq        (job_seq),
    .job_first      (job_first),
    .job_done_valid (job_done_valid),
    .job_done_slot  (job_done_slot),
    .dwr_valid      (dwr_valid),
    .dwr_ready      (dwr_ready),
    .dwr_slot       (dwr_slot),
    .dwr_word       (dwr_word),
    .dwr_data       (dwr_data),
    .fe_lead        (fe_lead),
    .det_cancel     (det_cancel),
    .det_cancel_slot(det_cancel_slot),
    .dec_stop       (dec_stop),
    .dec_start_valid(dec_start_valid),
    .dec_start_ready(dec_start_ready),
    .dec_slot       (dec_slot),
    .dec_done_valid (dec_done_valid),
    .fe_done_valid  (fe_done_valid),
    .rel_valid      (rel_valid),
    .rel_ready      (rel_ready),
    .rel_zero       (rel_zero),
    .rel_status     (rel_status),
    .cnd_data       (cnd_data),
    .cnd_erase      (cnd_erase),
    .cnd_gate       (cnd_gate),
    .ip_valid       (ip_valid),
    .ip_data        (ip_data),
    .ip_erase       (ip_erase),
    .ip_gate        (ip_gate),
    .ip_zps_valid   (ip_zps_valid),
    .ip_zps_bit     (ip_zps_bit),
    .ip_zps_freq    (ip_zps_freq),
    .ag_valid       (ag_valid),
    .ag_data        (ag_data),
    .ag_erase       (ag_erase),
    .ag_gate        (ag_gate),
    .agc_gain       (agc_gain),
    .eq_valid       (eq_valid),
    .eq_data        (eq_data),
    .eq_ideal       (eq_ideal),
    .eq_dec         (eq_dec),
    .eq_erase       (eq_erase),
    .eq_gate        (eq_gate),
    .tl_adj         (tl_adj),
    .tl_lock        (tl_lock),
    .tl_freq        (tl_freq)
);
