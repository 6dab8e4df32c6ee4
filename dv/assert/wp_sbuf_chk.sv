// Sector buffer checker
`include "wp_defs.vh"

module wp_sbuf_chk #(
    parameter integer NE          = `WP_ENGINES,
    parameter integer BANKS       = 16,
    parameter integer BANK_W      = 4,
    parameter integer ENG_W       = `WP_ENG_W,
    parameter integer SLOT_ADDR_W = `WP_WORD_IDX_W - BANK_W + `WP_SLOT_W
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      dp_flush,
    input wire                      fe_beat_valid,
    input wire [`WP_BEAT_IDX_W-1:0] fe_beat_index,
    input wire                      fe_beat_last,
    input wire                      fe_wr_en,
    input wire [         BANKS-1:0] sample_en_reg,
    input wire [         BANKS-1:0] sample_we_reg,
    input wire [         BANKS-1:0] ext_en_reg,
    input wire [         BANKS-1:0] ext_we_reg,
    input wire [            NE-1:0] drd_valid,
    input wire [            NE-1:0] drd_ready,
    input wire [            NE-1:0] drd_rsp_valid,
    input wire [            NE-1:0] dwr_valid,
    input wire [            NE-1:0] dwr_ready,
    input wire                      dld_valid,
    input wire                      dld_ready,
    input wire                      dld_rsp_valid,
    input wire                      dext_ready,
    input wire                      ddec_ready,
    input wire                      rrd_valid,
    input wire                      rrd_ready,
    input wire                      rrd_rsp_valid,
    input wire                      rrd_go,
    input wire [               2:0] rrd_req_bank_reg,
    input wire [               7:0] ddec_bank_used,
    input wire [            NE-1:0] rd_grant,
    input wire [            NE-1:0] rd_req_valid_reg,
    input wire [            NE-1:0] wr_grant,
    input wire [            NE-1:0] wr_req_valid_reg,
    input wire [         BANKS-1:0] rd_bank_go,
    input wire [         BANKS-1:0] rd_bank_taken,
    input wire [         BANKS-1:0] wr_bank_go,
    input wire [         BANKS-1:0] dld_bank_next_used,
    input wire [ NE*`WP_SLOT_W-1:0] drd_slot,
    input wire [ NE*`WP_SLOT_W-1:0] dwr_slot,
    input wire [    `WP_SLOT_W-1:0] dld_slot,
    input wire                      dext_valid,
    input wire [    `WP_SLOT_W-1:0] dext_slot,
    input wire                      ddec_valid,
    input wire [   `WP_STORE_W-1:0] ddec_store,
    input wire [   `WP_STORE_W-1:0] rrd_store,
    input wire [NE*SLOT_ADDR_W-1:0] wr_req_addr_reg,
    input wire [     NE*BANK_W-1:0] wr_req_bank_reg,
    input wire [         BANKS-1:0] det_en_reg,
    input wire [         BANKS-1:0] det_we_reg,
    input wire [   BANKS*ENG_W-1:0] det_sel_reg
);

  // Track front-end beats within a word
  reg     [`WP_BEAT_IDX_W-1:0] last_index;
  reg                          last_valid;
  integer                      rd_open    [0:NE-1];
  integer                      rrd_open;
  integer                      e;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      rrd_open   <= 0;
      for (e = 0; e < NE; e = e + 1) rd_open[e] <= 0;
    end else begin
      if (fe_beat_valid && fe_wr_en) begin
        last_valid <= 1'b1;
        last_index <= fe_beat_index;
      end
      for (e = 0; e < NE; e = e + 1) begin
        rd_open[e] <= rd_open[e] + ((drd_valid[e] && drd_ready[e]) ? 1 : 0) -
            (drd_rsp_valid[e] ? 1 : 0);
      end
      rrd_open <= rrd_open + ((rrd_valid && rrd_ready) ? 1 : 0) - (rrd_rsp_valid ? 1 : 0);
    end
  end

  // Every completed word is written in the next cycle, never blocked
  a_fe_word_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_beat_valid && fe_wr_en && (fe_beat_index[2:0] == 3'd7 || fe_beat_last) |=>
      sample_en_reg[$past(fe_beat_index[6:3])] && sample_we_reg[$past(fe_beat_index[6:3])]);
  a_fe_word_only :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(sample_we_reg) <= 1);

  // An engine read takes the sample and extrinsic banks together, never beside a write
  a_rd_bank_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sample_en_reg & ~sample_we_reg) == (ext_en_reg & ~ext_we_reg));
  a_rd_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((sample_en_reg & ~sample_we_reg) & ext_we_reg) == '0 &&
      ((ext_en_reg & ~ext_we_reg) & sample_we_reg) == '0);

  // The write enables have no reset. After a one-cycle reset they hold for one
  // cycle what was formed in the reset cycle, while the enables are clear.
  a_we_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> (sample_we_reg & ~sample_en_reg) == '0 && (ext_we_reg & ~ext_en_reg) == '0);

  // Beats of one word arrive in order, so none is lost in the gather
  a_fe_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_beat_valid && fe_wr_en && fe_beat_index[2:0] != 3'd0 |->
      last_valid && last_index == fe_beat_index - 1'b1);

  // The decoder and the front end never wait
  a_decoder_ready :
  assert property (@(posedge clk) disable iff (!rst_n) dld_ready && dext_ready && ddec_ready);

  // Keep the loads of the last three cycles that no reset or flush has dropped
  logic [2:0] load_live;

  always @(posedge clk) begin
    if (!rst_n || dp_flush) load_live <= 3'b000;
    else load_live <= {load_live[1:0], dld_valid && dld_ready};
  end

  // A load is answered three cycles after it is taken, unless a flush comes in
  // that cycle or one of the two after it
  a_dld_latency :
  assert property (@(posedge clk) disable iff (!rst_n) load_live[2] |-> dld_rsp_valid);
  a_dld_cause :
  assert property (@(posedge clk) disable iff (!rst_n) dld_rsp_valid |-> load_live[2]);

  // Grants go to waiting requests on free banks
  a_rd_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_grant & ~rd_req_valid_reg) == '0);
  a_wr_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_grant & ~wr_req_valid_reg) == '0);
  a_rd_bank :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_bank_go & rd_bank_taken) == '0);
  a_wr_bank :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_bank_go & dld_bank_next_used) == '0);
  a_rrd_bank :
  assert property (@(posedge clk) disable iff (!rst_n) rrd_go |-> !ddec_bank_used[rrd_req_bank_reg]);
  a_grant_count_rd :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      rd_grant
  ) == $countones(
      rd_bank_go
  ));
  a_grant_count_wr :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      wr_grant
  ) == $countones(
      wr_bank_go
  ));

  // Responses follow requests, at most two open per engine
  genvar g;
  generate
    for (g = 0; g < NE; g = g + 1) begin : g_engine
      a_rd_open :
      assert property (@(posedge clk) disable iff (!rst_n) rd_open[g] >= 0 && rd_open[g] <= 2);
      a_rd_cause :
      assert property (@(posedge clk) disable iff (!rst_n) drd_rsp_valid[g] |-> rd_open[g] > 0);
      a_rd_latency :
      assert property (@(posedge clk) disable iff (!rst_n) rd_grant[g] |-> ##3 drd_rsp_valid[g]);
    end
  endgenerate
  a_rrd_cause :
  assert property (@(posedge clk) disable iff (!rst_n) rrd_rsp_valid |-> rrd_open > 0);

  // Find the word each engine has accepted but not yet written
  logic [NE-1:0] wr_written;

  always_comb begin
    for (int n = 0; n < NE; n++) begin
      wr_written[n] = 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        if (det_en_reg[b] && det_we_reg[b] && int'(det_sel_reg[b*ENG_W+:ENG_W]) == n &&
            int'(wr_req_bank_reg[n*BANK_W+:BANK_W]) == b) begin
          wr_written[n] = 1'b1;
        end
      end
    end
  end

  // An engine's write ready stays low while its word waits and returns in the
  // cycle in which the word is written, which the detector array relies on
  generate
    for (g = 0; g < NE; g = g + 1) begin : g_write
      a_dwr_waits :
      assert property (@(posedge clk) disable iff (!rst_n)
          dwr_valid[g] && dwr_ready[g] |=> !dwr_ready[g]);
      a_dwr_written :
      assert property (@(posedge clk) disable iff (!rst_n)
          $past(rst_n) && $rose(dwr_ready[g]) |-> wr_written[g]);
    end
  endgenerate

  // Keep the slot of each engine's open reads and the store of the release's
  logic [`WP_SLOT_W-1:0] rd_slot_open[NE];
  logic [`WP_STORE_W-1:0] rrd_store_open;

  always @(posedge clk) begin
    for (int n = 0; n < NE; n++) begin
      if (drd_valid[n] && drd_ready[n]) rd_slot_open[n] <= drd_slot[n*`WP_SLOT_W+:`WP_SLOT_W];
    end
    if (rrd_valid && rrd_ready) rrd_store_open <= rrd_store;
  end

  // Mark the slots with an engine word accepted or waiting, and those with an
  // engine read accepted, waiting or on its way back
  logic [`WP_SLOTS-1:0] slot_writing;
  logic [`WP_SLOTS-1:0] slot_reading;

  always_comb begin
    slot_writing = '0;
    slot_reading = '0;
    for (int n = 0; n < NE; n++) begin
      if (dwr_valid[n] && dwr_ready[n]) slot_writing[dwr_slot[n*`WP_SLOT_W+:`WP_SLOT_W]] = 1'b1;
      if (wr_req_valid_reg[n])
        slot_writing[wr_req_addr_reg[n*SLOT_ADDR_W+:`WP_SLOT_W]] = 1'b1;
      if (drd_valid[n] && drd_ready[n]) slot_reading[drd_slot[n*`WP_SLOT_W+:`WP_SLOT_W]] = 1'b1;
      if (rd_open[n] > 0) slot_reading[rd_slot_open[n]] = 1'b1;
    end
  end

  // The decoder loads a slot only after every engine word of it is written,
  // so no load can be taken within the write latency of a word of its slot
  a_dld_after_dwr :
  assert property (@(posedge clk) disable iff (!rst_n) dld_valid |-> !slot_writing[dld_slot]);

  // No engine reads a slot while the decoder writes its extrinsic LLRs
  a_dext_apart :
  assert property (@(posedge clk) disable iff (!rst_n) dext_valid |-> !slot_reading[dext_slot]);

  // No release read of a store is open while the decoder writes its decisions
  a_ddec_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      ddec_valid |-> !(rrd_valid && rrd_ready && rrd_store == ddec_store) &&
      !(rrd_open > 0 && rrd_store_open == ddec_store));

