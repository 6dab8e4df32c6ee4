// Write intake, scrambler and block encoder
`include "wp_defs.vh"

module wp_wenc_intake (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [            63:0] s_axis_tdata,
    input  wire                    s_axis_tlast,
    input  wire                    s_axis_tvalid,
    output wire                    s_axis_tready,
    input  wire [`WP_WBIND_W-1:0]  write_bind,
    input  wire                    tbl_wr_valid,
    input  wire [ `WP_TSEL_W-1:0]  tbl_wr_sel,
    input  wire                    tbl_wr_bank,
    input  wire [`WP_TADDR_W-1:0]  tbl_wr_addr,
    input  wire [            31:0] tbl_wr_data,
    input  wire                    dp_flush,
    input  wire                    alloc_ok,
    input  wire                    cur_killed,
    output wire                    alloc,
    output wire                    fill_done,
    output wire                    wr_en,
    output wire [  `WP_BLK_W-1:0]  wr_addr,
    output wire [      `WP_Z-1:0]  wr_data,
    output wire                    discard,
    output wire                    fault_short,
    output wire                    fault_long
);

  localparam integer Z = `WP_Z;
  localparam integer BEAT_W = 64;
  localparam integer INS_W = Z + BEAT_W;
  localparam integer FILL_W = 9;
  localparam integer COUNT_W = 7;
  localparam integer LEFT_W = 17;
  localparam [15:0] SEED_DEFAULT = 16'hFFFF;
  localparam [LEFT_W-1:0] BITS_4K = 17'd32768;
  localparam [LEFT_W-1:0] BITS_512 = 17'd4096;

  // Intake states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RECV = 3'd1;
  localparam [2:0] ST_ZFILL = 3'd2;
  localparam [2:0] ST_FLUSH = 3'd3;
  localparam [2:0] ST_PAD = 3'd4;

  // Forward codebook, both banks
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] table_data = tbl_wr_data;
  wire [`WP_TADDR_W-1:0] table_addr = tbl_wr_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire cb_write = tbl_wr_valid && tbl_wr_sel == `WP_TSEL_CODEBOOK &&
      table_addr < `WP_CB_ENTRIES;
  wire cb_ren;
  wire [`WP_CB_DATA_W:0] cb_raddr;
  wire [`WP_CB_CW_W-1:0] cb_rdata;

  wp_ram_1r1w #(
      .DEPTH(2 * `WP_CB_ENTRIES),
      .WIDTH(`WP_CB_CW_W)
  ) u_codebook (
      .clk  (clk),
      .wen  (cb_write),
      .waddr({tbl_wr_bank, table_addr[`WP_CB_DATA_W-1:0]}),
      .wdata(table_data[`WP_CB_CW_W-1:0]),
      .ren  (cb_ren),
      .raddr(cb_raddr),
      .rdata(cb_rdata)
  );

  // The intake takes only its own fields of the write binding
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`WP_WBIND_W-1:0] bind_word = write_bind;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sector settings taken at the first beat
  reg  [          2:0] state_reg;
  reg                  size4k_reg;
  reg  [ `WP_NB_W-1:0] nsys_reg;
  reg                  bc_en_reg;
  reg                  bc_bank_reg;
  reg  [          3:0] bc_m_reg;
  reg  [          3:0] bc_n_reg;

  wire [ `WP_NB_W-1:0] bind_nb = bind_word[`WP_W_NB_LSB+:`WP_NB_W];
  wire [ `WP_MB_W-1:0] bind_mb = bind_word[`WP_W_MB_LSB+:`WP_MB_W];
  wire [          3:0] bind_m = bind_word[`WP_W_BC_M_LSB+:4];
  wire [          3:0] bind_n = bind_word[`WP_W_BC_N_LSB+:4];
  wire [         15:0] bind_seed = bind_word[`WP_W_SCR_SEED_LSB+:16];

  // Out-of-range block-code sizes are clamped so that the sector always ends
  wire [          3:0] bind_m_safe = bind_m == 4'd0 ? 4'd1 : (bind_m > 4'd8 ? 4'd8 : bind_m);
  wire [          3:0] bind_n_safe = bind_n > 4'd10 ? 4'd10 : bind_n;

  // Packet tracking
  reg                          pkt_open_reg;
  reg                          discard_reg;
  reg  [`WP_BEAT_CNT_W-1:0]    beat_count_reg;
  wire [`WP_BEAT_CNT_W-1:0]    beat_last = size4k_reg ? `WP_BEATS_4K - 1 : `WP_BEATS_512 - 1;
  wire [`WP_BEAT_CNT_W-1:0]    bind_beat_last = bind_word[`WP_W_SIZE4K_BIT] ?
      `WP_BEATS_4K - 1 : `WP_BEATS_512 - 1;

  // Scrambler
  reg                  scr_en_reg;
  reg  [         15:0] lfsr_reg;
  reg  [   BEAT_W-1:0] key;
  reg  [         15:0] lfsr_next;
  integer              step;

  always @(*) begin
    lfsr_next = lfsr_reg;
    key       = {BEAT_W{1'b0}};
    for (step = 0; step < BEAT_W; step = step + 1) begin
      key[step] = lfsr_next[15];
      lfsr_next = {lfsr_next[14:0], lfsr_next[15] ^ lfsr_next[13] ^ lfsr_next[12] ^ lfsr_next[10]};
    end
  end

  // Raw beat stage
  reg                  raw_valid_reg;
  reg  [   BEAT_W-1:0] raw_data_reg;
  reg                  raw_end_reg;
  wire [   BEAT_W-1:0] raw_scrambled = raw_data_reg ^ (scr_en_reg ? key : {BEAT_W{1'b0}});

  // Block-code window of two beats
  reg  [   BEAT_W-1:0] cur_reg;
  reg                  cur_valid_reg;
  reg                  cur_end_reg;
  reg  [   BEAT_W-1:0] next_reg;
  reg                  next_valid_reg;
  reg                  next_end_reg;
  reg  [          6:0] ptr_reg;
  reg  [   LEFT_W-1:0] left_reg;

  wire                 raw_moves = !bc_en_reg || !next_valid_reg;
  wire [          6:0] ptr_sum = ptr_reg + {3'd0, bc_m_reg};
  wire                 word_avail = cur_valid_reg &&
      (ptr_sum <= 7'd64 || next_valid_reg || cur_end_reg);
  wire                 word_fire = state_reg != ST_IDLE && bc_en_reg && left_reg != 0 &&
      word_avail;
  wire                 word_last = left_reg <= {13'd0, bc_m_reg};
  wire [ 2*BEAT_W-1:0] window = {next_valid_reg ? next_reg : {BEAT_W{1'b0}}, cur_reg};
  wire [ 2*BEAT_W-1:0] window_shifted = window >> ptr_reg;
  reg  [          7:0] word_value;
  integer              bit_index;

  // First bit of a word is its most significant bit
  always @(*) begin
    word_value = 8'd0;
    for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
      if (bit_index < bc_m_reg) begin
        word_value = {word_value[6:0], window_shifted[bit_index]};
      end
    end
  end

  assign cb_ren   = word_fire;
  assign cb_raddr = {bc_bank_reg, word_value};

  // Codeword stage
  reg                  cw_valid_reg;
  reg  [`WP_CB_CW_W-1:0] cw_reversed;
  integer              cw_index;

  // Codeword bits in write order, first bit at position 0
  always @(*) begin
    for (cw_index = 0; cw_index < `WP_CB_CW_W; cw_index = cw_index + 1) begin
      cw_reversed[cw_index] = cb_rdata[`WP_CB_CW_W-1-cw_index];
    end
  end

  wire [`WP_CB_CW_W-1:0] cw_aligned = cw_reversed >> (4'd10 - bc_n_reg);
  wire [   BEAT_W-1:0] cw_bits = {{(BEAT_W - `WP_CB_CW_W) {1'b0}}, cw_aligned};

  // Insertion into the block being assembled
  reg                  beat_valid_reg;
  reg  [   BEAT_W-1:0] beat_bits_reg;
  reg  [    Z-1:0]     asm_reg;
  reg  [ FILL_W-1:0]   fill_reg;
  reg  [`WP_NB_W-1:0]  block_reg;

  wire                 ins_valid = beat_valid_reg || cw_valid_reg;
  wire [   BEAT_W-1:0] ins_bits = beat_valid_reg ? beat_bits_reg : cw_bits;
  wire [ COUNT_W-1:0]  ins_count = beat_valid_reg ? 7'd64 : {3'd0, bc_n_reg};
  wire [   INS_W-1:0]  ins_merged = {{BEAT_W{1'b0}}, asm_reg} |
      ({{Z{1'b0}}, ins_bits} << fill_reg);
  wire [ FILL_W:0]     fill_sum = {1'b0, fill_reg} + {3'd0, ins_count};
  wire                 ins_full = fill_sum >= Z[FILL_W:0];
  wire                 block_room = block_reg < nsys_reg;

  // Block writes, the last partial block once the pipeline is empty
  wire                 pipe_empty = !raw_valid_reg && !beat_valid_reg && !cw_valid_reg &&
      (!bc_en_reg || left_reg == 0);
  wire                 flush_write = state_reg == ST_FLUSH && pipe_empty && fill_reg != 0;
  wire                 pad_write = state_reg == ST_PAD && block_room;
  wire                 full_write = ins_valid && ins_full;
  wire                 block_write = full_write || flush_write || pad_write;

  // Sector ends by a flush or a drain of its sector
  wire                 abort = state_reg != ST_IDLE && (dp_flush || cur_killed);

  // Beat acceptance
  wire                 data_ready = state_reg == ST_IDLE ? alloc_ok :
      (state_reg == ST_RECV && (!raw_valid_reg || raw_moves));
  wire                 ready_int = discard_reg || data_ready;
  wire                 accept = s_axis_tvalid && ready_int;
  wire                 discard_now = discard_reg || (abort && pkt_open_reg);
  wire                 take = accept && !discard_now;
  wire [`WP_BEAT_CNT_W-1:0] beat_index = state_reg == ST_IDLE ? {`WP_BEAT_CNT_W{1'b0}} :
      beat_count_reg;
  wire [`WP_BEAT_CNT_W-1:0] take_last = state_reg == ST_IDLE ? bind_beat_last : beat_last;
  wire                 take_final = beat_index == take_last;
  wire                 zero_beat = state_reg == ST_ZFILL && (!raw_valid_reg || raw_moves);
  wire                 short_now = take && s_axis_tlast && !take_final;
  wire                 long_now = take && !s_axis_tlast && take_final;

  reg                  fill_done_reg;
  reg                  short_reg;
  reg                  long_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      size4k_reg     <= 1'b0;
      nsys_reg       <= {`WP_NB_W{1'b0}};
      bc_en_reg      <= 1'b0;
      bc_bank_reg    <= 1'b0;
      bc_m_reg       <= 4'd1;
      bc_n_reg       <= 4'd0;
      scr_en_reg     <= 1'b0;
      lfsr_reg       <= SEED_DEFAULT;
      pkt_open_reg   <= 1'b0;
      discard_reg    <= 1'b0;
      beat_count_reg <= {`WP_BEAT_CNT_W{1'b0}};
      raw_valid_reg  <= 1'b0;
      raw_data_reg   <= {BEAT_W{1'b0}};
      raw_end_reg    <= 1'b0;
      cur_reg        <= {BEAT_W{1'b0}};
      cur_valid_reg  <= 1'b0;
      cur_end_reg    <= 1'b0;
      next_reg       <= {BEAT_W{1'b0}};
      next_valid_reg <= 1'b0;
      next_end_reg   <= 1'b0;
      ptr_reg        <= 7'd0;
      left_reg       <= {LEFT_W{1'b0}};
      cw_valid_reg   <= 1'b0;
      beat_valid_reg <= 1'b0;
      beat_bits_reg  <= {BEAT_W{1'b0}};
      asm_reg        <= {Z{1'b0}};
      fill_reg       <= {FILL_W{1'b0}};
      block_reg      <= {`WP_NB_W{1'b0}};
      fill_done_reg  <= 1'b0;
      short_reg      <= 1'b0;
      long_reg       <= 1'b0;
    end else begin
      fill_done_reg <= 1'b0;
      short_reg     <= short_now;
      long_reg      <= long_now;

      // Packet framing and discard
      if (accept) begin
        pkt_open_reg <= !s_axis_tlast;
      end
      // An aborted sector with its packet still open discards up to TLAST, even
      // when no beat arrives in the abort cycle
      if (accept && discard_now) begin
        discard_reg <= !s_axis_tlast;
      end else if (abort && pkt_open_reg) begin
        discard_reg <= 1'b1;
      end else if (long_now) begin
        discard_reg <= 1'b1;
      end

      if (abort) begin
        // Drop everything of the sector, its buffer is freed by the sequencer
        state_reg      <= ST_IDLE;
        raw_valid_reg  <= 1'b0;
        cur_valid_reg  <= 1'b0;
        next_valid_reg <= 1'b0;
        cw_valid_reg   <= 1'b0;
        beat_valid_reg <= 1'b0;
      end else begin
        // Raw beat stage, taking a received or a zero beat
        if (raw_valid_reg && raw_moves) begin
          raw_valid_reg <= 1'b0;
          lfsr_reg      <= lfsr_next;
        end
        if (take || zero_beat) begin
          raw_valid_reg  <= 1'b1;
          raw_data_reg   <= take ? s_axis_tdata : {BEAT_W{1'b0}};
          raw_end_reg    <= take ? take_final : beat_count_reg == beat_last;
          beat_count_reg <= (take ? beat_index : beat_count_reg) + 1'b1;
        end

        // First beat binds the sector settings
        if (state_reg == ST_IDLE && take) begin
          size4k_reg <= bind_word[`WP_W_SIZE4K_BIT];
          nsys_reg   <= bind_nb - {3'd0, bind_mb};
          bc_en_reg  <= bind_word[`WP_W_BC_EN_BIT];
          bc_bank_reg <= bind_word[`WP_W_BC_BANK_BIT];
          bc_m_reg   <= bind_m_safe;
          bc_n_reg   <= bind_n_safe;
          scr_en_reg <= bind_word[`WP_W_SCR_EN_BIT];
          lfsr_reg   <= bind_seed == 16'd0 ? SEED_DEFAULT : bind_seed;
          left_reg   <= bind_word[`WP_W_SIZE4K_BIT] ? BITS_4K : BITS_512;
          ptr_reg    <= 7'd0;
          asm_reg    <= {Z{1'b0}};
          fill_reg   <= {FILL_W{1'b0}};
          block_reg  <= {`WP_NB_W{1'b0}};
        end

        // Sector length
        case (state_reg)
          ST_IDLE: begin
            if (take) begin
              state_reg <= take_final ? ST_FLUSH : (s_axis_tlast ? ST_ZFILL : ST_RECV);
            end
          end
          ST_RECV: begin
            if (take && take_final) begin
              state_reg <= ST_FLUSH;
            end else if (take && s_axis_tlast) begin
              state_reg <= ST_ZFILL;
            end
          end
          ST_ZFILL: begin
            if (zero_beat && beat_count_reg == beat_last) begin
              state_reg <= ST_FLUSH;
            end
          end
          default: ;
        endcase

        // Bypass: scrambled beats go straight to insertion
        beat_valid_reg <= raw_valid_reg && !bc_en_reg;
        beat_bits_reg  <= raw_scrambled;

        // Block code: beats enter the window, words leave it
        if (word_fire) begin
          left_reg <= word_last ? {LEFT_W{1'b0}} : left_reg - {13'd0, bc_m_reg};
        end
        cw_valid_reg <= word_fire;

        begin : window_update
          reg [BEAT_W-1:0] c_data;
          reg              c_valid;
          reg              c_end;
          reg [BEAT_W-1:0] n_data;
          reg              n_valid;
          reg              n_end;
          reg [       6:0] ptr_new;
          c_data  = cur_reg;
          c_valid = cur_valid_reg;
          c_end   = cur_end_reg;
          n_data  = next_reg;
          n_valid = next_valid_reg;
          n_end   = next_end_reg;
          ptr_new = ptr_reg;
          if (word_fire) begin
            ptr_new = ptr_sum;
            if (word_last) begin
              c_valid = 1'b0;
              n_valid = 1'b0;
              ptr_new = 7'd0;
            end else if (ptr_sum >= 7'd64) begin
              c_data  = n_data;
              c_valid = n_valid;
              c_end   = n_end;
              n_valid = 1'b0;
              ptr_new = ptr_sum - 7'd64;
            end
          end
          if (raw_valid_reg && bc_en_reg && !next_valid_reg) begin
            if (!c_valid) begin
              c_data  = raw_scrambled;
              c_valid = 1'b1;
              c_end   = raw_end_reg;
            end else begin
              n_data  = raw_scrambled;
              n_valid = 1'b1;
              n_end   = raw_end_reg;
            end
          end
          cur_reg        <= c_data;
          cur_valid_reg  <= c_valid;
          cur_end_reg    <= c_end;
          next_reg       <= n_data;
          next_valid_reg <= n_valid;
          next_end_reg   <= n_end;
          ptr_reg        <= ptr_new;
        end

        // Assemble 384-bit blocks
        if (ins_valid) begin
          if (ins_full) begin
            asm_reg  <= {{(Z - BEAT_W) {1'b0}}, ins_merged[INS_W-1:Z]};
            fill_reg <= fill_sum[FILL_W-1:0] - Z[FILL_W-1:0];
          end else begin
            asm_reg  <= ins_merged[Z-1:0];
            fill_reg <= fill_sum[FILL_W-1:0];
          end
        end
        if (block_write && block_room) begin
          block_reg <= block_reg + 1'b1;
        end

        // Close the region: last partial block, then zero pad blocks
        if (state_reg == ST_FLUSH && pipe_empty) begin
          if (flush_write) begin
            asm_reg  <= {Z{1'b0}};
            fill_reg <= {FILL_W{1'b0}};
          end
          state_reg <= ST_PAD;
        end
        if (state_reg == ST_PAD && !block_room) begin
          state_reg     <= ST_IDLE;
          fill_done_reg <= 1'b1;
        end
      end
    end
  end

  assign s_axis_tready = rst_n && ready_int;
  assign alloc         = state_reg == ST_IDLE && take;
  assign fill_done     = fill_done_reg;
  assign wr_en         = block_write && block_room && !abort;
  assign wr_addr       = block_reg;
  assign wr_data       = full_write ? ins_merged[Z-1:0] : (pad_write ? {Z{1'b0}} : asm_reg);
  assign discard       = discard_reg;
  assign fault_short   = short_reg;
  assign fault_long    = long_reg;

endmodule
