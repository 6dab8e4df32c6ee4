// LDPC media block layout
`include "wp_defs.vh"

module wp_ldpc_layout (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      restart,
    input  wire                      advance,
    input  wire [      `WP_NB_W-1:0] blocks,
    input  wire [      `WP_MB_W-1:0] parity_blocks,
    input  wire [  `WP_B_PPER_W-1:0] parity_period,
    input  wire [ `WP_B_CODED_W-1:0] coded_bits,
    output wire [`WP_EDGE_COL_W-1:0] column,
    output wire [`WP_EDGE_COL_W-1:0] next_column,
    output wire [               8:0] pad_from,
    output wire                      parity_block,
    output wire [               2:0] parity_index
);

  localparam integer NB_W = `WP_NB_W;
  localparam integer MB_W = `WP_MB_W;
  localparam integer PPER_W = `WP_B_PPER_W;
  localparam integer REM_W = `WP_B_CODED_W + 2;
  localparam [REM_W-1:0] Z = 384;

  reg  [  NB_W-1:0] systematic_reg;
  reg  [  MB_W-1:0] parity_reg;
  reg  [PPER_W-1:0] since_parity_reg;
  reg  [ REM_W-1:0] remaining_reg;

  wire [  NB_W-1:0] systematic_blocks;
  wire              is_parity;
  wire              remaining_none;
  wire              remaining_full;
  reg  [  NB_W-1:0] systematic_next;
  reg  [  MB_W-1:0] parity_next;
  reg  [PPER_W-1:0] since_parity_next;
  reg  [ REM_W-1:0] remaining_next;

  assign systematic_blocks = blocks - {{(NB_W - MB_W) {1'b0}}, parity_blocks};

  // Place a parity block after every period of systematic blocks, the rest at the end
  function parity_here;
    input [NB_W-1:0] systematic;
    input [MB_W-1:0] parity;
    input [PPER_W-1:0] since_parity;
    begin
      parity_here = (parity < parity_blocks) &&
          (((parity_period != {PPER_W{1'b0}}) && (since_parity == parity_period)) ||
           (systematic == systematic_blocks));
    end
  endfunction

  function [NB_W-1:0] column_of;
    input [NB_W-1:0] systematic;
    input [MB_W-1:0] parity;
    input [PPER_W-1:0] since_parity;
    begin
      column_of = parity_here(systematic, parity, since_parity) ?
          systematic_blocks + {{(NB_W - MB_W) {1'b0}}, parity} : systematic;
    end
  endfunction

  assign is_parity = parity_here(systematic_reg, parity_reg, since_parity_reg);
  assign column = column_of(systematic_reg, parity_reg, since_parity_reg);
  assign next_column = column_of(systematic_next, parity_next, since_parity_next);
  assign parity_block = is_parity;
  assign parity_index = parity_reg[2:0];

  // Pad starts where the coded bits of the systematic region run out
  assign remaining_none = remaining_reg[REM_W-1] || (remaining_reg == {REM_W{1'b0}});
  assign remaining_full = !remaining_reg[REM_W-1] && (remaining_reg >= Z);
  assign pad_from = (is_parity || remaining_full) ? 9'd384 :
      remaining_none ? 9'd0 : remaining_reg[8:0];

  // Advance past the block just delivered
  always @* begin
    systematic_next   = systematic_reg;
    parity_next       = parity_reg;
    since_parity_next = since_parity_reg;
    remaining_next    = remaining_reg;
    if (restart) begin
      systematic_next   = {NB_W{1'b0}};
      parity_next       = {MB_W{1'b0}};
      since_parity_next = {PPER_W{1'b0}};
      remaining_next    = {2'b00, coded_bits};
    end else if (advance) begin
      if (is_parity) begin
        parity_next       = parity_reg + 1'b1;
        since_parity_next = {PPER_W{1'b0}};
      end else begin
        systematic_next   = systematic_reg + 1'b1;
        since_parity_next = since_parity_reg + 1'b1;
        remaining_next    = remaining_reg - Z;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      systematic_reg   <= {NB_W{1'b0}};
      parity_reg       <= {MB_W{1'b0}};
      since_parity_reg <= {PPER_W{1'b0}};
      remaining_reg    <= {2'b00, coded_bits};
    end else begin
      systematic_reg   <= systematic_next;
      parity_reg       <= parity_next;
      since_parity_reg <= since_parity_next;
      remaining_reg    <= remaining_next;
    end
  end

endmodule
