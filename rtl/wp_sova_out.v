// SOVA extrinsic output
`include "wp_defs.vh"

module wp_sova_out #(
    parameter integer REL_W = 8
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      dp_flush,
    input  wire                      advance,
    input  wire                      clear,
    input  wire                      s_start,
    input  wire [              15:0] s_out_start,
    input  wire [ `WP_B_SCALE_W-1:0] s_sdet,
    input  wire                      abort,
    input  wire                      dropping,
    input  wire                      s_feed,
    input  wire [               6:0] s_feed_index,
    input  wire                      s_feed_erase,
    input  wire [     `WP_LLR_W-1:0] s_feed_prior,
    input  wire                      s_valid,
    input  wire                      s_label,
    input  wire [         REL_W-1:0] s_rel,
    output wire                      m_wr_valid,
    input  wire                      s_wr_ready,
    output wire [`WP_WORD_IDX_W-1:0] m_wr_word,
    output wire [   `WP_LWORD_W-1:0] m_wr_data,
    output wire                      m_lowrel,
    output wire                      m_full,
    output wire                      m_empty,
    output reg  [              10:0] m_accepted
);

  localparam integer LLR_W = `WP_LLR_W;
  localparam integer OUT_DEPTH = 4;
  localparam integer RING = 128;

  wire flush_or_reset = !rst_n || dp_flush;

  // Keep the a priori and erasure of each step until its output
  reg [LLR_W:0] ring_reg[0:RING-1];

  always @(posedge clk) begin
    if (s_feed) begin
      ring_reg[s_feed_index] <= {s_feed_erase, s_feed_prior};
    end
  end

  // Scale and saturate
  reg [`WP_B_SCALE_W-1:0] sdet_reg;
  reg [15:0] out_pos_reg;
  reg llr1_valid_reg;
  reg signed [10:0] llr1_value_reg;
  reg llr1_erase_reg;
  reg llr2_valid_reg;
  reg signed [10:0] llr2_value_reg;
  reg llr2_erase_reg;

  wire [LLR_W:0] ring_entry = ring_reg[out_pos_reg[6:0]];
  wire signed [10:0] posterior = s_label ? -$signed({3'd0, s_rel}) : $signed({3'd0, s_rel});
  wire signed [10:0] prior_term = {{3{ring_entry[LLR_W-1]}}, ring_entry[LLR_W-1:0], 2'b00};
  /* verilator lint_off UNUSEDSIGNAL */
  // The shift by five drops the low product bits
  wire signed [15:0] llr_product = llr1_value_reg * $signed({1'b0, sdet_reg});
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [10:0] llr_shifted = llr2_value_reg;
  wire signed [LLR_W-1:0] llr_saturated = (llr_shifted > 31) ? 6'sd31 :
      (llr_shifted < -31) ? -6'sd31 : llr_shifted[LLR_W-1:0];
  wire [LLR_W-1:0] llr_final = llr2_erase_reg ? {LLR_W{1'b0}} : llr_saturated;
  wire llr_low = ($signed(llr_final) > -6'sd4) && ($signed(llr_final) < 6'sd4);

  always @(posedge clk) begin
    if (flush_or_reset || clear) begin
      llr1_valid_reg <= 1'b0;
      llr2_valid_reg <= 1'b0;
    end else if (advance) begin
      llr1_valid_reg <= s_valid;
      llr2_valid_reg <= llr1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s_start) begin
      sdet_reg    <= s_sdet;
      out_pos_reg <= s_out_start;
    end else if (advance && s_valid) begin
      out_pos_reg <= out_pos_reg + 16'd1;
    end
    if (advance) begin
      llr1_value_reg <= posterior - prior_term;
      llr1_erase_reg <= ring_entry[LLR_W];
      llr2_value_reg <= llr_product[15:5];
      llr2_erase_reg <= llr1_erase_reg;
    end
  end

  // Assemble output words
  reg  [                  4:0] asm_lane_reg;
  reg  [`WP_LWORD_W-LLR_W-1:0] asm_word_reg;
  reg  [                  5:0] asm_low_reg;
  reg  [   `WP_WORD_IDX_W-1:0] asm_index_reg;

  wire                         asm_take = advance & llr2_valid_reg;
  wire                         asm_push = asm_take & (asm_lane_reg == 5'd31);
  wire [      `WP_LWORD_W-1:0] asm_word_next = {llr_final, asm_word_reg};
  wire [                  5:0] asm_low_next = asm_low_reg + {5'd0, llr_low};

  always @(posedge clk) begin
    if (flush_or_reset || clear) begin
      asm_lane_reg <= 5'd0;
      asm_low_reg  <= 6'd0;
    end else if (asm_take) begin
      asm_lane_reg <= asm_lane_reg + 5'd1;
      asm_low_reg  <= asm_push ? 6'd0 : asm_low_next;
    end
  end

  always @(posedge clk) begin
    if (s_start) begin
      asm_index_reg <= s_out_start[15:5];
    end else if (asm_push) begin
      asm_index_reg <= asm_index_reg + 1'b1;
    end
    if (asm_take) begin
      asm_word_reg <= asm_word_next[`WP_LWORD_W-1:LLR_W];
    end
  end

  // Output word buffer
  reg  [               2:0] out_count_reg;
  reg  [               1:0] out_head_reg;
  reg  [               1:0] out_tail_reg;
  reg  [   `WP_LWORD_W-1:0] out_data_reg                      [0:OUT_DEPTH-1];
  reg  [`WP_WORD_IDX_W-1:0] out_word_reg                      [0:OUT_DEPTH-1];
  reg  [               5:0] out_low_reg                       [0:OUT_DEPTH-1];
  reg  [               7:0] low_pending_reg;

  wire                      wr_fire = m_wr_valid & s_wr_ready;
  wire                      push = asm_push & ~dropping;

  assign m_wr_valid = (out_count_reg != 3'd0);
  assign m_wr_word  = out_word_reg[out_head_reg];
  assign m_wr_data  = out_data_reg[out_head_reg];
  assign m_full     = (out_count_reg == OUT_DEPTH[2:0]);
  assign m_empty    = (out_count_reg == 3'd0);

  // Keep only an offered word when a window is discarded
  always @(posedge clk) begin
    if (flush_or_reset) begin
      out_count_reg <= 3'd0;
      out_head_reg  <= 2'd0;
      out_tail_reg  <= 2'd0;
    end else if (abort) begin
      if (wr_fire) begin
        out_count_reg <= 3'd0;
        out_head_reg  <= out_head_reg + 2'd1;
        out_tail_reg  <= out_head_reg + 2'd1;
      end else if (out_count_reg != 3'd0) begin
        out_count_reg <= 3'd1;
        out_tail_reg  <= out_head_reg + 2'd1;
      end else begin
        out_tail_reg <= out_head_reg;
      end
    end else begin
      if (push) begin
        out_data_reg[out_tail_reg] <= asm_word_next;
        out_word_reg[out_tail_reg] <= asm_index_reg;
        out_low_reg[out_tail_reg]  <= asm_low_next;
        out_tail_reg               <= out_tail_reg + 2'd1;
      end
      if (wr_fire) begin
        out_head_reg <= out_head_reg + 2'd1;
      end
      out_count_reg <= out_count_reg + {2'd0, push} - {2'd0, wr_fire};
    end
  end

  // Count accepted words and their low-reliability LLRs
  always @(posedge clk) begin
    if (flush_or_reset) begin
      m_accepted      <= 11'd0;
      low_pending_reg <= 8'd0;
    end else begin
      if (s_start) begin
        m_accepted <= 11'd0;
      end else if (wr_fire) begin
        m_accepted <= m_accepted + 11'd1;
      end
      low_pending_reg <= low_pending_reg + (wr_fire ? {2'd0, out_low_reg[out_head_reg]} : 8'd0) -
          {7'd0, m_lowrel};
    end
  end

  assign m_lowrel = (low_pending_reg != 8'd0);

endmodule
