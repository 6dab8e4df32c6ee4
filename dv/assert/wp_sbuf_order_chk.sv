// Sector buffer word order checker
`include "wp_defs.vh"

module wp_sbuf_order_chk #(
    parameter integer NE              = `WP_ENGINES,
    parameter integer EXT_LATENCY     = 1,
    parameter integer DEC_LATENCY     = 1,
    parameter integer LOAD_LATENCY    = 3,
    parameter integer OPEN_READS      = 4,
    parameter integer WORDS_PER_BLOCK = `WP_Z / 32,
    parameter integer REL_PER_BLOCK   = `WP_Z / 64
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                      NE-1:0] drd_valid,
    input logic [                      NE-1:0] drd_ready,
    input logic [           NE*`WP_SLOT_W-1:0] drd_slot,
    input logic [       NE*`WP_WORD_IDX_W-1:0] drd_word,
    input logic [                      NE-1:0] drd_rsp_valid,
    input logic [                      NE-1:0] dwr_valid,
    input logic [                      NE-1:0] dwr_ready,
    input logic [           NE*`WP_SLOT_W-1:0] dwr_slot,
    input logic [       NE*`WP_WORD_IDX_W-1:0] dwr_word,
    input logic                                dld_valid,
    input logic                                dld_ready,
    input logic [              `WP_SLOT_W-1:0] dld_slot,
    input logic [               `WP_BLK_W-1:0] dld_block,
    input logic                                dld_rsp_valid,
    input logic                                dext_valid,
    input logic                                dext_ready,
    input logic [              `WP_SLOT_W-1:0] dext_slot,
    input logic [               `WP_BLK_W-1:0] dext_block,
    input logic                                ddec_valid,
    input logic                                ddec_ready,
    input logic [             `WP_STORE_W-1:0] ddec_store,
    input logic [               `WP_BLK_W-1:0] ddec_block,
    input logic                                rrd_valid,
    input logic                                rrd_ready,
    input logic [             `WP_STORE_W-1:0] rrd_store,
    input logic [          `WP_REL_ADDR_W-1:0] rrd_addr,
    input logic                                rrd_rsp_valid,
    input logic [                     `WP_Z-1:0] ddec_data,
    input logic [                         63:0] rrd_rsp_data
);

  default clocking cb @(posedge clk);
  endclocking

  // Words taken by the buffer are still written after a flush, so only reset
  // clears the record
  default disable iff (!rst_n);

  wire [NE-1:0] rd_take = drd_valid & drd_ready;
  wire [NE-1:0] wr_take = dwr_valid & dwr_ready;
  wire          ld_take = dld_valid && dld_ready;
  wire          ext_take = dext_valid && dext_ready;
  wire          dec_take = ddec_valid && ddec_ready;
  wire          rel_take = rrd_valid && rrd_ready;

  // Keep each engine's open reads in order, with slot and block
  logic [`WP_SLOT_W-1:0] rd_slot_fifo [NE][OPEN_READS];
  int                    rd_block_fifo[NE][OPEN_READS];
  int                    rd_count     [NE];
  logic [NE-1:0]         open_full;

  always_comb begin
    for (int e = 0; e < NE; e++) open_full[e] = rd_count[e] == OPEN_READS;
  end

  always_ff @(posedge clk) begin
    int next;
    for (int e = 0; e < NE; e++) begin
      if (!rst_n) begin
        rd_count[e] <= 0;
      end else begin
        next = rd_count[e];
        if (drd_rsp_valid[e] && next > 0) begin
          for (int k = 0; k + 1 < OPEN_READS; k++) begin
            rd_slot_fifo[e][k]  <= rd_slot_fifo[e][k+1];
            rd_block_fifo[e][k] <= rd_block_fifo[e][k+1];
          end
          next = next - 1;
        end
        if (rd_take[e] && next < OPEN_READS) begin
          rd_slot_fifo[e][next]  <= drd_slot[e*`WP_SLOT_W+:`WP_SLOT_W];
          rd_block_fifo[e][next] <= int'(drd_word[e*`WP_WORD_IDX_W+:`WP_WORD_IDX_W]) /
              WORDS_PER_BLOCK;
          next = next + 1;
        end
        rd_count[e] <= next;
      end
    end
  end

  // Keep each engine's last word taken until the buffer raises its ready
  // again, which it does in the cycle in which it writes the word
  logic                  wr_open_reg [NE];
  logic [`WP_SLOT_W-1:0] wr_slot_reg [NE];
  int                    wr_block_reg[NE];

  always_ff @(posedge clk) begin
    for (int e = 0; e < NE; e++) begin
      if (!rst_n) begin
        wr_open_reg[e] <= 1'b0;
      end else if (wr_take[e]) begin
        wr_open_reg[e]  <= 1'b1;
        wr_slot_reg[e]  <= dwr_slot[e*`WP_SLOT_W+:`WP_SLOT_W];
        wr_block_reg[e] <= int'(dwr_word[e*`WP_WORD_IDX_W+:`WP_WORD_IDX_W]) / WORDS_PER_BLOCK;
      end else if (dwr_ready[e]) begin
        wr_open_reg[e] <= 1'b0;
      end
    end
  end

  // Keep the decoder loads of the last cycles, whose banks are still to be
  // read. A load that a flush drops still reads its banks.
  logic                  ld_hist_valid[LOAD_LATENCY];
  logic [`WP_SLOT_W-1:0] ld_hist_slot [LOAD_LATENCY];
  int                    ld_hist_block[LOAD_LATENCY];

  always_ff @(posedge clk) begin
    for (int k = LOAD_LATENCY - 1; k > 0; k--) begin
      ld_hist_valid[k] <= rst_n && (k == 1 ? ld_take : ld_hist_valid[k-1]);
      ld_hist_slot[k]  <= k == 1 ? dld_slot : ld_hist_slot[k-1];
      ld_hist_block[k] <= k == 1 ? int'(dld_block) : ld_hist_block[k-1];
    end
  end

  // Keep a copy of every decision word written, word a of a store holding
  // decisions 64a to 64a + 63 of its codeword
  localparam integer REL_WORDS = 1 << `WP_REL_ADDR_W;

  logic [63:0] dec_copy   [`WP_STORES][REL_WORDS];
  logic        dec_known  [`WP_STORES][REL_WORDS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < `WP_STORES; d++)
        for (int a = 0; a < REL_WORDS; a++) dec_known[d][a] <= 1'b0;
    end else if (dec_take) begin
      for (int k = 0; k < REL_PER_BLOCK; k++) begin
        dec_copy[ddec_store][int'(ddec_block)*REL_PER_BLOCK+k]  <= ddec_data[k*64+:64];
        dec_known[ddec_store][int'(ddec_block)*REL_PER_BLOCK+k] <= 1'b1;
      end
    end
  end

  // Keep the release reads in flight, answered in order, with the word that
  // each must return
  logic [`WP_STORE_W-1:0] rel_store_fifo[OPEN_READS];
  int                     rel_block_fifo[OPEN_READS];
  logic                   rel_known_fifo[OPEN_READS];
  logic [           63:0] rel_word_fifo [OPEN_READS];
  int                     rel_count;

  always_ff @(posedge clk) begin
    int next;
    if (!rst_n) begin
      rel_count <= 0;
    end else begin
      next = rel_count;
      if (rrd_rsp_valid && next > 0) begin
        for (int k = 0; k + 1 < OPEN_READS; k++) begin
          rel_store_fifo[k] <= rel_store_fifo[k+1];
          rel_block_fifo[k] <= rel_block_fifo[k+1];
          rel_known_fifo[k] <= rel_known_fifo[k+1];
          rel_word_fifo[k]  <= rel_word_fifo[k+1];
        end
        next = next - 1;
      end
      if (rel_take && next < OPEN_READS) begin
        rel_store_fifo[next] <= rrd_store;
        rel_block_fifo[next] <= int'(rrd_addr) / REL_PER_BLOCK;
        rel_known_fifo[next] <= dec_known[rrd_store][rrd_addr];
        rel_word_fifo[next]  <= dec_copy[rrd_store][rrd_addr];
        next = next + 1;
      end
      rel_count <= next;
    end
  end

  // Count reads that found their record full
  int open_overflow;

  always_ff @(posedge clk) begin
    if (!rst_n) open_overflow <= 0;
    else
      open_overflow <= open_overflow + $countones(rd_take & ~drd_rsp_valid & open_full) +
          ((rel_take && !rrd_rsp_valid && rel_count == OPEN_READS) ? 1 : 0);
  end

  // Keep the decoder writes of the last cycles, which are not yet readable
  logic                   ext_hist_valid[EXT_LATENCY];
  logic [ `WP_SLOT_W-1:0] ext_hist_slot [EXT_LATENCY];
  int                     ext_hist_block[EXT_LATENCY];
  logic                   dec_hist_valid[DEC_LATENCY];
  logic [`WP_STORE_W-1:0] dec_hist_store[DEC_LATENCY];
  int                     dec_hist_block[DEC_LATENCY];

  always_ff @(posedge clk) begin
    for (int k = EXT_LATENCY - 1; k > 0; k--) begin
      ext_hist_valid[k] <= rst_n && (k == 1 ? ext_take : ext_hist_valid[k-1]);
      ext_hist_slot[k]  <= k == 1 ? dext_slot : ext_hist_slot[k-1];
      ext_hist_block[k] <= k == 1 ? int'(dext_block) : ext_hist_block[k-1];
    end
    for (int k = DEC_LATENCY - 1; k > 0; k--) begin
      dec_hist_valid[k] <= rst_n && (k == 1 ? dec_take : dec_hist_valid[k-1]);
      dec_hist_store[k] <= k == 1 ? ddec_store : dec_hist_store[k-1];
      dec_hist_block[k] <= k == 1 ? int'(ddec_block) : dec_hist_block[k-1];
    end
  end

  // Find reads taken on a block whose write is not yet readable, and writes
  // taken on a block with a read still open
  logic [NE-1:0] rd_early;
  logic          ext_over_read;
  logic          ld_early;
  logic [NE-1:0] wr_over_load;
  logic          rel_early;
  logic          dec_over_read;

  always_comb begin
    rd_early      = '0;
    ext_over_read = 1'b0;
    ld_early      = 1'b0;
    wr_over_load  = '0;
    rel_early     = 1'b0;
    dec_over_read = 1'b0;

    for (int e = 0; e < NE; e++) begin
      if (rd_take[e] && ext_take && drd_slot[e*`WP_SLOT_W+:`WP_SLOT_W] == dext_slot &&
          int'(drd_word[e*`WP_WORD_IDX_W+:`WP_WORD_IDX_W]) / WORDS_PER_BLOCK == int'(dext_block))
        rd_early[e] = 1'b1;
      for (int k = 1; k < EXT_LATENCY; k++) begin
        if (rd_take[e] && ext_hist_valid[k] &&
            drd_slot[e*`WP_SLOT_W+:`WP_SLOT_W] == ext_hist_slot[k] &&
            int'(drd_word[e*`WP_WORD_IDX_W+:`WP_WORD_IDX_W]) / WORDS_PER_BLOCK ==
            ext_hist_block[k])
          rd_early[e] = 1'b1;
      end
      for (int k = 0; k < OPEN_READS; k++) begin
        if (ext_take && k < rd_count[e] && rd_slot_fifo[e][k] == dext_slot &&
            rd_block_fifo[e][k] == int'(dext_block))
          ext_over_read = 1'b1;
      end
      if (ld_take && wr_open_reg[e] && !dwr_ready[e] && wr_slot_reg[e] == dld_slot &&
          wr_block_reg[e] == int'(dld_block))
        ld_early = 1'b1;
      if (ld_take && wr_take[e] && dwr_slot[e*`WP_SLOT_W+:`WP_SLOT_W] == dld_slot &&
          int'(dwr_word[e*`WP_WORD_IDX_W+:`WP_WORD_IDX_W]) / WORDS_PER_BLOCK == int'(dld_block))
        ld_early = 1'b1;
      for (int k = 1; k < LOAD_LATENCY; k++) begin
        if (wr_take[e] && ld_hist_valid[k] &&
            ld_hist_slot[k] == dwr_slot[e*`WP_SLOT_W+:`WP_SLOT_W] &&
            ld_hist_block[k] == int'(dwr_word[e*`WP_WORD_IDX_W+:`WP_WORD_IDX_W]) / WORDS_PER_BLOCK)
          wr_over_load[e] = 1'b1;
      end
    end

    if (rel_take && dec_take && rrd_store == ddec_store &&
        int'(rrd_addr) / REL_PER_BLOCK == int'(ddec_block))
      rel_early = 1'b1;
    for (int k = 1; k < DEC_LATENCY; k++) begin
      if (rel_take && dec_hist_valid[k] && rrd_store == dec_hist_store[k] &&
          int'(rrd_addr) / REL_PER_BLOCK == dec_hist_block[k])
        rel_early = 1'b1;
    end
    for (int k = 0; k < OPEN_READS; k++) begin
      if (dec_take && k < rel_count && rel_store_fifo[k] == ddec_store &&
          rel_block_fifo[k] == int'(ddec_block))
        dec_over_read = 1'b1;
    end
  end

  // Open reads fit the record
  a_open_reads :
  assert property (open_overflow == 0)
  else $error("wp_sbuf: more reads open than the order checker keeps");

  // Extrinsic LLRs: no engine read within the write latency of a decoder
  // write of its block, and no decoder write over an open engine read
  a_drd_after_dext :
  assert property (rd_early == '0)
  else $error("wp_sbuf: engine read %b taken within %0d cycles of an extrinsic write of its block",
              rd_early, EXT_LATENCY);

  a_dext_after_drd :
  assert property (!ext_over_read)
  else $error("wp_sbuf: extrinsic block %0d of slot %0d taken while an engine read of it is open",
              dext_block, dext_slot);

  // Detector LLRs: no decoder load of a block with an engine word of it
  // taken and unwritten, and no engine write over an open load
  a_dld_after_dwr_word :
  assert property (!ld_early)
  else $error("wp_sbuf: load of block %0d of slot %0d taken while an engine word of it is unwritten",
              dld_block, dld_slot);

  a_dwr_after_dld :
  assert property (wr_over_load == '0)
  else $error("wp_sbuf: engine write %b taken on a block with a load open", wr_over_load);

  // Decisions: no release read within the write latency of a decision write
  // of its block, and no decision write over an open release read
  a_rrd_after_ddec :
  assert property (!rel_early)
  else $error("wp_sbuf: release read of word %0d of store %0d taken within %0d cycles of its write",
              rrd_addr, rrd_store, DEC_LATENCY);

  // A release read returns the decision word last written before it was taken
  a_rrd_data :
  assert property (rrd_rsp_valid && rel_count > 0 && rel_known_fifo[0] |->
                   rrd_rsp_data == rel_word_fifo[0])
  else $error("wp_sbuf: release read of block %0d of store %0d returned %h, written %h",
              rel_block_fifo[0], rel_store_fifo[0], rrd_rsp_data, rel_word_fifo[0]);

  a_ddec_after_rrd :
  assert property (!dec_over_read)
  else $error("wp_sbuf: decision block %0d of store %0d taken while a release read of it is open",
              ddec_block, ddec_store);

endmodule

bind wp_sbuf wp_sbuf_order_chk u_wp_sbuf_order_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .drd_valid    (drd_valid),
    .drd_ready    (drd_ready),
    .drd_slot     (drd_slot),
    .drd_word     (drd_word),
    .drd_rsp_valid(drd_rsp_valid),
    .dwr_valid    (dwr_valid),
    .dwr_ready    (dwr_ready),
    .dwr_slot     (dwr_slot),
    .dwr_word     (dwr_word),
    .dld_valid    (dld_valid),
    .dld_ready    (dld_ready),
    .dld_slot     (dld_slot),
    .dld_block    (dld_block),
    .dld_rsp_valid(dld_rsp_valid),
    .dext_valid   (dext_valid),
    .dext_ready   (dext_ready),
    .dext_slot    (dext_slot),
    .dext_block   (dext_block),
    .ddec_valid   (ddec_valid),
    .ddec_ready   (ddec_ready),
    .ddec_store   (ddec_store),
    .ddec_block   (ddec_block),
    .rrd_valid    (rrd_valid),
    .rrd_ready    (rrd_ready),
    .rrd_store    (rrd_store),
    .rrd_addr     (rrd_addr),
    .rrd_rsp_valid(rrd_rsp_valid),
    .ddec_data    (ddec_data),
    .rrd_rsp_data (rrd_rsp_data)
);
