// LDPC parity pattern mask
`include "wp_defs.vh"

module wp_ldpc_mask #(
    parameter integer LANES = `WP_Z
) (
    input  wire             parity,
    input  wire [      2:0] index,
    output wire [LANES-1:0] mask
);

  // A slice of the lanes keeps the low bits of the row
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`WP_Z-1:0] row;
  /* verilator lint_on UNUSEDSIGNAL */

  wp_ldpc_pattern u_pattern (
      .index(index),
      .row  (row)
  );

  // Invert only the lanes of a parity block
  assign mask = parity ? row[LANES-1:0] : {LANES{1'b0}};

endmodule
