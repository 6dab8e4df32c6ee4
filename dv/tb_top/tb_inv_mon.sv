// Good-sector syndrome monitors
`include "wp_defs.vh"

package tb_inv_pkg;
  import "DPI-C" function int wp_dpi_code_info(
    int h,
    int what
  );
  import "DPI-C" function int wp_dpi_code_word(
    int h,
    int i
  );

  localparam int STORES = 1 << `WP_STORE_W;
  localparam int UNSAT_ERROR = 4095;

  // Syndrome of the last decode into each decision store, or -1 without one
  int store_syndrome[STORES];
  int store_code[STORES];

  // Release jobs waiting for their packets, in order
  int job_syndrome[$];
  bit job_zero[$];
  int job_store[$];

  // Totals since reset
  int unsigned decodes_checked;
  int unsigned good_packets_checked;

  function automatic void clear();
    foreach (store_syndrome[s]) begin
      store_syndrome[s] = -1;
      store_code[s] = -1;
    end
    job_syndrome.delete();
    job_zero.delete();
    job_store.delete();
  endfunction

  // Column of each media block, from the layout rule of the interface specification
  function automatic void media_columns(int nb, int mb, int pper, ref int column[]);
    int systematic = nb - mb;
    int placed_sys = 0;
    int placed_par = 0;
    int run = 0;
    column = new[nb];
    for (int b = 0; b < nb; b++) begin
      bit take_parity = placed_par < mb && (placed_sys == systematic || (pper > 0 && run == pper));
      column[b] = take_parity ? systematic + placed_par : placed_sys;
      if (take_parity) begin
        placed_par++;
        run = 0;
      end else begin
        placed_sys++;
        run++;
      end
    end
  endfunction

  // Odd-parity rows of hard decisions in media order over the first mb layers of a code
  function automatic int syndrome(int code, int nb, int mb, int pper, ref bit hard[]);
    int column[];
    bit bits[];
    bit parity[`WP_Z];
    int edges;
    int layers = 0;
    int unsat = 0;
    if (code < 0) return -1;
    edges = wp_dpi_code_info(code, 0);
    if (edges <= 0 || hard.size() != nb * `WP_Z) return -1;
    media_columns(nb, mb, pper, column);
    bits = new[nb * `WP_Z];
    foreach (hard[k]) bits[column[k/`WP_Z]*`WP_Z+k%`WP_Z] = hard[k];

    // Sum each check row over the layer's circulants
    foreach (parity[r]) parity[r] = 0;
    for (int e = 0; e < edges && layers < mb; e++) begin
      logic [31:0] word = 32'(wp_dpi_code_word(code, e));
      int col = int'(word[`WP_TEDGE_COL_LSB+:7]);
      int shift = int'(word[`WP_TEDGE_SHIFT_LSB+:9]);
      if (col >= nb) return -1;
      for (int r = 0; r < `WP_Z; r++) parity[r] ^= bits[col*`WP_Z+(r+shift)%`WP_Z];
      if (word[`WP_TEDGE_END_BIT]) begin
        foreach (parity[r]) begin
          unsat += int'(parity[r]);
          parity[r] = 0;
        end
        layers++;
      end
    end
    return layers == mb ? unsat : -1;
  endfunction
endpackage