endmodule

bind wp_sbuf wp_sbuf_chk u_wp_sbuf_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .dp_flush         (dp_flush),
    .fe_beat_valid    (fe_beat_valid),
    .fe_beat_index    (fe_beat_index),
    .fe_beat_last     (fe_beat_last),
    .fe_wr_en         (fe_wr_en),
    .sample_en_reg    (sample_en_reg),
    .sample_we_reg    (sample_we_reg),
    .ext_en_reg       (ext_en_reg),
    .ext_we_reg       (ext_we_reg),
    .drd_valid        (drd_valid),
    .drd_ready        (drd_ready),
    .drd_rsp_valid    (drd_rsp_valid),
    .dwr_valid        (dwr_valid),
    .dwr_ready        (dwr_ready),
    .dld_valid        (dld_valid),
    .dld_ready        (dld_ready),
    .dld_rsp_valid    (dld_rsp_valid),
    .dext_ready       (dext_ready),
    .ddec_ready       (ddec_ready),
    .rrd_valid        (rrd_valid),
    .rrd_ready        (rrd_ready),
    .rrd_rsp_valid    (rrd_rsp_valid),
    .rrd_go           (rrd_go),
    .rrd_req_bank_reg (rrd_req_bank_reg),
    .ddec_bank_used   (ddec_bank_used),
    .rd_grant         (rd_grant),
    .rd_req_valid_reg (rd_req_valid_reg),
    .wr_grant         (wr_grant),
    .wr_req_valid_reg (wr_req_valid_reg),
    .rd_bank_go       (rd_bank_go),
    .rd_bank_taken    (rd_bank_taken),
    .wr_bank_go       (wr_bank_go),
    .dld_bank_next_used(dld_bank_next_used),
    .drd_slot         (drd_slot),
    .dwr_slot         (dwr_slot),
    .dld_slot         (dld_slot),
    .dext_valid       (dext_valid),
    .dext_slot        (dext_slot),
    .ddec_valid       (ddec_valid),
    .ddec_store       (ddec_store),
    .rrd_store        (rrd_store),
    .wr_req_addr_reg  (wr_req_addr_reg),
    .wr_req_bank_reg  (wr_req_bank_reg),
    .det_en_reg       (det_en_reg),
    .det_we_reg       (det_we_reg),
    .det_sel_reg      (det_sel_reg)
);
