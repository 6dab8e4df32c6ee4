// Decoder write order checker
`include "wp_defs.vh"

module wp_ldpc_dec_order_chk #(
    parameter integer WRITE_LATENCY = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   dp_flush,
    input logic                   dec_start_valid,
    input logic                   dec_start_ready,
    input logic [ `WP_SLOT_W-1:0] dec_slot,
    input logic [`WP_STORE_W-1:0] dec_store,
    input logic [ `WP_BIND_W-1:0] dec_bind,
    input logic                   dec_done_valid,
    input logic                   dext_valid,
    input logic                   dext_ready,
    input logic [ `WP_SLOT_W-1:0] dext_slot,
    input logic [  `WP_BLK_W-1:0] dext_block,
    input logic                   ddec_valid,
    input logic                   ddec_ready,
    input logic [`WP_STORE_W-1:0] ddec_store,
    input logic [  `WP_BLK_W-1:0] ddec_block
);

  default clocking cb @(posedge clk);
  endclocking

  // The decode ends in the cycle after a flush, so that cycle is left out too
  logic flush_reg;

  default disable iff (!rst_n || dp_flush || flush_reg);

  // Follow the open decode with its slot, store and block count
  logic                   open_reg;
  logic [ `WP_SLOT_W-1:0] slot_reg;
  logic [`WP_STORE_W-1:0] store_reg;
  logic [   `WP_NB_W-1:0] nb_reg;
  int                     ext_count;
  int                     dec_count;

  wire                    start_take = dec_start_valid && dec_start_ready;
  wire                    ext_take = dext_valid && dext_ready;
  wire                    dec_take = ddec_valid && ddec_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_reg <= 1'b0;
      open_reg  <= 1'b0;
      ext_count <= 0;
      dec_count <= 0;
    end else begin
      flush_reg <= dp_flush;
      if (start_take) begin
        open_reg  <= 1'b1;
        slot_reg  <= dec_slot;
        store_reg <= dec_store;
        nb_reg    <= dec_bind[`WP_B_NB_LSB+:`WP_NB_W];
        ext_count <= 0;
        dec_count <= 0;
      end else begin
        if (dp_flush || dec_done_valid) open_reg <= 1'b0;
        if (ext_take) ext_count <= ext_count + 1;
        if (dec_take) dec_count <= dec_count + 1;
      end
    end
  end

  // Count down the cycles until the last block taken for each slot and store
  // is written. The buffer writes a block WRITE_LATENCY cycles after it takes
  // it, and a read accepted from that cycle on returns the new word.
  int ext_landing[`WP_SLOTS];
  int dec_landing[`WP_STORES];

  always_ff @(posedge clk) begin
    for (int s = 0; s < `WP_SLOTS; s++) begin
      if (!rst_n) ext_landing[s] <= 0;
      else if (ext_take && int'(dext_slot) == s) ext_landing[s] <= WRITE_LATENCY - 1;
      else if (ext_landing[s] > 0) ext_landing[s] <= ext_landing[s] - 1;
    end
    for (int d = 0; d < `WP_STORES; d++) begin
      if (!rst_n) dec_landing[d] <= 0;
      else if (dec_take && int'(ddec_store) == d) dec_landing[d] <= WRITE_LATENCY - 1;
      else if (dec_landing[d] > 0) dec_landing[d] <= dec_landing[d] - 1;
    end
  end

  // Mark every slot and store with a block offered or taken but not yet written
  logic [ `WP_SLOTS-1:0] ext_unwritten;
  logic [`WP_STORES-1:0] dec_unwritten;

  always_comb begin
    for (int s = 0; s < `WP_SLOTS; s++)
      ext_unwritten[s] = (dext_valid && int'(dext_slot) == s) || ext_landing[s] > 0;
    for (int d = 0; d < `WP_STORES; d++)
      dec_unwritten[d] = (ddec_valid && int'(ddec_store) == d) || dec_landing[d] > 0;
  end

  // Write only the open decode's own slot and store
  a_dext_in_decode :
  assert property (dext_valid |-> open_reg && dext_slot == slot_reg)
  else $error("wp_ldpc_dec: extrinsic block %0d of slot %0d offered outside its decode", dext_block,
              dext_slot);

  a_ddec_in_decode :
  assert property (ddec_valid |-> open_reg && ddec_store == store_reg)
  else $error("wp_ldpc_dec: decision block %0d of store %0d offered outside its decode", ddec_block,
              ddec_store);

  // Write every block once, in media order
  a_dext_media_order :
  assert property (ext_take |-> int'(dext_block) == ext_count && ext_count < int'(nb_reg))
  else $error("wp_ldpc_dec: extrinsic block %0d taken as transfer %0d of %0d", dext_block,
              ext_count, nb_reg);

  a_ddec_media_order :
  assert property (dec_take |-> int'(ddec_block) == dec_count && dec_count < int'(nb_reg))
  else $error("wp_ldpc_dec: decision block %0d taken as transfer %0d of %0d", ddec_block, dec_count,
              nb_reg);

  // Report a decode only once every block of it has been written
  a_done_ext_written :
  assert property (dec_done_valid |-> open_reg && !ext_unwritten[slot_reg])
  else $error("wp_ldpc_dec: done for slot %0d while an extrinsic block is unwritten", slot_reg);

  a_done_ddec_written :
  assert property (dec_done_valid |-> open_reg && !dec_unwritten[store_reg])
  else $error("wp_ldpc_dec: done for store %0d while a decision block is unwritten", store_reg);

  a_done_all_blocks :
  assert property (dec_done_valid |-> ext_count == int'(nb_reg) && dec_count == int'(nb_reg))
  else $error("wp_ldpc_dec: done after %0d extrinsic and %0d decision blocks of %0d", ext_count,
              dec_count, nb_reg);

  c_done_after_last :
  cover property (dec_take ##1 dec_done_valid);

endmodule

bind wp_ldpc_dec wp_ldpc_dec_order_chk u_wp_ldpc_dec_order_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .dp_flush       (dp_flush),
    .dec_start_valid(dec_start_valid),
    .dec_start_ready(dec_start_ready),
    .dec_slot       (dec_slot),
    .dec_store      (dec_store),
    .dec_bind       (dec_bind),
    .dec_done_valid (dec_done_valid),
    .dext_valid     (dext_valid),
    .dext_ready     (dext_ready),
    .dext_slot      (dext_slot),
    .dext_block     (dext_block),
    .ddec_valid     (ddec_valid),
    .ddec_ready     (ddec_ready),
    .ddec_store     (ddec_store),
    .ddec_block     (ddec_block)
);
