// Written sector emission
`include "wp_defs.vh"

module wp_wout_emit (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        out_start,
    input  wire [     `WP_WBIND_W-1:0] out_bind,
    input  wire [  `WP_WSEQ_W-1:0] out_seq,
    output wire                        out_busy,
    output wire                        out_release,
    input  wire [  `WP_WSEQS-1:0] killed,
    output wire                        rd_en,
    output wire [       `WP_BLK_W-1:0] rd_addr,
    input  wire [           `WP_Z-1:0] rd_data,
    input  wire [                 5:0] fifo_count,
    output wire                        grp_valid,
    output wire [      `WP_GROUP_W-1:0] grp_nrz,
    output wire [`WP_GROUP_PCOMP_W-1:0] grp_pcomp,
    output wire [  `WP_WSEQ_W-1:0] grp_tag,
    output wire                        grp_first,
    output wire                        grp_last
);

  localparam integer Z = `WP_Z;
  localparam integer NIBBLES = Z / 4;
  localparam integer POS_W = 16;
  localparam [5:0] FIFO_DEPTH = 6'd32;

  // Emission states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_BOUNDS = 3'd2;
  localparam [2:0] ST_LOAD = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;

  // The emitter reads only the framing fields of the binding
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`WP_WBIND_W-1:0] bind_word = out_bind;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sector settings
  reg  [                  2:0] state_reg;
  reg  [`WP_WSEQ_W-1:0] tag_reg;
  reg  [         `WP_NB_W-1:0] nb_reg;
  reg  [         `WP_NB_W-1:0] nsys_reg;
  reg  [         `WP_MB_W-1:0] mb_reg;
  reg  [      `WP_B_PPER_W-1:0] pper_reg;
  reg                          pre_en_reg;
  reg  [                 15:0] sync_pri_reg;
  reg  [                 15:0] sync_bak_reg;
  reg  [`WP_PCOMP_TABLE_W-1:0] table_reg;
  reg  [            POS_W-1:0] pre_end_reg;
  reg  [            POS_W-1:0] gap_len_reg;

  // Field boundaries in sector bits
  reg  [            POS_W-1:0] pri_end_reg;
  reg  [            POS_W-1:0] gap_end_reg;
  reg  [            POS_W-1:0] cw_start_reg;
  reg  [            POS_W-1:0] cw_end_reg;
  reg  [            POS_W-1:0] last_pos_reg;
  reg  [                  1:0] offset_reg;
  reg  [                  1:0] bound_step_reg;

  wire [                  7:0] bak_off = bind_word[`WP_W_BAK_OFF_LSB+:8];
  wire [                  7:0] gap_len = bak_off < 8'd16 ? 8'd0 : bak_off - 8'd16;
  wire [            POS_W-1:0] cw_bits = {nb_reg, 8'd0} + {1'b0, nb_reg, 7'd0};

  // Media block walk over the layout
  reg  [         `WP_NB_W-1:0] media_reg;
  reg  [         `WP_NB_W-1:0] scount_reg;
  reg  [         `WP_MB_W-1:0] pcount_reg;
  reg  [      `WP_B_PPER_W-1:0] run_reg;
  reg                          fetch_pending_reg;
  reg                          released_reg;

  wire                         walk_parity = (pper_reg != 0 && run_reg == pper_reg &&
      pcount_reg < mb_reg) || scount_reg == nsys_reg;
  wire [         `WP_NB_W-1:0] walk_column = walk_parity ? nsys_reg + {3'd0, pcount_reg} :
      scount_reg;
  wire                         walk_done = media_reg == nb_reg;

  // Nibble stream of the codeword
  reg  [                Z-1:0] cur_block_reg;
  reg                          cur_valid_reg;
  reg  [                Z-1:0] next_block_reg;
  reg                          next_valid_reg;
  reg  [                  6:0] nibble_reg;
  reg  [                  3:0] prev_nibble_reg;

  wire [                  3:0] cur_nibble = cur_valid_reg ? cur_block_reg[3:0] : 4'd0;
  wire                         fetch = (state_reg == ST_LOAD || state_reg == ST_RUN) &&
      !walk_done && !fetch_pending_reg && (!cur_valid_reg || !next_valid_reg);

  // Group generation
  reg  [            POS_W-1:0] pos_reg;
  reg                          first_reg;
  reg                          prev_bit_reg;
  reg                          g1_valid_reg;
  reg  [                  3:0] g1_nrz_reg;
  reg                          g1_first_reg;
  reg                          g1_last_reg;
  reg  [`WP_WSEQ_W-1:0] g1_tag_reg;
  reg  [`WP_PCOMP_TABLE_W-1:0] g1_table_reg;
  reg                          pend_valid_reg;

  wire                         killed_now = killed[tag_reg];
  wire [                  5:0] pipe_count = {5'd0, g1_valid_reg} + {5'd0, pend_valid_reg};
  wire                         credit = fifo_count + pipe_count < FIFO_DEPTH;
  wire                         blocks_ready = cur_valid_reg ||
      (walk_done && !fetch_pending_reg && !next_valid_reg);
  wire                         gen = state_reg == ST_RUN && credit && blocks_ready && !killed_now;
  wire                         gen_last = pos_reg == last_pos_reg;

  // Per-lane field and bit
  reg  [                  3:0] lane_bit;
  reg  [                  3:0] lane_cw;
  reg  [                  3:0] lane_nrz;
  reg                          any_cw;
  reg  [            POS_W-1:0] lane_pos;
  reg  [                  3:0] mark_index;
  reg  [                  7:0] window;
  reg  [                  2:0] window_index;
  reg                          chain;
  integer                      lane;

  always @(*) begin
    window = {cur_nibble, prev_nibble_reg};
    any_cw = 1'b0;
    chain  = prev_bit_reg;
    for (lane = 0; lane < 4; lane = lane + 1) begin
      lane_pos      = pos_reg + lane[POS_W-1:0];
      lane_cw[lane] = 1'b0;
      mark_index    = 4'd0;
      window_index  = 3'd0;
      if (lane_pos < pre_end_reg) begin
        lane_bit[lane] = lane < 2;
      end else if (lane_pos < pri_end_reg) begin
        mark_index     = pre_end_reg[3:0] + 4'd15 - lane_pos[3:0];
        lane_bit[lane] = sync_pri_reg[mark_index];
      end else if (lane_pos < gap_end_reg) begin
        lane_bit[lane] = 1'b0;
      end else if (lane_pos < cw_start_reg) begin
        mark_index     = cw_start_reg[3:0] - 4'd1 - lane_pos[3:0];
        lane_bit[lane] = sync_bak_reg[mark_index];
      end else if (lane_pos < cw_end_reg) begin
        window_index   = lane[2:0] + 3'd4 - {1'b0, offset_reg};
        lane_bit[lane] = window[window_index];
        lane_cw[lane]  = 1'b1;
        any_cw         = 1'b1;
      end else begin
        lane_bit[lane] = (lane[1:0] - offset_reg) < 2'd2;
      end

      // Precoder runs over the codeword only
      lane_nrz[lane] = (lane_cw[lane] && pre_en_reg) ? lane_bit[lane] ^ chain : lane_bit[lane];
      chain          = lane_nrz[lane];
    end
  end

  // Precompensation stage holds one group to see the next bit
  reg  [                  3:0] pend_nrz_reg;
  reg                          pend_first_reg;
  reg                          pend_last_reg;
  reg  [`WP_WSEQ_W-1:0] pend_tag_reg;
  reg  [                  1:0] pend_hist_reg;
  reg  [`WP_PCOMP_TABLE_W-1:0] pend_table_reg;

  wire                         pend_killed = killed[pend_tag_reg];
  wire                         emit = pend_valid_reg && !pend_killed && (g1_valid_reg ||
      pend_last_reg);
  wire                         next_bit = pend_last_reg ? 1'b0 : g1_nrz_reg[0];
  wire [                  6:0] neighbours = {next_bit, pend_nrz_reg, pend_hist_reg};
  reg  [`WP_GROUP_PCOMP_W-1:0] pcomp;
  reg  [                  3:0] pattern;
  integer                      code_lane;

  // Entry 8 w(k-2) + 4 w(k-1) + 2 w(k) + w(k+1)
  always @(*) begin
    for (code_lane = 0; code_lane < 4; code_lane = code_lane + 1) begin
      pattern = {neighbours[code_lane], neighbours[code_lane+1], neighbours[code_lane+2],
                 neighbours[code_lane+3]};
      pcomp[3*code_lane+:3] = pend_table_reg[3*pattern+:3];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= ST_IDLE;
      tag_reg           <= {`WP_WSEQ_W{1'b0}};
      nb_reg            <= {`WP_NB_W{1'b0}};
      nsys_reg          <= {`WP_NB_W{1'b0}};
      mb_reg            <= {`WP_MB_W{1'b0}};
      pper_reg          <= {`WP_B_PPER_W{1'b0}};
      pre_en_reg        <= 1'b0;
      sync_pri_reg      <= 16'd0;
      sync_bak_reg      <= 16'd0;
      table_reg         <= {`WP_PCOMP_TABLE_W{1'b0}};
      pre_end_reg       <= {POS_W{1'b0}};
      gap_len_reg       <= {POS_W{1'b0}};
      pri_end_reg       <= {POS_W{1'b0}};
      gap_end_reg       <= {POS_W{1'b0}};
      cw_start_reg      <= {POS_W{1'b0}};
      cw_end_reg        <= {POS_W{1'b0}};
      last_pos_reg      <= {POS_W{1'b0}};
      offset_reg        <= 2'd0;
      bound_step_reg    <= 2'd0;
      media_reg         <= {`WP_NB_W{1'b0}};
      scount_reg        <= {`WP_NB_W{1'b0}};
      pcount_reg        <= {`WP_MB_W{1'b0}};
      run_reg           <= {`WP_B_PPER_W{1'b0}};
      fetch_pending_reg <= 1'b0;
      released_reg      <= 1'b0;
      cur_block_reg     <= {Z{1'b0}};
      cur_valid_reg     <= 1'b0;
      next_block_reg    <= {Z{1'b0}};
      next_valid_reg    <= 1'b0;
      nibble_reg        <= 7'd0;
      prev_nibble_reg   <= 4'd0;
      pos_reg           <= {POS_W{1'b0}};
      first_reg         <= 1'b0;
      prev_bit_reg      <= 1'b0;
      g1_valid_reg      <= 1'b0;
      g1_nrz_reg        <= 4'd0;
      g1_first_reg      <= 1'b0;
      g1_last_reg       <= 1'b0;
      g1_tag_reg        <= {`WP_WSEQ_W{1'b0}};
      g1_table_reg      <= {`WP_PCOMP_TABLE_W{1'b0}};
      pend_valid_reg    <= 1'b0;
      pend_nrz_reg      <= 4'd0;
      pend_first_reg    <= 1'b0;
      pend_last_reg     <= 1'b0;
      pend_tag_reg      <= {`WP_WSEQ_W{1'b0}};
      pend_hist_reg     <= 2'd0;
      pend_table_reg    <= {`WP_PCOMP_TABLE_W{1'b0}};
    end else begin
      released_reg <= 1'b0;

      // Block fetch in media order
      fetch_pending_reg <= fetch;
      if (fetch) begin
        media_reg <= media_reg + 1'b1;
        if (walk_parity) begin
          pcount_reg <= pcount_reg + 1'b1;
          run_reg    <= {`WP_B_PPER_W{1'b0}};
        end else begin
          scount_reg <= scount_reg + 1'b1;
          run_reg    <= run_reg + 1'b1;
        end
        if (media_reg + 1'b1 == nb_reg && !killed_now) begin
          released_reg <= 1'b1;
        end
      end

      // Nibble stream, advanced by every group that holds codeword bits
      begin : stream_update
        reg [Z-1:0] c_block;
        reg         c_valid;
        reg         n_valid;
        c_block = cur_block_reg;
        c_valid = cur_valid_reg;
        n_valid = next_valid_reg;
        if (gen && any_cw) begin
          prev_nibble_reg <= cur_nibble;
          if (nibble_reg == NIBBLES[6:0] - 7'd1) begin
            c_block    = next_block_reg;
            c_valid    = next_valid_reg;
            n_valid    = 1'b0;
            nibble_reg <= 7'd0;
          end else begin
            c_block    = {4'd0, cur_block_reg[Z-1:4]};
            nibble_reg <= nibble_reg + 1'b1;
          end
        end
        if (fetch_pending_reg) begin
          if (!c_valid) begin
            c_block = rd_data;
            c_valid = 1'b1;
          end else begin
            next_block_reg <= rd_data;
            n_valid = 1'b1;
          end
        end
        cur_block_reg  <= c_block;
        cur_valid_reg  <= c_valid;
        next_valid_reg <= n_valid;
      end

      // Group pipeline
      g1_valid_reg <= gen;
      if (gen) begin
        g1_nrz_reg   <= lane_nrz;
        g1_first_reg <= first_reg;
        g1_last_reg  <= gen_last;
        g1_tag_reg   <= tag_reg;
        g1_table_reg <= table_reg;
        pos_reg      <= pos_reg + 16'd4;
        first_reg    <= 1'b0;
        prev_bit_reg <= lane_nrz[3];
      end

      if (emit) begin
        pend_valid_reg <= 1'b0;
      end
      if (pend_valid_reg && pend_killed) begin
        pend_valid_reg <= 1'b0;
      end
      if (g1_valid_reg) begin
        pend_valid_reg <= 1'b1;
        pend_nrz_reg   <= g1_nrz_reg;
        pend_first_reg <= g1_first_reg;
        pend_last_reg  <= g1_last_reg;
        pend_tag_reg   <= g1_tag_reg;
        pend_table_reg <= g1_table_reg;
        pend_hist_reg  <= g1_first_reg ? 2'd0 : {pend_nrz_reg[3], pend_nrz_reg[2]};
      end

      // Sector control
      case (state_reg)
        ST_IDLE: begin
          if (out_start) begin
            tag_reg        <= out_seq;
            nb_reg         <= bind_word[`WP_W_NB_LSB+:`WP_NB_W];
            nsys_reg       <= bind_word[`WP_W_NB_LSB+:`WP_NB_W] -
                {3'd0, bind_word[`WP_W_MB_LSB+:`WP_MB_W]};
            mb_reg         <= bind_word[`WP_W_MB_LSB+:`WP_MB_W];
            pper_reg       <= bind_word[`WP_W_PPER_LSB+:`WP_B_PPER_W];
            pre_en_reg     <= bind_word[`WP_W_PRE_EN_BIT];
            sync_pri_reg   <= bind_word[`WP_W_SYNC_PRI_LSB+:16];
            sync_bak_reg   <= bind_word[`WP_W_SYNC_BAK_LSB+:16];
            table_reg      <= bind_word[`WP_W_PCOMP_LSB+:`WP_PCOMP_TABLE_W];
            pre_end_reg    <= {8'd0, bind_word[`WP_W_PRE_LEN_LSB+:8]};
            gap_len_reg    <= {8'd0, gap_len};
            media_reg      <= {`WP_NB_W{1'b0}};
            scount_reg     <= {`WP_NB_W{1'b0}};
            pcount_reg     <= {`WP_MB_W{1'b0}};
            run_reg        <= {`WP_B_PPER_W{1'b0}};
            cur_valid_reg  <= 1'b0;
            next_valid_reg <= 1'b0;
            nibble_reg     <= 7'd0;
            pos_reg        <= {POS_W{1'b0}};
            first_reg      <= 1'b1;
            prev_bit_reg   <= 1'b0;
            bound_step_reg <= 2'd0;
            state_reg      <= ST_SETUP;
          end
        end

        // Field boundaries, one adder stage per cycle
        ST_SETUP: begin
          pri_end_reg <= pre_end_reg + 16'd16;
          state_reg   <= ST_BOUNDS;
        end

        ST_BOUNDS: begin
          bound_step_reg <= bound_step_reg + 1'b1;
          case (bound_step_reg)
            2'd0: gap_end_reg <= pri_end_reg + gap_len_reg;
            2'd1: begin
              cw_start_reg <= gap_end_reg + 16'd16;
              offset_reg   <= gap_end_reg[1:0];
            end
            2'd2: cw_end_reg <= cw_start_reg + cw_bits;
            default: begin
              // The postamble is 16 to 19 bits, so the sector ends on a group
              last_pos_reg <= cw_end_reg + 16'd16 + {14'd0, 2'd0 - offset_reg} - 16'd4;
              state_reg    <= ST_LOAD;
            end
          endcase
        end

        ST_LOAD: begin
          if (cur_valid_reg && (next_valid_reg || walk_done)) begin
            state_reg <= ST_RUN;
          end
        end

        ST_RUN: begin
          if (gen && gen_last) begin
            state_reg <= ST_IDLE;
          end
        end

        default: state_reg <= ST_IDLE;
      endcase

      // A drained sector stops at once
      if (state_reg != ST_IDLE && killed_now) begin
        state_reg <= ST_IDLE;
      end
    end
  end

  assign out_busy    = state_reg != ST_IDLE;
  assign out_release = released_reg;
  assign rd_en       = fetch;
  assign rd_addr     = walk_column;
  assign grp_valid   = emit;
  assign grp_nrz     = pend_nrz_reg;
  assign grp_pcomp   = pcomp;
  assign grp_tag     = pend_tag_reg;
  assign grp_first   = pend_first_reg;
  assign grp_last    = pend_last_reg;

endmodule
