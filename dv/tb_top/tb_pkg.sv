// Top-level bench classes
`include "wp_defs.vh"

package tb_pkg;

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
  localparam logic [15:0] REG_Z_ADAPT = 16'h134;
  localparam logic [15:0] REG_Z_COND = 16'h140;
  localparam logic [15:0] REG_Z_TIMING = 16'h144;
  localparam logic [15:0] REG_Z_GAIN = 16'h148;
  localparam logic [15:0] REG_Z_EQTAP0 = 16'h14C;
  localparam logic [15:0] REG_Z_SYNC = 16'h160;
  localparam logic [15:0] REG_Z_FRAME = 16'h164;
  localparam logic [15:0] REG_Z_LEAD = 16'h168;
  localparam logic [15:0] REG_Z_START = 16'h16C;
  localparam logic [15:0] ACTIVE_OFFSET = 16'h100;
  localparam logic [15:0] RETRY_OFFSET = 16'h200;
  localparam logic [15:0] REG_METRICS = 16'h400;
  localparam logic [15:0] REG_MET_EQ_ERR_SUM = 16'h400;
  localparam logic [15:0] REG_MET_EQ_ERR_COUNT = 16'h404;
  localparam logic [15:0] REG_MET_SYNC_ERR = 16'h408;
  localparam logic [15:0] REG_MET_FREQ = 16'h40C;
  localparam logic [15:0] REG_MET_AGC_GAIN = 16'h410;
  localparam logic [15:0] REG_MET_LOWREL = 16'h414;
  localparam logic [15:0] REG_MET_ITER = 16'h418;
  localparam logic [15:0] REG_MET_SECTORS = 16'h41C;
  localparam logic [15:0] REG_MET_FAILS = 16'h420;
  localparam logic [15:0] REG_MET_STALL_LAST = 16'h424;
  localparam logic [15:0] REG_MET_STALL_TOTAL = 16'h428;
  localparam logic [15:0] REG_MET_PHASE_ERR_SUM = 16'h42C;
  localparam logic [15:0] REG_MET_PHASE_ERR_COUNT = 16'h430;
  localparam logic [15:0] REG_MET_CUTS = 16'h434;
  localparam logic [15:0] REG_MET_OVERRUNS = 16'h438;
  localparam logic [15:0] REG_MET_SYNC_MISS = 16'h43C;
  localparam logic [15:0] REG_MET_SYNC_BACKUP = 16'h440;
  localparam logic [15:0] REG_MET_TA = 16'h444;
  localparam logic [15:0] REG_MET_CTRL = 16'h47C;
  localparam logic [15:0] WIN_EDGE = 16'h1000;
  localparam logic [15:0] WIN_CODEBOOK = 16'h1800;
  localparam logic [15:0] WIN_BRANCH = 16'h1C00;
  localparam logic [15:0] REG_EDGE_PARAM = 16'h1D00;

  // Register fields
  localparam int CTRL_HOLD_EN = 0;
  localparam int CTRL_FLUSH = 1;
  localparam int STATUS_ARMED = 0;
  localparam int STATUS_HELD = 1;
  localparam int STATUS_BUSY = 2;
  localparam int STATUS_OPEN_LSB = 3;
  localparam int STATUS_LOAD_ERR = 9;
  localparam int STATUS_SEQ_LSB = 16;

  // Command codes
  localparam logic [3:0] OP_COMMIT = 4'd1;
  localparam logic [3:0] OP_OPEN = 4'd2;
  localparam logic [3:0] OP_CLOSE = 4'd3;
  localparam logic [3:0] OP_RETRY = 4'd4;
  localparam logic [3:0] OP_RELEASE = 4'd5;
  localparam int TABLE_EDGE = 0;
  localparam int TABLE_CODEBOOK = 1;
  localparam int TABLE_BRANCH = 2;

  // Outcome codes
  localparam logic [2:0] OUT_GOOD = 3'd0;
  localparam logic [2:0] OUT_NOCONV = 3'd1;
  localparam logic [2:0] OUT_NOSYNC = 3'd2;
  localparam logic [2:0] OUT_TRUNC = 3'd3;
  localparam logic [2:0] OUT_OVERRUN = 3'd4;
  localparam logic [2:0] OUT_FLUSHED = 3'd5;

  // Status bits that may differ between beats
  localparam logic [`WP_TUSER_W-1:0] TUSER_BEAT_MASK = 40'h0000_0000_87;

  // Channel, front-end model and replay
  import "DPI-C" function int wp_dpi_code_open(string path);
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
  import "DPI-C" function int tb_sector_build(
    int code_h,
    int book_h,
    int pper,
    int size4k,
    int scr_en,
    int scr_seed,
    int pre_en,
    int pre_len,
    int sync_pri,
    int sync_bak,
    int bak_off,
    int post_len,
    int pattern,
    int seed
  );
  import "DPI-C" function longint tb_user_beat(int i);
  import "DPI-C" function void tb_sector_flip(int i);
  import "DPI-C" function int tb_sector_delay_primary(
    int pre_len,
    int sync_pri,
    int bak_off,
    int bits
  );
  import "DPI-C" function int tb_track_open(
    int  kind,
    real density,
    real ratio,
    real snr_db,
    real dc_frac,
    real jitter_frac,
    int  noiseless,
    real freq_offset,
    real phase,
    real adc_scale,
    int  seed
  );
  import "DPI-C" function int tb_track_set(
    int  param,
    real value
  );
  import "DPI-C" function longint tb_track_add(
    int gap_bits,
    int seed
  );
  import "DPI-C" function longint tb_track_bit_sample(longint bit_index);
  import "DPI-C" function void tb_track_skip(
    longint bits,
    int random_bits,
    int seed
  );
  import "DPI-C" function longint tb_track_bits();
  import "DPI-C" function void tb_track_noise(
    longint first,
    longint last,
    real sigma,
    int seed
  );
  import "DPI-C" function void tb_track_finish(int idle_bits);
  import "DPI-C" function longint tb_track_samples();
  import "DPI-C" function int tb_track_word(longint cycle);
  import "DPI-C" function void tb_fe_reset();
  import "DPI-C" function void tb_fe_config(input int words[9]);
  import "DPI-C" function int tb_fe_cycle(
    int adc_word,
    int rgate
  );
  import "DPI-C" function int tb_fe_out(int index);
  import "DPI-C" function int tb_record_field(
    int id,
    int what
  );
  import "DPI-C" function longint tb_record_metric(
    int id,
    int what
  );
  import "DPI-C" function int tb_zone_eq_tap(
    int kind,
    real density,
    int amplitude,
    int g0,
    int g1,
    int g2,
    int g3,
    int g4,
    int tap
  );
  import "DPI-C" function int tb_zone_agc_target(
    int kind,
    real density,
    int amplitude
  );
  import "DPI-C" function void tb_dut_beat(
    int ordinal,
    int index,
    int data,
    int erase
  );
  import "DPI-C" function void tb_dut_llr(
    int ordinal,
    int word,
    input bit [191:0] data
  );
  import "DPI-C" function int tb_compare_beats(int id);
  import "DPI-C" function int tb_expect(
    int id,
    int code_h,
    int book_h,
    int bt_h,
    input int bind_words[9],
    int scr_en,
    int scr_seed,
    int d,
    int lbud,
    int glob,
    int loc
  );
  import "DPI-C" function int tb_expect_device(
    int id,
    int code_h,
    int book_h,
    int bt_h,
    input int bind_words[9],
    int scr_en,
    int scr_seed,
    int d,
    int lbud,
    int glob,
    int loc
  );
  import "DPI-C" function longint tb_expect_beat(int i);
  import "DPI-C" function int tb_expect_status(int field);
  import "DPI-C" function int tb_compare_llr(
    int id,
    int n,
    output int seen
  );

  // Model run alone over a planned track
  import "DPI-C" function void tb_plan_reset();
  import "DPI-C" function int tb_plan_gate(
    longint rise,
    longint fall
  );
  import "DPI-C" function int tb_plan_run(
    input int fe_words[9],
    input int bind_words[9],
    int code_h,
    int book_h,
    int bt_h,
    int scr_en,
    int scr_seed,
    int d,
    int lbud,
    int gbud
  );
  import "DPI-C" function int tb_plan_result(
    int i,
    int what
  );
  import "DPI-C" function real tb_plan_error();
  localparam int PLAN_STATUS = 0;
  localparam int PLAN_GLOBAL = 1;
  localparam int PLAN_LOCAL = 2;
  localparam int PLAN_CONVERGED = 3;
  localparam int PLAN_UNSAT = 4;

  // Channel kinds and replay status fields of the model
  localparam int CH_TANH = 0;
  localparam int CH_LORENTZ = 1;
  localparam int CHP_MRA = 9;
  localparam int CHP_TA_START = 11;
  localparam int CHP_TA_AMP = 12;
  localparam int CHP_TA_RISE = 13;
  localparam int CHP_TA_DECAY = 14;
  localparam int RS_CONVERGED = 0;
  localparam int RS_ITERS = 1;
  localparam int RS_UNSAT = 2;
  localparam int RS_INVALID = 3;
  localparam int RS_MISMATCH = 5;
  localparam int RS_GLOBAL = 6;
  localparam int RS_LOWREL = 7;
  localparam int REC_STATUS = 0;
  localparam int REC_BACKUP = 1;
  localparam int REC_TA = 2;
  localparam int REC_SYNC_ERR = 3;
  localparam int REC_BEATS = 4;
  localparam int REC_PRIMARY_K = 6;
  localparam int FE_OK = 0;
  localparam int FE_NOSYNC = 1;
  localparam int FE_TRUNC = 2;

  // Model handles of the loaded table banks
  int bank_code[2] = '{-1, -1};
  int bank_book[2] = '{-1, -1};
  int bank_branch[2] = '{-1, -1};

  // Register header values
  import "DPI-C" function int tb_header_value(int index);

  // Failed bound assertions
  import "DPI-C" function void tb_assert_keep_going();
  import "DPI-C" function int tb_assert_failures();

  // Check counters of the running test
  int unsigned checks_passed;
  int unsigned checks_failed;
  bit verbose = 0;
  bit stage_check = 1;

  function automatic string outcome_name(int code);
    case (code)
      0: return "good";
      1: return "not converged";
      2: return "no sync";
      3: return "truncated";
      4: return "overrun";
      5: return "flushed";
      default: return $sformatf("code %0d", code);
    endcase
  endfunction

  function automatic void fail(string message);
    checks_failed++;
    $display("tb_top:   FAIL %s", message);
  endfunction

  function automatic void pass(string message);
    checks_passed++;
    if (verbose) $display("tb_top:   ok %s", message);
  endfunction

  function automatic void check(bit condition, string message);
    if (condition) pass(message);
    else fail(message);
  endfunction

  function automatic void check_eq(string what, logic [63:0] seen, logic [63:0] expected);
    if (seen === expected) pass(what);
    else fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
  endfunction

  // Zone setting set
  class tb_zone;
    real rate_gbps = 2.2;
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
    int bt_len = 0;
    bit [15:0] scr_seed = 16'h0001;
    int coded = 4096;
    int target[5] = '{1, 2, 3, 2, 1};
    int ddnp_pred[8];
    int ddnp_weight[8];
    int ddnp_bias[8];
    int pmem = 32;
    int sdet = 8;
    int sdec = 8;
    int gbud = 4;
    int lbud = 5;
    int dc_shift = 8;
    int mra = 0;
    int ta_thr = 0;
    int ta_ext = 0;
    int blc_shift = 0;
    int step = 0;
    int kp_acq = 0;
    int ki_acq = 0;
    int kp_trk = 0;
    int ki_trk = 0;
    int acq_len = 0;
    int agc_tgt = 0;
    int agc_shift = 0;
    int eq_mu = 0;
    bit eq_freeze = 0;
    int mrk_len = 0;
    int eq_gear = 0;
    int eq_glen = 0;
    int eq_tap[10];
    bit [15:0] sync_pri = 16'h0000;
    bit [15:0] sync_bak = 16'h0000;
    int pre_len = 128;
    int sync_tol = 0;
    int sync_win = 0;
    int bak_off = 0;
    int lead = 0;
    int start = 0;

    // Channel lines of a zone file
    real adc_scale = 16.0;
    real dc_frac = 0.0;
    real jitter_frac = 0.0;

    function new();
      foreach (ddnp_weight[c]) begin
        ddnp_pred[c]   = 0;
        ddnp_weight[c] = 32;
        ddnp_bias[c]   = 0;
      end
      foreach (eq_tap[i]) eq_tap[i] = 0;
    endfunction

    function automatic int beats();
      return size4k ? 512 : 64;
    endfunction

    function automatic int user_bits();
      return size4k ? 32768 : 4096;
    endfunction

    // Read the settings of a zone file, one name and value per line
    function automatic bit load(string path);
      int fd;
      int fields = 0;
      string line;
      string name;
      string text;
      int value;
      real number;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open zone file %s", path));
        return 0;
      end
      while ($fgets(
          line, fd
      ) > 0) begin
        if (line.len() == 0 || line[0] == "#") continue;
        if ($sscanf(line, "%s %s", name, text) != 2) continue;
        if (name.substr(0, 2) == "CH_") begin
          number = text.atoreal();
          case (name)
            "CH_RATE": rate_gbps = number;
            "CH_ADC_SCALE": adc_scale = number;
            "CH_DC_FRAC": dc_frac = number;
            "CH_JITTER_FRAC": jitter_frac = number;
            default: ;
          endcase
          continue;
        end
        value = (text.substr(0, 1) == "0x") ? int'(text.substr(2, text.len() - 1).atohex())
                                            : text.atoi();
        fields++;
        case (name)
          "SIZE4K": size4k = value[0];
          "NB": nb = value;
          "MB": mb = value;
          "PPER": pper = value;
          "EBANK": ebank = value[0];
          "BC_EN": bc_en = value[0];
          "BC_BANK": bc_bank = value[0];
          "BT_EN": bt_en = value[0];
          "BT_BANK": bt_bank = value[0];
          "SCR_EN": scr_en = value[0];
          "PRE_EN": pre_en = value[0];
          "BC_M": bc_m = value;
          "BC_N": bc_n = value;
          "BT_LEN": bt_len = value;
          "SCR_SEED": scr_seed = value[15:0];
          "CODED": coded = value;
          "PMEM": pmem = value;
          "SDET": sdet = value;
          "SDEC": sdec = value;
          "GBUD": gbud = value;
          "LBUD": lbud = value;
          "DC_SHIFT": dc_shift = value;
          "MRA": mra = value;
          "TA_THR": ta_thr = value;
          "TA_EXT": ta_ext = value;
          "BLC_SHIFT": blc_shift = value;
          "EQ_GEAR": eq_gear = value;
          "MRK_LEN": mrk_len = value;
          "EQ_GLEN": eq_glen = value;
          "STEP": step = value;
          "KP_ACQ": kp_acq = value;
          "KI_ACQ": ki_acq = value;
          "KP_TRK": kp_trk = value;
          "KI_TRK": ki_trk = value;
          "ACQ_LEN": acq_len = value;
          "AGC_TGT": agc_tgt = value;
          "AGC_SHIFT": agc_shift = value;
          "EQ_MU": eq_mu = value;
          "EQ_FREEZE": eq_freeze = value[0];
          "SYNC_PRI": sync_pri = value[15:0];
          "SYNC_BAK": sync_bak = value[15:0];
          "PRE_LEN": pre_len = value;
          "SYNC_TOL": sync_tol = value;
          "SYNC_WIN": sync_win = value;
          "BAK_OFF": bak_off = value;
          "LEAD": lead = value;
          "START": start = value;
          default: begin
            int position;
            if ($sscanf(name, "TARGET_G%d", position) == 1 && position >= 0 && position < 5)
              target[position] = value;
            else if ($sscanf(name, "EQ_TAP%d", position) == 1 && position >= 0 && position < 10)
              eq_tap[position] = value;
            else if (name.substr(0, 3) == "DDNP" && name.len() > 6 &&
                     $sscanf(name.substr(4, 4), "%d", position) == 1 && position >= 0 && position < 8) begin
              string field = name.substr(6, name.len() - 1);
              if (field == "PRED") ddnp_pred[position] = value;
              else if (field == "WEIGHT") ddnp_weight[position] = value;
              else if (field == "BIAS") ddnp_bias[position] = value;
              else fields--;
            end else begin
              fail($sformatf("unknown line %s in zone file %s", name, path));
              fields--;
            end
          end
        endcase
      end
      $fclose(fd);
      if (fields < 80) fail($sformatf("zone file %s gave only %0d settings", path, fields));
      return fields >= 80;
    endfunction

    // Pack one register of the zone set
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
        REG_Z_COND: begin
          value[3:0]   = 4'(dc_shift);
          value[9:4]   = 6'(mra);
          value[15:10] = 6'(ta_thr);
          value[23:16] = 8'(ta_ext);
          value[27:24] = 4'(blc_shift);
        end
        REG_Z_ADAPT: begin
          value[1:0] = 2'(eq_gear);
          value[7:2] = 6'(eq_glen);
        end
        REG_Z_TIMING: begin
          value[15:0]  = 16'(step);
          value[19:16] = 4'(kp_acq);
          value[23:20] = 4'(ki_acq);
          value[27:24] = 4'(kp_trk);
          value[31:28] = 4'(ki_trk);
        end
        REG_Z_GAIN: begin
          value[7:0] = 8'(acq_len);
          value[14:8] = 7'(agc_tgt);
          value[18:15] = 4'(agc_shift);
          value[22:19] = 4'(eq_mu);
          value[23] = eq_freeze;
          value[27:24] = 4'(mrk_len);
        end
        REG_Z_SYNC:  value = {sync_bak, sync_pri};
        REG_Z_FRAME: begin
          value[7:0]   = 8'(pre_len);
          value[10:8]  = 3'(sync_tol);
          value[18:11] = 8'(sync_win);
          value[26:19] = 8'(bak_off);
        end
        REG_Z_LEAD:  value[15:0] = 16'(lead);
        REG_Z_START: value[3:0] = 4'(start);
        default: begin
          if (offset >= REG_Z_DDNP0 && offset < REG_Z_DDNP0 + 32) begin
            int c = (offset - REG_Z_DDNP0) / 4;
            value[5:0]   = 6'(ddnp_pred[c]);
            value[11:6]  = 6'(ddnp_weight[c]);
            value[17:12] = 6'(ddnp_bias[c]);
          end else if (offset >= REG_Z_EQTAP0 && offset < REG_Z_EQTAP0 + 12) begin
            int first = 4 * ((offset - REG_Z_EQTAP0) / 4);
            for (int j = 0; j < 4; j++) begin
              if (first + j < 10) value[8*j+:8] = 8'(eq_tap[first+j]);
            end
          end
        end
      endcase
      return value;
    endfunction

    // Place the front-end settings at their fe_cfg positions
    function automatic void fe_words(output int words[9]);
      logic [`WP_FECFG_W-1:0] cfg = '0;
      logic [287:0] padded;
      cfg[`WP_F_DC_SHIFT_LSB+:4] = 4'(dc_shift);
      cfg[`WP_F_MRA_LSB+:6] = 6'(mra);
      cfg[`WP_F_TA_THR_LSB+:6] = 6'(ta_thr);
      cfg[`WP_F_TA_EXT_LSB+:8] = 8'(ta_ext);
      cfg[`WP_F_STEP_LSB+:16] = 16'(step);
      cfg[`WP_F_KP_ACQ_LSB+:4] = 4'(kp_acq);
      cfg[`WP_F_KI_ACQ_LSB+:4] = 4'(ki_acq);
      cfg[`WP_F_KP_TRK_LSB+:4] = 4'(kp_trk);
      cfg[`WP_F_KI_TRK_LSB+:4] = 4'(ki_trk);
      cfg[`WP_F_ACQ_LEN_LSB+:8] = 8'(acq_len);
      cfg[`WP_F_AGC_TGT_LSB+:7] = 7'(agc_tgt);
      cfg[`WP_F_AGC_SHIFT_LSB+:4] = 4'(agc_shift);
      cfg[`WP_F_EQ_MU_LSB+:4] = 4'(eq_mu);
      cfg[`WP_F_EQ_FREEZE_BIT] = eq_freeze;
      for (int i = 0; i < 10; i++) cfg[`WP_F_EQ_TAPS_LSB+8*i+:8] = 8'(eq_tap[i]);
      for (int i = 0; i < 5; i++) cfg[`WP_F_TARGET_LSB+6*i+:6] = 6'(target[i]);
      cfg[`WP_F_PRE_LEN_LSB+:8] = 8'(pre_len);
      cfg[`WP_F_SYNC_PRI_LSB+:16] = sync_pri;
      cfg[`WP_F_SYNC_BAK_LSB+:16] = sync_bak;
      cfg[`WP_F_SYNC_TOL_LSB+:3] = 3'(sync_tol);
      cfg[`WP_F_SYNC_WIN_LSB+:8] = 8'(sync_win);
      cfg[`WP_F_BAK_OFF_LSB+:8] = 8'(bak_off);
      cfg[`WP_F_LEAD_LSB+:16] = 16'(lead);
      cfg[`WP_F_NB_LSB+:7] = 7'(nb);
      padded = 288'(cfg);

      // Fields of the baseline loop, the LMS gear and the mark gear above bit 271
      padded[275:272] = 4'(blc_shift);
      padded[277:276] = 2'(eq_gear);
      padded[283:278] = 6'(eq_glen);
      padded[287:284] = 4'(mrk_len);
      for (int i = 0; i < 9; i++) words[i] = int'(padded[32*i+:32]);
    endfunction

    // Place the zone at its binding-record positions
    function automatic void bind_words(output int words[9], input tb_zone tune = null);
      logic [`WP_BIND_W-1:0] record = '0;
      logic [287:0] padded;
      tb_zone t = (tune == null) ? this : tune;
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

    // List the offsets of the zone set
    function automatic void offsets(ref logic [15:0] list[$]);
      list.delete();
      list.push_back(REG_Z_FORMAT);
      list.push_back(REG_Z_BCODE);
      list.push_back(REG_Z_CODED);
      list.push_back(REG_Z_TARGET);
      for (int c = 0; c < 8; c++) list.push_back(REG_Z_DDNP0 + 16'(4 * c));
      list.push_back(REG_Z_DET);
      list.push_back(REG_Z_ADAPT);
      list.push_back(REG_Z_COND);
      list.push_back(REG_Z_TIMING);
      list.push_back(REG_Z_GAIN);
      for (int k = 0; k < 3; k++) list.push_back(REG_Z_EQTAP0 + 16'(4 * k));
      list.push_back(REG_Z_SYNC);
      list.push_back(REG_Z_FRAME);
      list.push_back(REG_Z_LEAD);
      list.push_back(REG_Z_START);
    endfunction

    function automatic tb_zone copy();
      tb_zone other = new();
      other.rate_gbps = rate_gbps;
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
      other.dc_shift = dc_shift;
      other.mra = mra;
      other.ta_thr = ta_thr;
      other.ta_ext = ta_ext;
      other.blc_shift = blc_shift;
      other.eq_gear = eq_gear;
      other.mrk_len = mrk_len;
      other.eq_glen = eq_glen;
      other.step = step;
      other.kp_acq = kp_acq;
      other.ki_acq = ki_acq;
      other.kp_trk = kp_trk;
      other.ki_trk = ki_trk;
      other.acq_len = acq_len;
      other.agc_tgt = agc_tgt;
      other.agc_shift = agc_shift;
      other.eq_mu = eq_mu;
      other.eq_freeze = eq_freeze;
      other.eq_tap = eq_tap;
      other.sync_pri = sync_pri;
      other.sync_bak = sync_bak;
      other.pre_len = pre_len;
      other.sync_tol = sync_tol;
      other.sync_win = sync_win;
      other.bak_off = bak_off;
      other.lead = lead;
      other.start = start;
      other.adc_scale = adc_scale;
      other.dc_frac = dc_frac;
      other.jitter_frac = jitter_frac;
      return other;
    endfunction
  endclass


  // LDPC code read from a test case file
  class tb_code;
    string path;
    int nb;
    int mb;
    int pshift;
    int prow;
    int columns[$];
    int shifts[$];
    bit layer_end[$];

    // Read the header line and one edge per line
    function automatic bit load(string path);
      int fd;
      string line;
      int values[3];
      int header = 1;
      this.path = path;
      columns.delete();
      shifts.delete();
      layer_end.delete();
      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open code file %s", path));
        return 0;
      end
      while ($fgets(
          line, fd
      ) > 0) begin
        if (line.len() == 0 || line[0] == "#") continue;
        if (header) begin
          if ($sscanf(line, "%d %d %d %d", nb, mb, pshift, prow) != 4) begin
            fail($sformatf("bad header in %s", path));
            $fclose(fd);
            return 0;
          end
          header = 0;
        end else if ($sscanf(line, "%d %d %d", values[0], values[1], values[2]) == 3) begin
          columns.push_back(values[0]);
          shifts.push_back(values[1]);
          layer_end.push_back(values[2] != 0);
        end
      end
      $fclose(fd);
      return columns.size() > 0;
    endfunction

    function automatic logic [31:0] entry(int i);
      logic [31:0] value = 0;
      value[`WP_TEDGE_SHIFT_LSB+:9] = 9'(shifts[i]);
      value[`WP_TEDGE_COL_LSB+:7] = 7'(columns[i]);
      value[`WP_TEDGE_END_BIT] = layer_end[i];
      return value;
    endfunction

    function automatic void entries(ref logic [31:0] list[$]);
      list.delete();
      foreach (columns[i]) list.push_back(entry(i));
    endfunction

    function automatic logic [31:0] param();
      logic [31:0] value = 0;
      value[8:0]   = 9'(pshift);
      value[18:16] = 3'(prow);
      return value;
    endfunction
  endclass

  // APB4 requester
  class tb_apb;
    virtual tb_if vif;
    int timeout_cycles = 64;

    function new(virtual tb_if vif);
      this.vif = vif;
    endfunction

    // Drive the bus idle
    task automatic idle();
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.pstrb <= '0;
      vif.pprot <= '0;
    endtask

    // Run one transfer, starting at the next falling edge
    task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                           output logic [31:0] rdata, output bit error, output bit done,
                           input bit start_now = 0, input logic [3:0] strobe = 4'hF);
      rdata = 'x;
      error = 1'b0;
      done  = 1'b0;
      if (!start_now) @(negedge vif.clk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : 32'h0;
      vif.pstrb <= write ? strobe : 4'h0;
      vif.pprot <= 3'b000;
      @(negedge vif.clk);
      vif.penable <= 1'b1;

      // Sample just after the falling edge so the value seen is the one the next rising edge takes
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
        fail(
            $sformatf(
            "APB %s 0x%04h: no PREADY in %0d cycles", write ? "write" : "read", addr, timeout_cycles
            ));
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

    task automatic expect_read(logic [15:0] addr, logic [31:0] expected, string what,
                               logic [31:0] mask = 32'hFFFF_FFFF);
      logic [31:0] data;
      read(addr, data);
      check_eq($sformatf("%s (0x%04h)", what, addr), data & mask, expected & mask);
    endtask

    // Expect a write to end with PSLVERR
    task automatic expect_write_error(logic [15:0] addr, logic [31:0] data, string what);
      logic [31:0] unused;
      bit error;
      bit done;
      access (1'b1, addr, data, unused, error, done);
      if (done)
        check(error, $sformatf("%s: write 0x%04h = 0x%08h ends with PSLVERR", what, addr, data));
    endtask

    task automatic expect_read_error(logic [15:0] addr, string what);
      logic [31:0] unused;
      bit error;
      bit done;
      access (1'b0, addr, 32'h0, unused, error, done);
      if (done) check(error, $sformatf("%s: read 0x%04h ends with PSLVERR", what, addr));
    endtask
  endclass

  // Firmware model
  class tb_fw;
    tb_apb apb;

    function new(tb_apb apb);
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

    task automatic expect_command(logic [3:0] op, int table_sel, int bank, bit refused_expected,
                                  string what);
      bit refused;
      command(op, table_sel, bank, refused);
      check(refused == refused_expected, $sformatf(
            "%s: command op %0d table %0d bank %0d %s",
            what,
            op,
            table_sel,
            bank,
            refused_expected ? "refused" : "accepted"
            ));
    endtask

    // Write the zone into the shadow set
    task automatic program_zone(tb_zone zone);
      logic [15:0] list[$];
      zone.offsets(list);
      foreach (list[i]) apb.write(list[i], zone.word(list[i]));
    endtask

    // Write the tuning part into the retry set
    task automatic program_retry(tb_zone zone);
      for (int c = 0; c < 8; c++) begin
        apb.write(REG_Z_DDNP0 + RETRY_OFFSET + 16'(4 * c), zone.word(REG_Z_DDNP0 + 16'(4 * c)));
      end
      apb.write(REG_Z_DET + RETRY_OFFSET, zone.word(REG_Z_DET));
    endtask

    task automatic commit(output bit refused);
      command(OP_COMMIT, 0, 0, refused);
    endtask

    task automatic program_and_commit(tb_zone zone);
      bit refused;
      program_zone(zone);
      commit(refused);
      check(!refused, "zone commit accepted");
    endtask

    // Load one table bank: open, write entries, close
    task automatic load_table(int table_sel, int bank, logic [31:0] entries[$],
                              logic [31:0] edge_param = 0, output bit refused);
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
      check(!refused, $sformatf("close table %0d bank %0d accepted", table_sel, bank));
    endtask
  endclass

  // One sector as the formatter sends it and the scoreboard expects it
  class tb_sector;
    string name;
    int unsigned index;
    tb_zone zone;
    tb_zone tune;
    bit [7:0] seq;

    // Gate on the track, in absolute track cycles
    longint rise_cycle;
    longint fall_cycle;
    longint media_bits;

    // Expected result
    bit exact = 0;
    logic [63:0] data[];
    bit [7:0] outcomes_allowed = 8'hFF;
    bit model_check = 1;
    bit retried = 0;

    // Low-reliability LLRs of every detector pass, -1 where the model cannot tell
    int lowrel = -1;

    // Front-end record and what was seen
    bit registered = 0;
    int record = -1;
    bit seen = 0;
    logic [`WP_TUSER_W-1:0] status_seen;
    logic [`WP_TUSER_W-1:0] status_first;
    logic [`WP_TUSER_W-1:0] user_seen[$];
    logic [63:0] data_seen[$];
    longint gate_cycle;
    longint done_cycle;
    longint first_cycle;
    longint last_cycle;

    function new(string name, tb_zone zone);
      this.name = name;
      this.zone = zone;
    endfunction

    function automatic int beats();
      return zone.beats();
    endfunction

    function automatic tb_sector tail(string suffix);
      tb_sector other = new({name, suffix}, zone);
      other.rise_cycle  = rise_cycle;
      other.fall_cycle  = fall_cycle;
      other.model_check = model_check;
      return other;
    endfunction
  endclass

  // One packet seen on m_axis
  class tb_packet;
    logic [63:0] data[$];
    logic [`WP_TUSER_W-1:0] user[$];
    longint first_cycle;
    longint last_cycle;
  endclass

  // Formatter: plays the track on the ADC bus, raises the read gates, runs the front-end model
  class tb_formatter;
    virtual tb_if vif;
    mailbox #(tb_sector) gates;
    tb_sector schedule[$];
    tb_sector gated[$];
    tb_sector current;
    longint track_cycle = 0;
    bit playing = 0;
    int unsigned gate_count = 0;
    int unsigned records_seen = 0;
    bit previous_level = 0;
    bit configure = 0;
    int cfg_words[9];

    function new(virtual tb_if vif, mailbox#(tb_sector) gates);
      this.vif   = vif;
      this.gates = gates;
    endfunction

    // Forget every sector and restart the model with the device
    function automatic void reset();
      schedule.delete();
      gated.delete();
      current = null;
      gate_count = 0;
      records_seen = 0;
      previous_level = 0;
      configure = 0;
      playing = 0;
      track_cycle = 0;
      tb_fe_reset();
    endfunction

    function automatic int pending();
      return schedule.size() + (current != null ? 1 : 0);
    endfunction

    // Start a new track with a channel already opened
    function automatic void start_track();
      playing = 1;
      track_cycle = 0;
    endfunction

    function automatic void add(tb_sector sector);
      schedule.push_back(sector);
    endfunction

    // Register a rising edge that the device will see
    function automatic void gate_edge(tb_sector sector);
      sector.registered = 1;
      sector.index = gate_count;
      sector.seq = 8'(gate_count);
      sector.gate_cycle = vif.cycle;
      gate_count++;
      gated.push_back(sector);
      void'(gates.try_put(sector));
      sector.zone.fe_words(cfg_words);
      configure = 1;
      $display("tb_top:   gate %0d up for %s at cycle %0d", sector.index, sector.name, vif.cycle);
    endfunction

    task automatic run();
      int word;
      bit level;
      int record;
      forever begin
        @(negedge vif.clk);
        #2;
        word = playing ? tb_track_word(track_cycle) : 0;

        // Take the next sector when its gate is due
        if (current == null && schedule.size() > 0 && playing && schedule[0].rise_cycle <= track_cycle)
          current = schedule.pop_front();
        level = (current != null) && (track_cycle < current.fall_cycle);
        if (current != null && track_cycle >= current.fall_cycle) current = null;
        vif.adc_data <= 24'(word);
        vif.rgate <= level;
        if (playing) track_cycle++;

        // Hold the model in reset with the device
        if (vif.rst_n !== 1'b1) begin
          previous_level = 0;
          continue;
        end

        // Count the edge the device sees, including a gate high as reset ends
        if (level && !previous_level) begin
          if (current.registered) current = current.tail("_after_reset");
          gate_edge(current);
        end
        previous_level = level;

        // Step the model, and give it the new settings from the cycle after the edge
        record = tb_fe_cycle(word, level);
        if (configure && level) begin
          tb_fe_config(cfg_words);
          configure = 0;
        end
        if (record >= 0) begin
          if (records_seen < gated.size()) begin
            gated[records_seen].record = record;
            gated[records_seen].done_cycle = vif.cycle;
          end else fail($sformatf("front-end model finished sector %0d with no gate", record));
          records_seen++;
        end
      end
    endtask
  endclass

  // m_axis sink with backpressure
  class tb_sink;
    virtual tb_if vif;
    mailbox #(tb_packet) packets;
    int ready_percent = 100;
    longint stall_from = -1;
    longint stall_until = -1;
    int unsigned beat_count = 0;
    int unsigned dropped_partial = 0;
    int stop_after_beats = -1;
    bit stopped = 0;
    int max_beats = 4096;

    function new(virtual tb_if vif, mailbox#(tb_packet) packets);
      this.vif = vif;
      this.packets = packets;
    endfunction

    task automatic run();
      tb_packet packet = null;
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
            $display("tb_top:   sink dropped a partial packet of %0d beats at reset",
                     packet.data.size());
            packet = null;
          end
          holding = 0;
          vif.m_axis_tready <= 1'b0;
          continue;
        end

        // Choose ready for the coming edge
        if (stop_after_beats >= 0 && packet != null && packet.data.size() >= stop_after_beats) begin
          vif.m_axis_tready <= 1'b0;
          stopped = 1;
        end else if (stall_from >= 0 && vif.cycle >= stall_from && vif.cycle < stall_until)
          vif.m_axis_tready <= 1'b0;
        else vif.m_axis_tready <= ($urandom_range(99) < ready_percent);
        #1;
        if (vif.m_axis_tvalid !== 1'b0 && vif.m_axis_tvalid !== 1'b1) begin
          fail($sformatf("m_axis TVALID is unknown at cycle %0d", vif.cycle));
          continue;
        end
        if (vif.m_axis_tvalid !== 1'b1) begin
          if (holding)
            fail($sformatf("m_axis TVALID dropped without a transfer at cycle %0d", vif.cycle));
          holding = 0;
          continue;
        end

        // Payload must hold while waiting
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
        beat_count++;
        if (vif.m_axis_tlast === 1'b1 || packet.data.size() >= max_beats) begin
          packet.last_cycle = vif.cycle;
          packets.put(packet);
          packet = null;
        end
      end
    endtask
  endclass

  // Scoreboard: one packet per gate, in order, full length, status and data
  class tb_scoreboard;
    mailbox #(tb_sector) gates;
    mailbox #(tb_packet) packets;
    tb_sector done[$];
    int unsigned packets_seen = 0;
    int unsigned unmatched = 0;
    int unsigned data_errors = 0;
    int current_record;
    int current_bits;

    function new(mailbox#(tb_sector) gates, mailbox#(tb_packet) packets);
      this.gates   = gates;
      this.packets = packets;
    endfunction

    function automatic void reset();
      tb_sector unused_sector;
      tb_packet unused_packet;
      while (gates.try_get(
          unused_sector
      ) > 0) begin
      end
      while (packets.try_get(
          unused_packet
      ) > 0) begin
      end
      done.delete();
      packets_seen = 0;
      unmatched = 0;
    endfunction

    function automatic void report();
      if (unmatched > 4) $display("tb_top:   %0d more packets had no read gate", unmatched - 4);
    endfunction

    function automatic int outstanding();
      return gates.num();
    endfunction

    task automatic run();
      tb_packet packet;
      tb_sector sector;
      forever begin
        packets.get(packet);
        packets_seen++;
        if (gates.try_get(sector) <= 0) begin
          unmatched++;
          if (unmatched <= 4)
            fail($sformatf(
                 "packet of %0d beats with sequence %0d and no read gate left to match",
                 packet.data.size(),
                 packet.user[$][`WP_TU_SEQ_LSB+:`WP_TU_SEQ_W]
                 ));
          else checks_failed++;
          continue;
        end
        compare(sector, packet);
        done.push_back(sector);
      end
    endtask

    function automatic void compare(tb_sector sector, tb_packet packet);
      logic [`WP_TUSER_W-1:0] last_user = packet.user[$];
      int outcome = int'(last_user[`WP_TU_OUT_LSB+:`WP_OUT_W]);
      int bad_status = 0;
      sector.seen = 1;
      sector.status_seen = last_user;
      sector.status_first = packet.user[0];
      sector.user_seen = packet.user;
      sector.data_seen = packet.data;
      sector.first_cycle = packet.first_cycle;
      sector.last_cycle = packet.last_cycle;
      $display(
          "tb_top:   packet %0d for %s: %0d beats, seq %0d, %s, G %0d L %0d unsat %0d%s%s%s%s%s",
          sector.index, sector.name, packet.data.size(), last_user[`WP_TU_SEQ_LSB+:`WP_TU_SEQ_W],
          outcome_name(outcome), last_user[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W],
          last_user[`WP_TU_LOC_LSB+:`WP_TU_LOC_W], last_user[`WP_TU_UNSAT_LSB+:`WP_TU_UNSAT_W],
          last_user[`WP_TU_CUT_BIT] ? " cut" : "", last_user[`WP_TU_BACKUP_BIT] ? " backup" : "",
          last_user[`WP_TU_TA_BIT] ? " ta" : "", last_user[`WP_TU_RETRY_BIT] ? " retry" : "",
          last_user[`WP_TU_INVALID_BIT] ? " invalid" : "");

      // Length, order and constant status
      check_eq($sformatf("%s packet length", sector.name), packet.data.size(), sector.beats());
      check_eq($sformatf("%s sequence number", sector.name),
               last_user[`WP_TU_SEQ_LSB+:`WP_TU_SEQ_W], sector.seq);
      check_eq($sformatf("%s status bits 39:35", sector.name), last_user[39:35], 0);
      check_eq($sformatf("%s retry bit", sector.name), last_user[`WP_TU_RETRY_BIT], sector.retried);
      if (outcome == OUT_GOOD)
        check_eq($sformatf("%s reported good with zero syndrome", sector.name),
                 last_user[`WP_TU_UNSAT_LSB+:`WP_TU_UNSAT_W], 0);
      check(!$isunknown(last_user), $sformatf("%s status is known", sector.name));
      foreach (packet.user[i]) begin
        if ((packet.user[i] & ~TUSER_BEAT_MASK) !== (last_user & ~TUSER_BEAT_MASK)) bad_status++;
      end
      check(bad_status == 0, $sformatf(
            "%s status identical on every beat (%0d beats differ)", sector.name, bad_status));
      if (sector.outcomes_allowed != 8'hFF)
        check(sector.outcomes_allowed[outcome], $sformatf(
              "%s outcome %s allowed (mask %02h)",
              sector.name,
              outcome_name(
                  outcome
              ),
              sector.outcomes_allowed
              ));

      // Written data back exactly
      if (sector.exact) begin
        int bad = 0;
        foreach (packet.data[i])
        if (i < sector.data.size() && packet.data[i] !== sector.data[i]) bad++;
        check_eq($sformatf("%s outcome of a clean sector", sector.name), outcome, OUT_GOOD);
        check(bad == 0, $sformatf("%s returns the written data (%0d beats differ)", sector.name, bad
              ));
      end
      if (sector.model_check) compare_model(sector, packet);
    endfunction

    // Check the packet against the front-end model and the model's replay
    function automatic void compare_model(tb_sector sector, tb_packet packet);
      logic [`WP_TUSER_W-1:0] user = packet.user[$];
      int outcome = int'(user[`WP_TU_OUT_LSB+:`WP_OUT_W]);
      bit cut = user[`WP_TU_CUT_BIT];
      int glob = int'(user[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W]);
      int loc = int'(user[`WP_TU_LOC_LSB+:`WP_TU_LOC_W]);
      int unsat = int'(user[`WP_TU_UNSAT_LSB+:`WP_TU_UNSAT_W]);
      int record = sector.record;
      int fe_status;
      int bad;
      int seen;
      int words[9];
      int result;
      tb_zone zone = sector.zone;
      tb_zone tune = (sector.tune == null) ? zone : sector.tune;
      string name = sector.name;

      if (record < 0) begin
        fail($sformatf("%s: packet before the front-end model finished the sector", name));
        return;
      end
      current_record = record;
      current_bits = zone.nb * `WP_Z;
      fe_status = tb_record_field(record, REC_STATUS);

      // Front-end flags and beats
      check_eq($sformatf("%s backup flag", name), user[`WP_TU_BACKUP_BIT], tb_record_field(
               record, REC_BACKUP));
      check_eq($sformatf("%s TA flag", name), user[`WP_TU_TA_BIT], tb_record_field(record, REC_TA));
      bad = tb_compare_beats(record);
      check(bad == 0, $sformatf(
            "%s front-end beats match the model (%0d differ, %0d model beats)",
            name,
            bad,
            tb_record_field(
                record, REC_BEATS
            )
            ));

      // Outcomes that the bench forced
      if (outcome == OUT_OVERRUN) sector.lowrel = 0;
      if (outcome == OUT_OVERRUN || outcome == OUT_FLUSHED) begin
        if (outcome == OUT_OVERRUN) check_zero(sector, packet, 0);
        return;
      end

      // Sectors without a codeword
      if (fe_status != FE_OK) begin
        if (fe_status == FE_NOSYNC) sector.lowrel = 0;
        check_eq($sformatf("%s outcome from the front end", name), outcome,
                 fe_status == FE_NOSYNC ? OUT_NOSYNC : OUT_TRUNC);
        check_zero(sector, packet, 1);
        return;
      end
      if (outcome != OUT_GOOD && outcome != OUT_NOCONV) begin
        fail($sformatf("%s: outcome %s for a whole codeword", name, outcome_name(outcome)));
        return;
      end

      // Cut before the first decode
      if (cut && glob == 0) begin
        check_eq($sformatf("%s outcome cut before a decode", name), outcome, OUT_NOCONV);
        check_zero(sector, packet, 1);
        return;
      end

      // Replay with the reported counts if cut, else with the full budget
      zone.bind_words(words, tune);
      bad = tb_compare_beats(record);
      if (bad != 0) begin
        result = tb_expect_device(
            record,
            bank_code[zone.ebank],
            zone.bc_en ? bank_book[zone.bc_bank] : -1,
            zone.bt_en ? bank_branch[zone.bt_bank] : -1,
            words,
            zone.scr_en,
            zone.scr_seed,
            zone.user_bits(),
            tune.lbud,
            cut ? glob : (tune.gbud == 0 ? 1 : tune.gbud),
            cut ? loc : -1
        );
        check_replay({name, " on its own front-end samples"}, packet, result, cut, 1);
      end
      result = tb_expect(
          record,
          bank_code[zone.ebank],
          zone.bc_en ? bank_book[zone.bc_bank] : -1,
          zone.bt_en ? bank_branch[zone.bt_bank] : -1,
          words,
          zone.scr_en,
          zone.scr_seed,
          zone.user_bits(),
          tune.lbud,
          cut ? glob : (tune.gbud == 0 ? 1 : tune.gbud),
          cut ? loc : -1
      );
      // Compare LLRs here only when the model ran on the samples the device saw
      check_replay(name, packet, result, cut, bad == 0);
      if (!cut && result >= 0 && !sector.retried) sector.lowrel = tb_expect_status(RS_LOWREL);
    endfunction

    // Compare a packet with the last replay
    function automatic void check_replay(string name, tb_packet packet, int result, bit cut,
                                         bit with_llr);
      logic [`WP_TUSER_W-1:0] user = packet.user[$];
      int outcome = int'(user[`WP_TU_OUT_LSB+:`WP_OUT_W]);
      int glob = int'(user[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W]);
      int loc = int'(user[`WP_TU_LOC_LSB+:`WP_TU_LOC_W]);
      int unsat = int'(user[`WP_TU_UNSAT_LSB+:`WP_TU_UNSAT_W]);
      int bad = 0;
      int seen;
      if (result < 0) begin
        fail($sformatf("%s: model replay refused the sector", name));
        return;
      end
      check_eq($sformatf("%s global iterations", name), glob, tb_expect_status(RS_GLOBAL));
      check_eq($sformatf("%s local iterations", name), loc, tb_expect_status(RS_ITERS));
      check_eq($sformatf("%s unsatisfied checks", name), unsat, tb_expect_status(RS_UNSAT));
      check_eq($sformatf("%s outcome", name), outcome, tb_expect_status(RS_CONVERGED
               ) ? OUT_GOOD : OUT_NOCONV);
      check_eq($sformatf("%s invalid-codeword flag", name), user[`WP_TU_INVALID_BIT],
               tb_expect_status(RS_INVALID) != 0);
      if (cut)
        check_eq($sformatf("%s replay consistent with the reported counts", name), tb_expect_status(
                 RS_MISMATCH), 0);
      foreach (packet.data[i]) begin
        logic [63:0] expected = 64'(tb_expect_beat(i));
        if (packet.data[i] !== expected) begin
          if (bad < 3)
            $display(
                "tb_top:     beat %0d: model %016h, device %016h", i, expected, packet.data[i]
            );
          bad++;
        end
      end
      if (bad != 0) data_errors++;
      check(bad == 0, $sformatf("%s data match the model (%0d beats differ)", name, bad));
      if (!with_llr) return;

      // First-pass detector LLRs sampled at the buffer
      bad = tb_compare_llr(current_record, current_bits, seen);
      check(bad == 0, $sformatf(
            "%s first-pass LLRs match the model (%0d of %0d differ)", name, bad, seen));
      check_eq($sformatf("%s first-pass LLRs written", name), seen, current_bits);
    endfunction

    function automatic void check_zero(tb_sector sector, tb_packet packet, bit counts);
      int bad = 0;
      logic [`WP_TUSER_W-1:0] user = packet.user[$];
      foreach (packet.data[i]) if (packet.data[i] !== 64'h0) bad++;
      check(bad == 0, $sformatf("%s zero payload (%0d beats nonzero)", sector.name, bad));
      if (counts)
        check_eq($sformatf("%s G, L and unsatisfied zero", sector.name),
                 user[`WP_TU_UNSAT_LSB+`WP_TU_UNSAT_W-1:`WP_TU_GLOB_LSB], 0);
    endfunction
  endclass

endpackage