// Decoder boundary: final hard decisions of every decode
module tb_dec_mon (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      dp_flush,
    input logic                      dec_start_valid,
    input logic                      dec_start_ready,
    input logic [   `WP_STORE_W-1:0] dec_store,
    input logic [    `WP_BIND_W-1:0] dec_bind,
    input logic                      dec_done_valid,
    input logic                      dec_done_conv,
    input logic [`WP_TU_UNSAT_W-1:0] dec_done_unsat,
    input logic                      ddec_valid,
    input logic                      ddec_ready,
    input logic [   `WP_STORE_W-1:0] ddec_store,
    input logic [     `WP_BLK_W-1:0] ddec_block,
    input logic [         `WP_Z-1:0] ddec_data
);
  import tb_inv_pkg::*;

  bit active;
  int store;
  int code;
  int nb;
  int mb;
  int pper;
  int blocks;
  int block;
  bit hard[];

  initial tb_inv_pkg::clear();

  // Compare the reported count with the bench's own syndrome. A row that holds a zero APP value
  // is unsatisfied whatever its parity, and the decisions do not show such values, so the
  // reported count may exceed the syndrome but never fall below it.
  function automatic void finish_decode();
    int unsat = syndrome(code, nb, mb, pper, hard);
    string converged = "";
    if (dec_done_conv === 1'b1) converged = " (converged)";
    tb_inv_pkg::decodes_checked++;
    store_syndrome[store] = unsat;
    store_code[store] = code;
    if (unsat < 0) begin
      tb_pkg::fail($sformatf(
                   "decode into store %0d: no syndrome, because edge bank code %0d does not fit NB %0d MB %0d",
                   store, code, nb, mb));
      return;
    end
    if (blocks != nb)
      tb_pkg::fail($sformatf("decode into store %0d wrote %0d decision blocks, expected %0d", store,
                             blocks, nb));
    if (int'(dec_done_unsat) == UNSAT_ERROR) return;
    tb_pkg::check(int'(dec_done_unsat) >= unsat &&
                      (dec_done_conv === 1'b1) == (int'(dec_done_unsat) == 0),
                  $sformatf(
                  "decode into store %0d reports %0d unsatisfied rows%s, the bench counts %0d odd rows",
                  store,
                  dec_done_unsat,
                  converged,
                  unsat
                  ));
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      active = 0;
      tb_inv_pkg::clear();
    end else begin
      if (dp_flush === 1'b1) active = 0;

      // Done first, because a waiting start is taken in the done cycle
      if (active && dec_done_valid === 1'b1) begin
        finish_decode();
        active = 0;
      end

      if (dec_start_valid === 1'b1 && dec_start_ready === 1'b1) begin
        store = int'(dec_store);
        nb = int'(dec_bind[`WP_B_NB_LSB+:7]);
        mb = int'(dec_bind[`WP_B_MB_LSB+:4]);
        pper = int'(dec_bind[`WP_B_PPER_LSB+:`WP_B_PPER_W]);
        code = tb_pkg::bank_code[dec_bind[`WP_B_EBANK_BIT]];
        hard = new[nb * `WP_Z];
        blocks = 0;
        store_syndrome[store] = -1;
        active = 1;
      end

      // Collect the decision blocks in media order
      if (active && ddec_valid === 1'b1 && ddec_ready === 1'b1) begin
        block = int'(ddec_block);
        if (int'(ddec_store) != store || block >= nb)
          tb_pkg::fail($sformatf("decision block %0d to store %0d outside the decode of store %0d",
                                 block, ddec_store, store));
        else begin
          for (int i = 0; i < `WP_Z; i++) hard[block*`WP_Z+i] = ddec_data[i];
          blocks++;
        end
      end
    end
  end
endmodule

// Release boundary: the decision store behind each packet
module tb_rel_mon (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   rel_valid,
    input logic                   rel_ready,
    input logic [`WP_STORE_W-1:0] rel_store,
    input logic                   rel_zero
);
  import tb_inv_pkg::*;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && rel_valid === 1'b1 && rel_ready === 1'b1) begin
      job_store.push_back(int'(rel_store));
      job_zero.push_back(rel_zero === 1'b1);
      job_syndrome.push_back(rel_zero === 1'b1 ? -1 : store_syndrome[rel_store]);
    end
  end
endmodule

bind wp_ldpc_dec tb_dec_mon u_tb_dec_mon (
    .clk            (clk),
    .rst_n          (rst_n),
    .dp_flush       (dp_flush),
    .dec_start_valid(dec_start_valid),
    .dec_start_ready(dec_start_ready),
    .dec_store      (dec_store),
    .dec_bind       (dec_bind),
    .dec_done_valid (dec_done_valid),
    .dec_done_conv  (dec_done_conv),
    .dec_done_unsat (dec_done_unsat),
    .ddec_valid     (ddec_valid),
    .ddec_ready     (ddec_ready),
    .ddec_store     (ddec_store),
    .ddec_block     (ddec_block),
    .ddec_data      (ddec_data)
);

bind wp_release tb_rel_mon u_tb_rel_mon (
    .clk      (clk),
    .rst_n    (rst_n),
    .rel_valid(rel_valid),
    .rel_ready(rel_ready),
    .rel_store(rel_store),
    .rel_zero (rel_zero)
);
