// Parity pattern mask checker
`include "wp_defs.vh"

module wp_ldpc_mask_chk #(
    parameter int LANES = `WP_Z
) (
    input logic             clk,
    input logic             rst_n,
    input logic             parity,
    input logic [      2:0] index,
    input logic [LANES-1:0] mask
);

  localparam int ROWS = `WP_MB_MAX;

  // Rebuild the pattern from its LFSR, apart from the generated table
  logic [`WP_Z-1:0] expected[ROWS];
  logic [     14:0] lfsr;

  initial begin
    lfsr = 15'h7FFF;
    for (int j = 0; j < ROWS; j++) begin
      for (int r = 0; r < `WP_Z; r++) begin
        expected[j][r] = lfsr[14];
        lfsr = {lfsr[13:0], lfsr[14] ^ lfsr[13]};
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Lane i of a parity block takes pattern bit i of its row, other blocks none
  a_mask_row :
  assert property (mask == (parity ? expected[index][LANES-1:0] : '0))
  else $error("wp_ldpc_mask: mask of parity %0d row %0d differs from the pattern", parity, index);

endmodule

bind wp_ldpc_dec wp_ldpc_mask_chk u_wp_ldpc_load_mask_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .parity(layout_parity_block),
    .index (layout_parity_index),
    .mask  (response_mask)
);

bind wp_ldpc_final wp_ldpc_mask_chk #(
    .LANES(LANES)
) u_wp_ldpc_final_mask_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .parity(s_parity),
    .index (s_parity_index),
    .mask  (inverted)
);
