// Decision-store read walker
`include "wp_defs.vh"

module wp_release_fetch #(
    parameter integer WORD_COUNT_W = 11
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      start,
    input  wire                      start_zero,
    input  wire [   `WP_STORE_W-1:0] store,
    input  wire                      bypass,
    input  wire                      size4k,
    input  wire [  WORD_COUNT_W-1:0] coded_words,
    input  wire [      `WP_NB_W-1:0] sys_blocks,
    input  wire [      `WP_MB_W-1:0] parity_blocks,
    input  wire [  `WP_B_PPER_W-1:0] parity_period,
    input  wire                      credit_ok,
    output wire                      issue,
    output wire [  WORD_COUNT_W-1:0] issued_words,
    output wire                      done,
    output wire                      rrd_valid,
    input  wire                      rrd_ready,
    output wire [   `WP_STORE_W-1:0] rrd_store,
    output wire [`WP_REL_ADDR_W-1:0] rrd_addr
);

  // A 384-bit block is six 64-bit words
  localparam integer WORD_IN_BLOCK_W = 3;
  localparam [WORD_IN_BLOCK_W-1:0] LAST_WORD_IN_BLOCK = 3'd5;
  localparam [`WP_REL_ADDR_W-1:0] PARITY_SKIP = 10'd7;
  localparam [WORD_COUNT_W-1:0] BEATS_4K = 512;
  localparam [WORD_COUNT_W-1:0] BEATS_512 = 64;

  reg [`WP_REL_ADDR_W-1:0] addr_reg;
  reg [WORD_IN_BLOCK_W-1:0] word_in_block_reg;
  reg [`WP_B_PPER_W-1:0] sys_run_reg;
  reg [`WP_MB_W-1:0] parity_placed_reg;
  reg [`WP_NB_W-1:0] sys_done_reg;
  reg [WORD_COUNT_W-1:0] words_reg;
  reg done_reg;
  reg req_valid_reg;
  reg [`WP_REL_ADDR_W-1:0] req_addr_reg;
  reg [`WP_STORE_W-1:0] store_reg;

  // Stop at the coded words, the systematic region or a full packet
  wire [WORD_COUNT_W-1:0] beats = size4k ? BEATS_4K : BEATS_512;
  wire                         more = words_reg != coded_words && sys_done_reg != sys_blocks &&
      !(bypass && words_reg == beats);
  wire active = !done_reg;

  assign issue = active && more && credit_ok && (!req_valid_reg || rrd_ready);

  // Skip a parity block after every PPER systematic blocks
  wire block_end = word_in_block_reg == LAST_WORD_IN_BLOCK;
  wire [`WP_B_PPER_W-1:0] sys_run_next = sys_run_reg + 1'b1;
  wire skip_parity = block_end && parity_period != {`WP_B_PPER_W{1'b0}} &&
      sys_run_next == parity_period && parity_placed_reg != parity_blocks;

  always @(posedge clk) begin
    if (!rst_n) begin
      addr_reg          <= {`WP_REL_ADDR_W{1'b0}};
      word_in_block_reg <= {WORD_IN_BLOCK_W{1'b0}};
      sys_run_reg       <= {`WP_B_PPER_W{1'b0}};
      parity_placed_reg <= {`WP_MB_W{1'b0}};
      sys_done_reg      <= {`WP_NB_W{1'b0}};
      words_reg         <= {WORD_COUNT_W{1'b0}};
      done_reg          <= 1'b1;
      store_reg         <= {`WP_STORE_W{1'b0}};
    end else if (start) begin
      addr_reg          <= {`WP_REL_ADDR_W{1'b0}};
      word_in_block_reg <= {WORD_IN_BLOCK_W{1'b0}};
      sys_run_reg       <= {`WP_B_PPER_W{1'b0}};
      parity_placed_reg <= {`WP_MB_W{1'b0}};
      sys_done_reg      <= {`WP_NB_W{1'b0}};
      words_reg         <= {WORD_COUNT_W{1'b0}};
      done_reg          <= start_zero;
      store_reg         <= store;
    end else if (issue) begin
      words_reg <= words_reg + 1'b1;
      if (block_end) begin
        word_in_block_reg <= {WORD_IN_BLOCK_W{1'b0}};
        sys_done_reg      <= sys_done_reg + 1'b1;
        if (skip_parity) begin
          addr_reg          <= addr_reg + PARITY_SKIP;
          parity_placed_reg <= parity_placed_reg + 1'b1;
          sys_run_reg       <= {`WP_B_PPER_W{1'b0}};
        end else begin
          addr_reg    <= addr_reg + 1'b1;
          sys_run_reg <= sys_run_next;
        end
      end else begin
        word_in_block_reg <= word_in_block_reg + 1'b1;
        addr_reg          <= addr_reg + 1'b1;
      end
    end else if (active && !more) begin
      done_reg <= 1'b1;
    end
  end

  // Request register
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      req_addr_reg  <= {`WP_REL_ADDR_W{1'b0}};
    end else if (issue) begin
      req_valid_reg <= 1'b1;
      req_addr_reg  <= addr_reg;
    end else if (rrd_ready) begin
      req_valid_reg <= 1'b0;
    end
  end

  assign issued_words = words_reg;
  assign done         = done_reg;
  assign rrd_valid    = req_valid_reg;
  assign rrd_store    = store_reg;
  assign rrd_addr     = req_addr_reg;

endmodule
