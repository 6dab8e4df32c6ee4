// SOVA input words
`include "wp_defs.vh"

module wp_sova_in (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      dp_flush,
    input  wire                      discard,
    input  wire                      s_start,
    input  wire [`WP_WORD_IDX_W-1:0] s_first_word,
    input  wire [`WP_WORD_IDX_W-1:0] s_last_word,
    input  wire                      clear,
    input  wire                      keep,
    input  wire                      pop,
    output reg                       m_rd_valid,
    input  wire                      s_rd_ready,
    output reg  [`WP_WORD_IDX_W-1:0] m_rd_word,
    input  wire                      s_rsp_valid,
    input  wire [   `WP_DWORD_W-1:0] s_rsp_data,
    output wire                      m_empty,
    output wire                      m_idle,
    output wire [   `WP_DWORD_W-1:0] m_head
);

  localparam integer IN_DEPTH = 4;
  localparam [2:0] IN_LIMIT = 3'd3;

  wire flush_or_reset = !rst_n || dp_flush;

  reg [`WP_WORD_IDX_W-1:0] rd_last_reg;
  reg [1:0] outstanding_reg;
  reg [2:0] in_count_reg;
  reg [1:0] in_head_reg;
  reg [1:0] in_tail_reg;
  reg [`WP_DWORD_W-1:0] in_word_reg[0:IN_DEPTH-1];
  reg reading_reg;

  wire rd_fire = m_rd_valid & s_rd_ready;
  wire [2:0] in_reserved = in_count_reg + {1'b0, outstanding_reg};
  wire rd_issue = reading_reg && !m_rd_valid && (outstanding_reg != 2'd2) &&
      (in_reserved < IN_LIMIT) && !discard;

  // Keep answers only while the window reads, because answers to reads of an aborted window
  // can still arrive after the engine has gone idle
  wire rsp_keep = s_rsp_valid && keep && !dp_flush;

  // Issue word reads in order
  always @(posedge clk) begin
    if (flush_or_reset) begin
      m_rd_valid  <= 1'b0;
      reading_reg <= 1'b0;
    end else begin
      if (s_start) begin
        reading_reg <= 1'b1;
        m_rd_word   <= s_first_word;
        rd_last_reg <= s_last_word;
      end else if (discard) begin
        reading_reg <= 1'b0;
      end

      // Offer the first word with the start, because an idle engine has no read in flight
      if (rd_issue || (s_start && !discard)) begin
        m_rd_valid <= 1'b1;
      end else if (rd_fire) begin
        m_rd_valid <= 1'b0;
        m_rd_word  <= m_rd_word + 1'b1;
        if (m_rd_word == rd_last_reg) begin
          reading_reg <= 1'b0;
        end
      end
    end
  end

  // Count reads in flight, which still answer after a flush
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 2'd0;
    end else begin
      outstanding_reg <= outstanding_reg + {1'b0, rd_fire} - {1'b0, s_rsp_valid};
    end
  end

  // Queue the answers
  always @(posedge clk) begin
    if (flush_or_reset || clear) begin
      in_count_reg <= 3'd0;
      in_head_reg  <= 2'd0;
      in_tail_reg  <= 2'd0;
    end else begin
      if (rsp_keep) begin
        in_word_reg[in_tail_reg] <= s_rsp_data;
        in_tail_reg              <= in_tail_reg + 2'd1;
      end
      if (pop) begin
        in_head_reg <= in_head_reg + 2'd1;
      end
      in_count_reg <= in_count_reg + {2'd0, rsp_keep} - {2'd0, pop};
    end
  end

  assign m_empty = (in_count_reg == 3'd0);
  assign m_idle  = !m_rd_valid && (outstanding_reg == 2'd0);
  assign m_head  = in_word_reg[in_head_reg];

endmodule
