// Write intake, scrambler and block encoder
`include "wp_defs.vh"

module wp_wenc_intake (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [           63:0] s_axis_tdata,
    input  wire                   s_axis_tlast,
    input  wire                   s_axis_tvalid,
    output wire                   s_axis_tready,
    input  wire [`WP_WBIND_W-1:0] write_bind,
    input  wire                   tbl_wr_valid,
    input  wire [ `WP_TSEL_W-1:0] tbl_wr_sel,
    input  wire                   tbl_wr_bank,
    input  wire [`WP_TADDR_W-1:0] tbl_wr_addr,
    input  wire [           31:0] tbl_wr_data,
    input  wire                   dp_flush,
    input  wire                   alloc_ok,
    input  wire                   cur_killed,
    output wire                   alloc,
    output wire                   fill_done,
    output wire                   wr_en,
    output wire [  `WP_BLK_W-1:0] wr_addr,
    output wire [      `WP_Z-1:0] wr_data,
    output wire                   discard,
    output wire                   fault_short,
    output wire                   fault_long
);

  localparam integer Z = `WP_Z;
  localparam integer BEAT_W = 64;
  localparam integer DATA_W = `WP_CB_DATA_W;
  localparam integer CW_W = `WP_CB_CW_W;
  localparam integer GROUP_W = 16;
  localparam integer WORDS = GROUP_W;
  localparam integer PACK_W = WORDS * CW_W;
  localparam integer LOW_ENTRIES = 32;
  localparam integer LOW_ADDR_W = 5;
  localparam integer INS_W = Z + PACK_W;
  localparam integer FILL_W = 9;
  localparam integer COUNT_W = 8;
  localparam integer LEFT_W = 17;
  localparam integer PTR_W = 6;
  localparam [15:0] SEED_DEFAULT = 16'hFFFF;
  localparam [LEFT_W-1:0] BITS_4K = 17'd32768;
  localparam [LEFT_W-1:0] BITS_512 = 17'd4096;

  // Intake states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RECV = 3'd1;
  localparam [2:0] ST_ZFILL = 3'd2;
  localparam [2:0] ST_FLUSH = 3'd3;
  localparam [2:0] ST_PAD = 3'd4;

  // Table bus
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] table_data = tbl_wr_data;
  wire [`WP_TADDR_W-1:0] table_addr = tbl_wr_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire cb_write = tbl_wr_valid && tbl_wr_sel == `WP_TSEL_CODEBOOK && table_addr < `WP_CB_ENTRIES;
  wire cb_low_write = cb_write && table_addr[`WP_TADDR_W-1:LOW_ADDR_W] == 0;

  // The intake takes only its own fields of the write binding
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`WP_WBIND_W-1:0] bind_word = write_bind;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sector settings taken at the first beat
  reg [2:0] state_reg;
  reg size4k_reg;
  reg [`WP_NB_W-1:0] nsys_reg;
  reg bc_en_reg;
  reg bc_bank_reg;
  reg [DATA_W-1:0] m_select_reg;
  reg [CW_W-1:0] n_select_reg;
  reg [4:0] group_bits_reg;
  reg [COUNT_W-1:0] group_coded_reg;

  wire [`WP_NB_W-1:0] bind_nb = bind_word[`WP_W_NB_LSB+:`WP_NB_W];
  wire [`WP_MB_W-1:0] bind_mb = bind_word[`WP_W_MB_LSB+:`WP_MB_W];
  wire [3:0] bind_m = bind_word[`WP_W_BC_M_LSB+:4];
  wire [3:0] bind_n = bind_word[`WP_W_BC_N_LSB+:4];
  wire [15:0] bind_seed = bind_word[`WP_W_SCR_SEED_LSB+:16];
  wire [LEFT_W-1:0] bind_bits = bind_word[`WP_W_SIZE4K_BIT] ? BITS_4K : BITS_512;

  // Out-of-range block-code sizes are clamped so that the sector always ends
  wire [3:0] bind_m_safe = bind_m == 4'd0 ? 4'd1 : (bind_m > 4'd8 ? 4'd8 : bind_m);
  wire [3:0] bind_n_safe = bind_n > 4'd10 ? 4'd10 : bind_n;

  // Words per cycle for each BC_M, and the data and coded bits they carry
  reg [4:0] bind_group_bits;
  reg [COUNT_W-1:0] bind_group_coded;
  wire [COUNT_W-1:0] bind_n_wide = {4'd0, bind_n_safe};
  wire [CW_W-1:0] n_select_bind = bind_n_safe == 4'd0 ? {CW_W{1'b0}} :
      {{(CW_W - 1) {1'b0}}, 1'b1} << (bind_n_safe - 4'd1);

  always @(*) begin
    case (bind_m_safe)
      4'd1: begin
        bind_group_bits  = 5'd16;
        bind_group_coded = bind_n_wide << 4;
      end
      4'd2: begin
        bind_group_bits  = 5'd16;
        bind_group_coded = bind_n_wide << 3;
      end
      4'd3: begin
        bind_group_bits  = 5'd15;
        bind_group_coded = (bind_n_wide << 2) + bind_n_wide;
      end
      4'd4: begin
        bind_group_bits  = 5'd16;
        bind_group_coded = bind_n_wide << 2;
      end
      4'd5: begin
        bind_group_bits  = 5'd15;
        bind_group_coded = (bind_n_wide << 1) + bind_n_wide;
      end
      4'd6: begin
        bind_group_bits  = 5'd12;
        bind_group_coded = bind_n_wide << 1;
      end
      4'd7: begin
        bind_group_bits  = 5'd14;
        bind_group_coded = bind_n_wide << 1;
      end
      default: begin
        bind_group_bits  = 5'd16;
        bind_group_coded = bind_n_wide << 1;
      end
    endcase
  end

  // Packet tracking
  reg pkt_open_reg;
  reg discard_reg;
  reg [`WP_BEAT_CNT_W-1:0] beat_count_reg;
  wire [`WP_BEAT_CNT_W-1:0] beat_last = size4k_reg ? `WP_BEATS_4K - 1 : `WP_BEATS_512 - 1;
  wire [`WP_BEAT_CNT_W-1:0] bind_beat_last = bind_word[`WP_W_SIZE4K_BIT] ?
      `WP_BEATS_4K - 1 : `WP_BEATS_512 - 1;

  // Scrambler
  reg scr_en_reg;
  reg [15:0] lfsr_reg;
  reg [BEAT_W-1:0] key;
  reg [15:0] lfsr_next;
  integer step;

  always @(*) begin
    lfsr_next = lfsr_reg;
    key       = {BEAT_W{1'b0}};
    for (step = 0; step < BEAT_W; step = step + 1) begin
      key[step] = lfsr_next[15];
      lfsr_next = {lfsr_next[14:0], lfsr_next[15] ^ lfsr_next[13] ^ lfsr_next[12] ^ lfsr_next[10]};
    end
  end

  // Raw beat stage
  reg raw_valid_reg;
  reg [BEAT_W-1:0] raw_data_reg;
  reg raw_end_reg;
  wire [BEAT_W-1:0] raw_scrambled = raw_data_reg ^ (scr_en_reg ? key : {BEAT_W{1'b0}});

  // Block-code window of two beats
  reg [BEAT_W-1:0] cur_reg;
  reg cur_valid_reg;
  reg cur_end_reg;
  reg [BEAT_W-1:0] next_reg;
  reg next_valid_reg;
  reg next_end_reg;
  reg [PTR_W-1:0] ptr_reg;
  reg [LEFT_W-1:0] left_reg;

  wire raw_moves = !bc_en_reg || !next_valid_reg;
  wire [PTR_W:0] ptr_sum = {1'b0, ptr_reg} + {2'd0, group_bits_reg};
  wire group_avail = cur_valid_reg && (ptr_sum <= 7'd64 || next_valid_reg || cur_end_reg);
  wire group_fire = state_reg != ST_IDLE && bc_en_reg && left_reg != 0 && group_avail;
  wire group_last = left_reg <= {12'd0, group_bits_reg};
  wire [2*BEAT_W-1:0] window = {next_valid_reg ? next_reg : {BEAT_W{1'b0}}, cur_reg};

  // Data bits past the end of the sector are the zero pad of the last word
  wire [GROUP_W-1:0] group_mask = |left_reg[LEFT_W-1:4] ? {GROUP_W{1'b1}} :
      ~({GROUP_W{1'b1}} << left_reg[3:0]);
  wire [GROUP_W-1:0] group_bits = window[{1'b0, ptr_reg}+:GROUP_W] & group_mask;

  // Group stage
  reg group_valid_reg;
  reg [GROUP_W-1:0] group_reg;
  reg [GROUP_W-1:0] group_mask_reg;

  // Split the group into words for every BC_M, first bit most significant
  reg [DATA_W*WORDS*DATA_W-1:0] split_data;
  reg [DATA_W*WORDS-1:0] split_valid;

  always @(*) begin : split_words
    integer size, word, position;
    split_data  = {DATA_W * WORDS * DATA_W{1'b0}};
    split_valid = {DATA_W * WORDS{1'b0}};
    for (size = 1; size <= DATA_W; size = size + 1) begin
      for (word = 0; (word + 1) * size <= GROUP_W; word = word + 1) begin
        split_valid[(size-1)*WORDS+word] = group_mask_reg[word*size];
        for (position = 0; position < size; position = position + 1) begin
          split_data[((size-1)*WORDS+word)*DATA_W+size-1-position] = group_reg[word*size+position];
        end
      end
    end
  end

  // Select the words of the bound BC_M
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WORDS*DATA_W-1:0] word_data;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [WORDS-1:0] word_valid;

  always @(*) begin : select_words
    integer size;
    word_data  = {WORDS * DATA_W{1'b0}};
    word_valid = {WORDS{1'b0}};
    for (size = 1; size <= DATA_W; size = size + 1) begin
      word_data = word_data | (split_data[(size-1)*WORDS*DATA_W+:WORDS*DATA_W] &
          {WORDS * DATA_W{m_select_reg[size-1]}});
      word_valid = word_valid | (split_valid[(size-1)*WORDS+:WORDS] &
          {WORDS{m_select_reg[size-1]}});
    end
  end

  // Forward codebook, both banks. The first two words of a group can take any
  // of the 256 entries, so the table is held twice and both copies are
  // written together.
  wire lookup_fire = group_valid_reg;
  wire [2*(DATA_W+1)-1:0] cb_raddr = {
    bc_bank_reg, word_data[DATA_W+:DATA_W], bc_bank_reg, word_data[0+:DATA_W]
  };
  wire [2*CW_W-1:0] cb_rdata;

  genvar copy;
  generate
    for (copy = 0; copy < 2; copy = copy + 1) begin : g_codebook
      wp_ram_1r1w #(
          .DEPTH(2 * `WP_CB_ENTRIES),
          .WIDTH(CW_W)
      ) u_codebook (
          .clk  (clk),
          .wen  (cb_write),
          .waddr({tbl_wr_bank, table_addr[DATA_W-1:0]}),
          .wdata(table_data[CW_W-1:0]),
          .ren  (lookup_fire),
          .raddr(cb_raddr[copy*(DATA_W+1)+:DATA_W+1]),
          .rdata(cb_rdata[copy*CW_W+:CW_W])
      );
    end
  endgenerate

  // Later words are at most five bits wide, so they read low entries kept in flops
  reg [          CW_W-1:0] low_entry_reg[0:2*LOW_ENTRIES-1];
  reg [(WORDS-2)*CW_W-1:0] low_word_reg;

  always @(posedge clk) begin
    if (cb_low_write) begin
      low_entry_reg[{tbl_wr_bank, table_addr[LOW_ADDR_W-1:0]}] <= table_data[CW_W-1:0];
    end
  end

  always @(posedge clk) begin : read_low_entries
    integer word;
    if (lookup_fire) begin
      for (word = 2; word < WORDS; word = word + 1) begin
        low_word_reg[(word-2)*CW_W+:CW_W] <= low_entry_reg[{
          bc_bank_reg, word_data[word*DATA_W+:LOW_ADDR_W]
        }];
      end
    end
  end

  // Lookup stage
  reg                  lookup_valid_reg;
  reg [     WORDS-1:0] lookup_word_valid_reg;

  // Codewords in group order, a word past the end of the sector is empty
  reg [WORDS*CW_W-1:0] codeword;

  always @(*) begin : clear_empty_words
    integer word;
    codeword = {low_word_reg, cb_rdata};
    for (word = 0; word < WORDS; word = word + 1) begin
      if (!lookup_word_valid_reg[word]) begin
        codeword[word*CW_W+:CW_W] = {CW_W{1'b0}};
      end
    end
  end

  // Pack the low BC_N bits of each codeword, most significant bit first
  reg [CW_W*PACK_W-1:0] pack_data;
  reg [     PACK_W-1:0] coded_bits;

  always @(*) begin : pack_codewords
    integer size, word, position;
    pack_data = {CW_W * PACK_W{1'b0}};
    for (size = 1; size <= CW_W; size = size + 1) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        for (position = 0; position < size; position = position + 1) begin
          pack_data[(size-1)*PACK_W+word*size+position] = codeword[word*CW_W+size-1-position];
        end
      end
    end
  end

  always @(*) begin : select_packing
    integer size;
    coded_bits = {PACK_W{1'b0}};
    for (size = 1; size <= CW_W; size = size + 1) begin
      coded_bits = coded_bits |
          (pack_data[(size-1)*PACK_W+:PACK_W] & {PACK_W{n_select_reg[size-1]}});
    end
  end

  // Codeword stage
  reg cw_valid_reg;
  reg [PACK_W-1:0] cw_bits_reg;

  // Insertion into the block being assembled
  reg beat_valid_reg;
  reg [BEAT_W-1:0] beat_bits_reg;
  reg [Z-1:0] asm_reg;
  reg [FILL_W-1:0] fill_reg;
  reg [`WP_NB_W-1:0] block_reg;

  wire ins_valid = beat_valid_reg || cw_valid_reg;
  wire [PACK_W-1:0] ins_bits = beat_valid_reg ?
      {{(PACK_W - BEAT_W) {1'b0}}, beat_bits_reg} : cw_bits_reg;
  // The last group of a sector counts all its words. The empty ones add zeros
  // that fall in the pad, so no block changes.
  wire [COUNT_W-1:0] ins_count = beat_valid_reg ? 8'd64 : group_coded_reg;
  wire [INS_W-1:0] ins_merged = {{PACK_W{1'b0}}, asm_reg} | ({{Z{1'b0}}, ins_bits} << fill_reg);
  wire [FILL_W:0] fill_sum = {1'b0, fill_reg} + {2'd0, ins_count};
  wire ins_full = fill_sum >= Z[FILL_W:0];
  wire block_room = block_reg < nsys_reg;

  // Block writes, the last partial block once the pipeline is empty
  wire pipe_empty = !raw_valid_reg && !beat_valid_reg && !group_valid_reg &&
      !lookup_valid_reg && !cw_valid_reg && (!bc_en_reg || left_reg == 0);
  wire flush_write = state_reg == ST_FLUSH && pipe_empty && fill_reg != 0;
  wire pad_write = state_reg == ST_PAD && block_room;
  wire full_write = ins_valid && ins_full;
  wire block_write = full_write || flush_write || pad_write;

  // Sector ends by a flush or a drain of its sector
  wire abort = state_reg != ST_IDLE && (dp_flush || cur_killed);

  // Beat acceptance
  wire data_ready = state_reg == ST_IDLE ? alloc_ok :
      (state_reg == ST_RECV && (!raw_valid_reg || raw_moves));
  wire ready_int = discard_reg || data_ready;
  wire accept = s_axis_tvalid && ready_int;
  wire discard_now = discard_reg || (abort && pkt_open_reg);
  wire take = accept && !discard_now;
  wire start = state_reg == ST_IDLE && take;
  wire [`WP_BEAT_CNT_W-1:0] beat_index = state_reg == ST_IDLE ? {`WP_BEAT_CNT_W{1'b0}} :
      beat_count_reg;
  wire [`WP_BEAT_CNT_W-1:0] take_last = state_reg == ST_IDLE ? bind_beat_last : beat_last;
  wire take_final = beat_index == take_last;
  wire zero_beat = state_reg == ST_ZFILL && (!raw_valid_reg || raw_moves);
  wire short_now = take && s_axis_tlast && !take_final;
  wire long_now = take && !s_axis_tlast && take_final;

  reg fill_done_reg;
  reg short_reg;
  reg long_reg;

  // Packet framing, sector state and beat count
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      pkt_open_reg   <= 1'b0;
      discard_reg    <= 1'b0;
      beat_count_reg <= {`WP_BEAT_CNT_W{1'b0}};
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
        state_reg      <= ST_IDLE;
        beat_count_reg <= {`WP_BEAT_CNT_W{1'b0}};
      end else begin
        // Count received and zero beats
        if (take || zero_beat) begin
          beat_count_reg <= (take ? beat_index : beat_count_reg) + 1'b1;
        end

        // Advance the sector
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
          ST_FLUSH: begin
            if (pipe_empty) begin
              state_reg <= ST_PAD;
            end
          end
          ST_PAD: begin
            if (!block_room) begin
              state_reg     <= ST_IDLE;
              fill_done_reg <= 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Bind the sector settings at its first beat
  always @(posedge clk) begin
    if (!rst_n) begin
      size4k_reg      <= 1'b0;
      nsys_reg        <= {`WP_NB_W{1'b0}};
      bc_en_reg       <= 1'b0;
      bc_bank_reg     <= 1'b0;
      m_select_reg    <= {{(DATA_W - 1) {1'b0}}, 1'b1};
      n_select_reg    <= {CW_W{1'b0}};
      group_bits_reg  <= 5'd16;
      group_coded_reg <= {COUNT_W{1'b0}};
      scr_en_reg      <= 1'b0;
    end else if (start) begin
      size4k_reg      <= bind_word[`WP_W_SIZE4K_BIT];
      nsys_reg        <= bind_nb - {3'd0, bind_mb};
      bc_en_reg       <= bind_word[`WP_W_BC_EN_BIT];
      bc_bank_reg     <= bind_word[`WP_W_BC_BANK_BIT];
      m_select_reg    <= {{(DATA_W - 1) {1'b0}}, 1'b1} << (bind_m_safe - 4'd1);
      n_select_reg    <= n_select_bind;
      group_bits_reg  <= bind_group_bits;
      group_coded_reg <= bind_group_coded;
      scr_en_reg      <= bind_word[`WP_W_SCR_EN_BIT];
    end
  end

  // Raw beat stage, taking a received or a zero beat
  always @(posedge clk) begin
    if (!rst_n) begin
      raw_valid_reg <= 1'b0;
      raw_data_reg  <= {BEAT_W{1'b0}};
      raw_end_reg   <= 1'b0;
      lfsr_reg      <= SEED_DEFAULT;
    end else if (abort) begin
      raw_valid_reg <= 1'b0;
    end else begin
      if (raw_valid_reg && raw_moves) begin
        raw_valid_reg <= 1'b0;
      end
      if (take || zero_beat) begin
        raw_valid_reg <= 1'b1;
        raw_data_reg  <= take ? s_axis_tdata : {BEAT_W{1'b0}};
        raw_end_reg   <= take ? take_final : beat_count_reg == beat_last;
      end

      // Restart the scrambler for every sector
      if (start) begin
        lfsr_reg <= bind_seed == 16'd0 ? SEED_DEFAULT : bind_seed;
      end else if (raw_valid_reg && raw_moves) begin
        lfsr_reg <= lfsr_next;
      end
    end
  end

  // Window: beats enter it, groups leave it
  reg [BEAT_W-1:0] cur_new;
  reg              cur_valid_new;
  reg              cur_end_new;
  reg [BEAT_W-1:0] next_new;
  reg              next_valid_new;
  reg              next_end_new;
  reg [ PTR_W-1:0] ptr_new;

  always @(*) begin
    cur_new        = cur_reg;
    cur_valid_new  = cur_valid_reg;
    cur_end_new    = cur_end_reg;
    next_new       = next_reg;
    next_valid_new = next_valid_reg;
    next_end_new   = next_end_reg;
    ptr_new        = ptr_reg;
    if (group_fire) begin
      ptr_new = ptr_sum[PTR_W-1:0];
      if (group_last) begin
        cur_valid_new  = 1'b0;
        next_valid_new = 1'b0;
        ptr_new        = {PTR_W{1'b0}};
      end else if (ptr_sum[PTR_W]) begin
        cur_new        = next_new;
        cur_valid_new  = next_valid_new;
        cur_end_new    = next_end_new;
        next_valid_new = 1'b0;
      end
    end
    if (raw_valid_reg && bc_en_reg && !next_valid_reg) begin
      if (!cur_valid_new) begin
        cur_new       = raw_scrambled;
        cur_valid_new = 1'b1;
        cur_end_new   = raw_end_reg;
      end else begin
        next_new       = raw_scrambled;
        next_valid_new = 1'b1;
        next_end_new   = raw_end_reg;
      end
    end
  end

  // A new or aborted sector starts from an empty window at bit zero
  always @(posedge clk) begin
    if (!rst_n) begin
      cur_reg         <= {BEAT_W{1'b0}};
      cur_valid_reg   <= 1'b0;
      cur_end_reg     <= 1'b0;
      next_reg        <= {BEAT_W{1'b0}};
      next_valid_reg  <= 1'b0;
      next_end_reg    <= 1'b0;
      ptr_reg         <= {PTR_W{1'b0}};
      left_reg        <= {LEFT_W{1'b0}};
      group_valid_reg <= 1'b0;
      group_reg       <= {GROUP_W{1'b0}};
      group_mask_reg  <= {GROUP_W{1'b0}};
    end else if (abort || start) begin
      cur_valid_reg   <= 1'b0;
      next_valid_reg  <= 1'b0;
      ptr_reg         <= {PTR_W{1'b0}};
      left_reg        <= start ? bind_bits : {LEFT_W{1'b0}};
      group_valid_reg <= 1'b0;
    end else begin
      cur_reg         <= cur_new;
      cur_valid_reg   <= cur_valid_new;
      cur_end_reg     <= cur_end_new;
      next_reg        <= next_new;
      next_valid_reg  <= next_valid_new;
      next_end_reg    <= next_end_new;
      ptr_reg         <= ptr_new;
      group_valid_reg <= group_fire;
      if (group_fire) begin
        left_reg       <= group_last ? {LEFT_W{1'b0}} : left_reg - {12'd0, group_bits_reg};
        group_reg      <= group_bits;
        group_mask_reg <= group_mask;
      end
    end
  end

  // Lookup, codeword and bypass stages
  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_reg      <= 1'b0;
      lookup_word_valid_reg <= {WORDS{1'b0}};
      cw_valid_reg          <= 1'b0;
      cw_bits_reg           <= {PACK_W{1'b0}};
      beat_valid_reg        <= 1'b0;
      beat_bits_reg         <= {BEAT_W{1'b0}};
    end else if (abort) begin
      lookup_valid_reg <= 1'b0;
      cw_valid_reg     <= 1'b0;
      beat_valid_reg   <= 1'b0;
    end else begin
      lookup_valid_reg      <= lookup_fire;
      lookup_word_valid_reg <= word_valid;
      cw_valid_reg          <= lookup_valid_reg;
      cw_bits_reg           <= coded_bits;

      // Bypass: scrambled beats go straight to insertion
      beat_valid_reg        <= raw_valid_reg && !bc_en_reg;
      beat_bits_reg         <= raw_scrambled;
    end
  end

  // Assemble 384-bit blocks, then close the region with the last partial
  // block and zero pad blocks
  always @(posedge clk) begin
    if (!rst_n) begin
      asm_reg   <= {Z{1'b0}};
      fill_reg  <= {FILL_W{1'b0}};
      block_reg <= {`WP_NB_W{1'b0}};
    end else if (abort || start) begin
      asm_reg   <= {Z{1'b0}};
      fill_reg  <= {FILL_W{1'b0}};
      block_reg <= {`WP_NB_W{1'b0}};
    end else begin
      if (ins_valid) begin
        if (ins_full) begin
          asm_reg  <= {{(Z - PACK_W) {1'b0}}, ins_merged[INS_W-1:Z]};
          fill_reg <= fill_sum[FILL_W-1:0] - Z[FILL_W-1:0];
        end else begin
          asm_reg  <= ins_merged[Z-1:0];
          fill_reg <= fill_sum[FILL_W-1:0];
        end
      end else if (flush_write) begin
        asm_reg  <= {Z{1'b0}};
        fill_reg <= {FILL_W{1'b0}};
      end
      if (block_write && block_room) begin
        block_reg <= block_reg + 1'b1;
      end
    end
  end

  assign s_axis_tready = rst_n && ready_int;
  assign alloc         = start;
  assign fill_done     = fill_done_reg;
  assign wr_en         = block_write && block_room && !abort;
  assign wr_addr       = block_reg;
  assign wr_data       = full_write ? ins_merged[Z-1:0] : (pad_write ? {Z{1'b0}} : asm_reg);
  assign discard       = discard_reg;
  assign fault_short   = short_reg;
  assign fault_long    = long_reg;

endmodule
