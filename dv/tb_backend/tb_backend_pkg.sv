// Back-end bench classes
`include "wp_defs.vh"

package tb_backend_pkg;

  // Register map
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_CTRL = 16'h004;
  localparam logic [15:0] REG_CMD = 16'h008;
  localparam logic [15:0] REG_STATUS = 16'h00C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h014;
  localparam logic [15:0] REG_Z_FORMAT = 16'h100;
  localparam logic [15:0] REG_Z_BCODE = 16'h104;
  localparam logic [15:0] REG_Z_CODED = 16'h108;
  localparam logic [15:0] REG_Z_TARGET = 16'h10C;
  localparam logic [15:0] REG_Z_DDNP0 = 16'h110;
  localparam logic [15:0] REG_Z_DET = 16'h130;
  localparam logic [15:0] REG_Z_SYNC = 16'h160;
  localparam logic [15:0] REG_Z_FRAME = 16'h164;
  localparam logic [15:0] REG_Z_LEAD = 16'h168;
  localparam logic [15:0] REG_Z_START = 16'h16C;
  localparam logic [15:0] RETRY_OFFSET = 16'h200;
  localparam logic [15:0] WIN_EDGE = 16'h1000;
  localparam logic [15:0] WIN_CODEBOOK = 16'h1800;
  localparam logic [15:0] WIN_BRANCH = 16'h1C00;
  localparam logic [15:0] REG_EDGE_PARAM = 16'h1D00;
  localparam logic [31:0] ID_VALUE = 32'h5750_0100;

  // Register fields and command codes
  localparam int CTRL_HOLD_EN = 0;
  localparam int CTRL_FLUSH = 1;
  localparam int STATUS_HELD = 1;
  localparam int STATUS_SEQ_LSB = 16;
  localparam logic [3:0] OP_COMMIT = 4'd1;
  localparam logic [3:0] OP_OPEN = 4'd2;
  localparam logic [3:0] OP_CLOSE = 4'd3;
  localparam logic [3:0] OP_RETRY = 4'd4;
  localparam logic [3:0] OP_RELEASE = 4'd5;
  localparam int TABLE_EDGE = 0;
  localparam int TABLE_CODEBOOK = 1;
  localparam int TABLE_BRANCH = 2;

  // Outcome codes and interrupt bits
  localparam int OUT_GOOD = 0;
  localparam int OUT_NOCONV = 1;
  localparam int OUT_NOSYNC = 2;
  localparam int OUT_TRUNC = 3;
  localparam int OUT_OVERRUN = 4;
  localparam int OUT_FLUSHED = 5;
  localparam int IRQ_HOLD = 2;
  localparam int IRQ_OVERRUN = 3;
  localparam int IRQ_FLUSH = 7;

  // Status bits that may change between the beats of a packet
  localparam logic [`WP_TUSER_W-1:0] TUSER_BEAT_MASK = 40'h00_0000_0087;

  // Replay status fields of the model
  localparam int RS_CONVERGED = 0;
  localparam int RS_ITERS = 1;
  localparam int RS_UNSAT = 2;
  localparam int RS_INVALID = 3;
  localparam int RS_MISMATCH = 5;
  localparam int RS_GLOBAL = 6;

  // Sector kinds the framer stand-in can send
  localparam int KIND_CODEWORD = 0;
  localparam int KIND_NOSYNC = 1;
  localparam int KIND_TRUNC = 2;

  // Model calls
  import "DPI-C" function int wp_dpi_code_open(string path);
  import "DPI-C" function int wp_dpi_code_info(
    int h,
    int what
  );
  import "DPI-C" function int wp_dpi_code_word(
    int h,
    int i
  );
  import "DPI-C" function int wp_dpi_codebook_open(string path);
  import "DPI-C" function int wp_dpi_codebook_word(
    int h,
    int data
  );
  import "DPI-C" function int wp_dpi_branch_open(string path);
  import "DPI-C" function int wp_dpi_branch_word(
    int h,
    int pos
  );
  import "DPI-C" function int tbb_sector_build(
    int id,
    int code_h,
    int book_h,
    int pper,
    int size4k,
    int scr_en,
    int scr_seed,
    int pre_en,
    int start,
    input int taps[5],
    real sigma,
    int flips,
    int data_seed,
    int noise_seed
  );
  import "DPI-C" function longint tbb_user_beat(
    int id,
    int i
  );
  import "DPI-C" function int tbb_beat_data(
    int id,
    int b
  );
  import "DPI-C" function int tbb_beat_erase(
    int id,
    int b
  );
  import "DPI-C" function void tbb_dut_llr(
    int id,
    int pass,
    int word,
    input bit [191:0] data
  );
  import "DPI-C" function void tbb_dut_clear(int id);
  import "DPI-C" function int tbb_replay(
    int id,
    int code_h,
    int book_h,
    int bt_h,
    input int bind_words[9],
    int scr_en,
    int scr_seed,
    int lbud,
    int glob,
    int loc
  );
  import "DPI-C" function longint tbb_expect_beat(int i);
  import "DPI-C" function int tbb_expect_status(int field);
  import "DPI-C" function int tbb_compare_llr(
    int id,
    int pass,
    output int seen,
    output int first_bad
  );
  import "DPI-C" function int tbb_sector_difficulty(
    int id,
    int code_h,
    int book_h,
    int bt_h,
    input int bind_words[9],
    int scr_en,
    int scr_seed,
    int lbud,
    int gbud
  );

  // Model handles of the loaded table banks
  int bank_code[2] = '{-1, -1};
  int bank_book[2] = '{-1, -1};
  int bank_branch[2] = '{-1, -1};

  // Check counters of the running test
  int unsigned checks_passed;
  int unsigned checks_failed;
  bit verbose = 0;

  function automatic string outcome_name(int code);
    case (code)
      OUT_GOOD: return "good";
      OUT_NOCONV: return "not converged";
      OUT_NOSYNC: return "no sync";
      OUT_TRUNC: return "truncated";
      OUT_OVERRUN: return "overrun";
      OUT_FLUSHED: return "flushed";
      default: return $sformatf("code %0d", code);
    endcase
  endfunction

  function automatic void fail(string message);
    checks_failed++;
    $display("tb_backend:   FAIL %s", message);
  endfunction

  function automatic void pass(string message);
    checks_passed++;
    if (verbose) $display("tb_backend:   ok %s", message);
  endfunction

  function automatic void check(bit condition, string message);
    if (condition) pass(message);
    else fail(message);
  endfunction

  function automatic void check_eq(string what, logic [63:0] seen, logic [63:0] expected);
    if (seen === expected) pass(what);
    else fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
  endfunction

  // Back-end part of a zone
  class tbb_zone;
    bit size4k = 0;
    int nb = 16;
    int mb = 4;
    int pper = 0;
    bit ebank = 0;
    bit bc_en = 0;
    bit bc_bank = 0;
    bit bt_en = 0;
    bit bt_bank = 0;
    bit scr_en = 1;
    bit pre_en = 0;
    int bc_m = 0;
    int bc_n = 0;
    int bt_len = 1;
    bit [15:0] scr_seed = 16'h2468;
    int coded = 4096;
    int target[5] = '{8, 16, 24, 16, 8};
    int ddnp_pred[8];
    int ddnp_weight[8];
    int ddnp_bias[8];
    int pmem = 32;
    int sdet = 8;
    int sdec = 8;
    int gbud = 4;
    int lbud = 5;
    bit [15:0] sync_pri = 16'h06B9;
    bit [15:0] sync_bak = 16'h06C2;
    int lead = 877;
    int start = 2;

    function new();
      foreach (ddnp_pred[c]) begin
        ddnp_pred[c]   = 0;
        ddnp_weight[c] = 13;
        ddnp_bias[c]   = 0;
      end
    endfunction

    function automatic int beats();
      return size4k ? 512 : 64;
    endfunction

    function automatic int user_bits();
      return size4k ? 32768 : 4096;
    endfunction

    function automatic int codeword_bits();
      return nb * `WP_Z;
    endfunction

    // Set every DDNP weight for white noise of a deviation in sample units
    function automatic void weight_for(real sigma);
      int w = (sigma <= 2.0) ? 63 : int'(128.0 / sigma + 0.5);
      if (w > 63) w = 63;
      foreach (ddnp_weight[c]) ddnp_weight[c] = w;
    endfunction

    // Pack one zone register
    function automatic logic [31:0] word(logic [15:0] offset);
      logic [31:0] value = 0;
      case (offset)
        REG_Z_FORMAT: begin
          value[0] = size4k;
          value[7:1] = 7'(nb);
          value[11:8] = 4'(mb);
          value[18:12] = 7'(pper);
          value[19] = ebank;
          value[20] = bc_en;
          value[21] = bc_bank;
          value[22] = bt_en;
          value[23] = bt_bank;
          value[24] = scr_en;
          value[25] = pre_en;
        end
        REG_Z_BCODE: begin
          value[3:0]   = 4'(bc_m);
          value[7:4]   = 4'(bc_n);
          value[12:8]  = 5'(bt_len);
          value[31:16] = scr_seed;
        end
        REG_Z_CODED: value[15:0] = 16'(coded);
        REG_Z_TARGET: begin
          for (int i = 0; i < 5; i++) value[6*i+:6] = 6'(target[i]);
        end
        REG_Z_DET: begin
          value[6:0]   = 7'(pmem);
          value[10:7]  = 4'(sdet);
          value[14:11] = 4'(sdec);
          value[17:15] = 3'(gbud);
          value[21:18] = 4'(lbud);
        end
        REG_Z_SYNC:  value = {sync_bak, sync_pri};
        REG_Z_FRAME: begin
          value[7:0]   = 8'd128;
          value[10:8]  = 3'd2;
          value[18:11] = 8'd160;
          value[26:19] = 8'd32;
        end
        REG_Z_LEAD:  value[15:0] = 16'(lead);
        REG_Z_START: value[3:0] = 4'(start);
        default: begin
          if (offset >= REG_Z_DDNP0 && offset < REG_Z_DDNP0 + 32) begin
            int c = (offset - REG_Z_DDNP0) / 4;
            value[5:0]   = 6'(ddnp_pred[c]);
            value[11:6]  = 6'(ddnp_weight[c]);
            value[17:12] = 6'(ddnp_bias[c]);
          end
        end
      endcase
      return value;
    endfunction

    function automatic void offsets(ref logic [15:0] list[$]);
      list.delete();
      list.push_back(REG_Z_FORMAT);
      list.push_back(REG_Z_BCODE);
      list.push_back(REG_Z_CODED);
      list.push_back(REG_Z_TARGET);
      for (int c = 0; c < 8; c++) list.push_back(REG_Z_DDNP0 + 16'(4 * c));
      list.push_back(REG_Z_DET);
      list.push_back(REG_Z_SYNC);
      list.push_back(REG_Z_FRAME);
      list.push_back(REG_Z_LEAD);
      list.push_back(REG_Z_START);
    endfunction

    // Place the zone at its binding-record positions, tuning from another zone if given
    function automatic void bind_words(output int words[9], input tbb_zone tune = null);
      logic [`WP_BIND_W-1:0] record = '0;
      logic [287:0] padded;
      tbb_zone t = (tune == null) ? this : tune;
      record[`WP_B_SIZE4K_BIT] = size4k;
      record[`WP_B_NB_LSB+:7] = 7'(nb);
      record[`WP_B_MB_LSB+:4] = 4'(mb);
      record[`WP_B_PPER_LSB+:7] = 7'(pper);
      record[`WP_B_EBANK_BIT] = ebank;
      record[`WP_B_BC_EN_BIT] = bc_en;
      record[`WP_B_BC_M_LSB+:4] = 4'(bc_m);
      record[`WP_B_BC_N_LSB+:4] = 4'(bc_n);
      record[`WP_B_BC_BANK_BIT] = bc_bank;
      record[`WP_B_BT_EN_BIT] = bt_en;
      record[`WP_B_BT_BANK_BIT] = bt_bank;
      record[`WP_B_BT_LEN_LSB+:5] = 5'(bt_len);
      record[`WP_B_SCR_EN_BIT] = scr_en;
      record[`WP_B_SCR_SEED_LSB+:16] = scr_seed;
      record[`WP_B_PRE_EN_BIT] = pre_en;
      record[`WP_B_START_LSB+:4] = 4'(start);
      record[`WP_B_CODED_LSB+:16] = 16'(coded);
      for (int i = 0; i < 5; i++) record[`WP_B_TARGET_LSB+6*i+:6] = 6'(target[i]);
      for (int c = 0; c < 8; c++) begin
        record[`WP_B_DDNP_LSB+18*c+:6] = 6'(t.ddnp_pred[c]);
        record[`WP_B_DDNP_LSB+18*c+6+:6] = 6'(t.ddnp_weight[c]);
        record[`WP_B_DDNP_LSB+18*c+12+:6] = 6'(t.ddnp_bias[c]);
      end
      record[`WP_B_PMEM_LSB+:7] = 7'(t.pmem);
      record[`WP_B_GBUD_LSB+:3] = 3'(t.gbud);
      record[`WP_B_LBUD_LSB+:4] = 4'(t.lbud);
      record[`WP_B_SDET_LSB+:4] = 4'(t.sdet);
      record[`WP_B_SDEC_LSB+:4] = 4'(t.sdec);
      padded = 288'(record);
      for (int i = 0; i < 9; i++) words[i] = int'(padded[32*i+:32]);
    endfunction

    function automatic tbb_zone copy();
      tbb_zone other = new();
      other.size4k = size4k;
      other.nb = nb;
      other.mb = mb;
      other.pper = pper;
      other.ebank = ebank;
      other.bc_en = bc_en;
      other.bc_bank = bc_bank;
      other.bt_en = bt_en;
      other.bt_bank = bt_bank;
      other.scr_en = scr_en;
      other.pre_en = pre_en;
      other.bc_m = bc_m;
      other.bc_n = bc_n;
      other.bt_len = bt_len;
      other.scr_seed = scr_seed;
      other.coded = coded;
      other.target = target;
      other.ddnp_pred = ddnp_pred;
      other.ddnp_weight = ddnp_weight;
      other.ddnp_bias = ddnp_bias;
      other.pmem = pmem;
      other.sdet = sdet;
      other.sdec = sdec;
      other.gbud = gbud;
      other.lbud = lbud;
      other.sync_pri = sync_pri;
      other.sync_bak = sync_bak;
      other.lead = lead;
      other.start = start;
      return other;
    endfunction
  endclass

  // One sector as the framer stand-in sends it and the scoreboard expects it
  class tbb_sector;
    string name;
    int id;
    int kind = KIND_CODEWORD;
    tbb_zone zone;
    tbb_zone tune;
    int truncate_beats = 0;
    int book_model = -1;
    bit exact = 0;
    bit model_check = 1;
    bit [7:0] outcomes_allowed = 8'hFF;
    logic [63:0] data[];

    // Seen on the way through
    bit [7:0] seq;
    int gate_index = -1;
    longint gate_cycle = -1;
    longint first_beat_cycle = -1;
    longint done_cycle = -1;
    longint lead_cycle = -1;
    longint decode_done_cycles[$];
    longint cut_cycle = -1;
    bit retried = 0;

    // Packet
    bit seen = 0;
    logic [`WP_TUSER_W-1:0] status_seen;
    longint first_cycle;
    longint last_cycle;

    function new(string name, tbb_zone zone, int id);
      this.name = name;
      this.zone = zone;
      this.id   = id;
    endfunction

    function automatic int beats();
      return zone.beats();
    endfunction
  endclass

  // One packet seen on m_axis
  class tbb_packet;
    logic [63:0] data[$];
    logic [`WP_TUSER_W-1:0] user[$];
    longint first_cycle;
    longint last_cycle;
  endclass

  // APB4 requester
  class tbb_apb;
    virtual tb_backend_if vif;
    int timeout_cycles = 64;

    function new(virtual tb_backend_if vif);
      this.vif = vif;
    endfunction

    task automatic idle();
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.pstrb <= '0;
    endtask

    // Run one transfer from the next falling edge, or from now if start_now is set
    task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                           output logic [31:0] rdata, output bit error, output bit done,
                           input bit start_now = 0);
      rdata = 'x;
      error = 1'b0;
      done  = 1'b0;
      if (!start_now) @(negedge vif.clk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : 32'h0;
      vif.pstrb <= write ? 4'hF : 4'h0;
      @(negedge vif.clk);
      vif.penable <= 1'b1;
      for (int i = 0; i < timeout_cycles; i++) begin
        #1;
        if (vif.pready === 1'b1) begin
          rdata = vif.prdata;
          error = (vif.pslverr !== 1'b0);
          done  = 1'b1;
          break;
        end
        @(negedge vif.clk);
      end
      @(negedge vif.clk);
      idle();
      if (!done)
        fail($sformatf("APB access 0x%04h: no PREADY in %0d cycles", addr, timeout_cycles));
    endtask

    task automatic write(logic [15:0] addr, logic [31:0] data);
      logic [31:0] unused;
      bit error;
      bit done;
      access (1'b1, addr, data, unused, error, done);
      if (done) check(!error, $sformatf("APB write 0x%04h = 0x%08h accepted", addr, data));
    endtask

    task automatic read(logic [15:0] addr, output logic [31:0] data);
      bit error;
      bit done;
      access (1'b0, addr, 32'h0, data, error, done);
      if (done) check(!error, $sformatf("APB read 0x%04h accepted", addr));
    endtask
  endclass

  // Firmware model
  class tbb_fw;
    tbb_apb apb;

    function new(tbb_apb apb);
      this.apb = apb;
    endfunction

    function automatic logic [31:0] cmd_word(logic [3:0] op, int table_sel = 0, int bank = 0);
      logic [31:0] value = 0;
      value[3:0] = op;
      value[5:4] = 2'(table_sel);
      value[6]   = 1'(bank);
      return value;
    endfunction

    // Issue a command and return whether it was refused
    task automatic command(logic [3:0] op, int table_sel, int bank, output bit refused);
      logic [31:0] unused;
      bit done;
      apb.access(1'b1, REG_CMD, cmd_word(op, table_sel, bank), unused, refused, done);
      if (!done) refused = 1'b1;
    endtask

    task automatic program_zone(tbb_zone zone);
      logic [15:0] list[$];
      zone.offsets(list);
      foreach (list[i]) apb.write(list[i], zone.word(list[i]));
    endtask

    task automatic program_retry(tbb_zone zone);
      for (int c = 0; c < 8; c++)
        apb.write(REG_Z_DDNP0 + RETRY_OFFSET + 16'(4 * c), zone.word(REG_Z_DDNP0 + 16'(4 * c)));
      apb.write(REG_Z_DET + RETRY_OFFSET, zone.word(REG_Z_DET));
    endtask

    task automatic program_and_commit(tbb_zone zone);
      bit refused;
      program_zone(zone);
      command(OP_COMMIT, 0, 0, refused);
      check(!refused, "zone commit accepted");
    endtask

    // Open a bank, write its entries and close it
    task automatic load_table(int table_sel, int bank, logic [31:0] entries[$],
                              logic [31:0] edge_param, output bit refused);
      logic [15:0] base;
      command(OP_OPEN, table_sel, bank, refused);
      if (refused) return;
      case (table_sel)
        TABLE_EDGE: base = WIN_EDGE;
        TABLE_CODEBOOK: base = WIN_CODEBOOK;
        default: base = WIN_BRANCH;
      endcase
      foreach (entries[i]) apb.write(base + 16'(4 * i), entries[i]);
      if (table_sel == TABLE_EDGE) apb.write(REG_EDGE_PARAM, edge_param);
      command(OP_CLOSE, table_sel, bank, refused);
      check(!refused, $sformatf("close of table %0d bank %0d accepted", table_sel, bank));
    endtask
  endclass

  // m_axis sink with random or scheduled backpressure
  class tbb_sink;
    virtual tb_backend_if vif;
    mailbox #(tbb_packet) packets;
    int ready_percent = 100;
    longint stall_from = -1;
    longint stall_until = -1;
    int stop_after_beats = -1;
    bit stopped = 0;
    int max_beats = 4096;
    int unsigned dropped_partial = 0;

    function new(virtual tb_backend_if vif, mailbox#(tbb_packet) packets);
      this.vif = vif;
      this.packets = packets;
    endfunction

    task automatic run();
      tbb_packet packet = null;
      logic [63:0] held_data;
      logic [`WP_TUSER_W-1:0] held_user;
      logic held_last;
      bit holding = 0;
      forever begin
        @(negedge vif.clk);

        // Drop a partial packet on reset
        if (vif.rst_n !== 1'b1) begin
          if (packet != null) begin
            dropped_partial++;
            $display("tb_backend:   sink dropped a partial packet of %0d beats at reset",
                     packet.data.size());
            packet = null;
          end
          holding = 0;
          vif.m_axis_tready <= 1'b0;
          continue;
        end

        // Choose TREADY for the coming edge
        if (stop_after_beats >= 0 && packet != null && packet.data.size() >= stop_after_beats) begin
          vif.m_axis_tready <= 1'b0;
          stopped = 1;
        end else if (stall_from >= 0 && vif.cycle >= stall_from && vif.cycle < stall_until)
          vif.m_axis_tready <= 1'b0;
        else vif.m_axis_tready <= ($urandom_range(99) < ready_percent);
        #1;
        if (vif.m_axis_tvalid !== 1'b0 && vif.m_axis_tvalid !== 1'b1) begin
          fail($sformatf("m_axis TVALID unknown at cycle %0d", vif.cycle));
          continue;
        end
        if (vif.m_axis_tvalid !== 1'b1) begin
          if (holding)
            fail($sformatf("m_axis TVALID dropped without a transfer at cycle %0d", vif.cycle));
          holding = 0;
          continue;
        end

        // Hold the payload while waiting
        if (holding && (vif.m_axis_tdata !== held_data || vif.m_axis_tuser !== held_user ||
                        vif.m_axis_tlast !== held_last))
          fail($sformatf("m_axis payload changed while TREADY was low at cycle %0d", vif.cycle));
        held_data = vif.m_axis_tdata;
        held_user = vif.m_axis_tuser;
        held_last = vif.m_axis_tlast;
        if (vif.m_axis_tready !== 1'b1) begin
          holding = 1;
          continue;
        end
        holding = 0;

        // Take the beat
        if (packet == null) begin
          packet = new();
          packet.first_cycle = vif.cycle;
        end
        packet.data.push_back(vif.m_axis_tdata);
        packet.user.push_back(vif.m_axis_tuser);
        if (vif.m_axis_tlast === 1'b1 || packet.data.size() >= max_beats) begin
          packet.last_cycle = vif.cycle;
          packets.put(packet);
          packet = null;
        end
      end
    endtask
  endclass

endpackage
