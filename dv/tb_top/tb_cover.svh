// Top-level functional coverage and the good-sector syndrome check

import "DPI-C" function void tb_cover_write_on_exit();

localparam int COVER_NONE = -1;

// Event kinds of the scheduling, error and corner covergroups
localparam int ACT_CUT = 0;
localparam int ACT_FLUSH = 1;
localparam int ACT_HOLD = 2;
localparam int ACT_RETRY = 3;

localparam int ERR_NOSYNC = 0;
localparam int ERR_BACKUP = 1;
localparam int ERR_TA = 2;
localparam int ERR_EDGE_LIST = 3;
localparam int ERR_WF_EARLY = 4 + `WP_WFAULT_EARLY;
localparam int ERR_WF_UNDERRUN = 4 + `WP_WFAULT_UNDERRUN;
localparam int ERR_WF_DROP = 4 + `WP_WFAULT_DROP;
localparam int ERR_WF_SHORT = 4 + `WP_WFAULT_SHORT;
localparam int ERR_WF_LONG = 4 + `WP_WFAULT_LONG;
localparam int ERR_WF_EDGE = 4 + `WP_WFAULT_EDGE;

localparam int CORNER_LAST_WINDOW = 0;
localparam int CORNER_PARITY_SPLITS_CODEWORD = 1;
localparam int CORNER_INTERP_SKIP_EDGE = 2;
localparam int CORNER_BUDGET_FULL = 3;
localparam int CORNER_RETRY_ZONE_CHANGE = 4;

covergroup cg_format with function sample (int rate, int size, int target);
  cp_rate: coverpoint rate {bins rate_0g9 = {0}; bins rate_1g5 = {1}; bins rate_2g2 = {2};}
  cp_size: coverpoint size {bins size_512 = {0}; bins size_4k = {1};}
  cp_target: coverpoint target {bins pr12321 = {0}; bins eepr4 = {1};}
  x_format: cross cp_rate, cp_size, cp_target;
endgroup

covergroup cg_iterations with function sample (int glob, int loc);
  cp_glob: coverpoint glob {bins glob_1 = {1}; bins glob_2 = {2}; bins glob_3 = {3}; bins glob_4 = {4};}
  cp_loc: coverpoint loc {
    bins loc_1 = {1}; bins loc_2 = {2}; bins loc_3 = {3}; bins loc_4 = {4}; bins loc_5 = {5};
  }
  x_iterations: cross cp_glob, cp_loc;
endgroup

covergroup cg_action with function sample (int kind);
  cp_action: coverpoint kind {
    bins cut = {ACT_CUT}; bins flush = {ACT_FLUSH}; bins hold = {ACT_HOLD}; bins retry = {ACT_RETRY};
  }
endgroup

covergroup cg_error with function sample (int kind);
  cp_error: coverpoint kind {
    bins no_sync = {ERR_NOSYNC};
    bins backup_sync = {ERR_BACKUP};
    bins thermal_asperity = {ERR_TA};
    bins edge_list_error = {ERR_EDGE_LIST};
    bins write_early = {ERR_WF_EARLY};
    bins write_underrun = {ERR_WF_UNDERRUN};
    bins write_drop = {ERR_WF_DROP};
    bins write_short = {ERR_WF_SHORT};
    bins write_long = {ERR_WF_LONG};
    bins write_edge = {ERR_WF_EDGE};
  }
endgroup

covergroup cg_corner with function sample (int kind);
  cp_corner: coverpoint kind {
    bins sync_last_window = {CORNER_LAST_WINDOW};
    bins parity_splits_codeword = {CORNER_PARITY_SPLITS_CODEWORD};
    bins interp_skip_window_edge = {CORNER_INTERP_SKIP_EDGE};
    bins budget_buffer_full = {CORNER_BUDGET_FULL};
    bins retry_zone_change = {CORNER_RETRY_ZONE_CHANGE};
  }
endgroup

cg_format cov_format = new();
cg_iterations cov_iterations = new();
cg_action cov_action = new();
cg_error cov_error = new();
cg_corner cov_corner = new();

initial tb_cover_write_on_exit();

// Gated sectors in order, with the cycle of their gate edge
tb_sector cover_gated[$];
longint cover_gate_cycle[$];
int cover_sampled = 0;

// Print each bin once per test, so the run log tells which test hit it
bit cover_noted[string];
longint cover_test_reset = -1;

function automatic void cover_note(string name);
  if (reset_cycle != cover_test_reset) begin
    cover_noted.delete();
    cover_test_reset = reset_cycle;
  end
  if (cover_noted.exists(name)) return;
  cover_noted[name] = 1;
  $display("tb_top:   cover %s", name);
endfunction

function automatic void note_action(int kind);
  string names[4] = '{"cut", "flush", "hold", "retry"};
  cov_action.sample(kind);
  cover_note({"cg_action.cp_action.", names[kind]});
endfunction

function automatic void note_error(int kind);
  string names[10] = '{
      "no_sync",
      "backup_sync",
      "thermal_asperity",
      "edge_list_error",
      "write_early",
      "write_underrun",
      "write_drop",
      "write_short",
      "write_long",
      "write_edge"
  };
  cov_error.sample(kind);
  cover_note({"cg_error.cp_error.", names[kind]});
endfunction

function automatic void note_corner(int kind);
  string names[5] = '{
      "sync_last_window",
      "parity_splits_codeword",
      "interp_skip_window_edge",
      "budget_buffer_full",
      "retry_zone_change"
  };
  cov_corner.sample(kind);
  cover_note({"cg_corner.cp_corner.", names[kind]});
endfunction

function automatic int cover_rate(real rate_gbps);
  if (rate_gbps > 0.85 && rate_gbps < 0.95) return 0;
  if (rate_gbps > 1.45 && rate_gbps < 1.55) return 1;
  if (rate_gbps > 2.15 && rate_gbps < 2.25) return 2;
  return COVER_NONE;
endfunction

function automatic int cover_target(tb_zone zone);
  int g[5];
  foreach (g[i]) g[i] = int'(zone.target[i]);
  if (g[0] != 0 && g[1] == 2 * g[0] && g[2] == 3 * g[0] && g[3] == g[1] && g[4] == g[0]) return 0;
  if (g[0] != 0 && g[1] == 2 * g[0] && g[2] == 0 && g[3] == -g[1] && g[4] == -g[0]) return 1;
  return COVER_NONE;
endfunction

function automatic bit same_format(tb_zone a, tb_zone b);
  return a.size4k == b.size4k && a.nb == b.nb && a.mb == b.mb && a.pper == b.pper &&
      a.ebank == b.ebank && a.bc_en == b.bc_en;
endfunction

// Parity blocks with coded bits on both sides that start inside a period of the branch table
function automatic int parity_splits(tb_zone zone);
  int systematic = 0;
  int since_parity = 0;
  int parity = 0;
  int splits = 0;
  if (!zone.bt_en || zone.bt_len == 0) return 0;
  for (int b = 0; b < zone.nb; b++) begin
    if (systematic < zone.nb - zone.mb && !(zone.pper > 0 && since_parity == zone.pper &&
                                             parity < zone.mb)) begin
      systematic++;
      since_parity++;
    end else begin
      parity++;
      since_parity = 0;
      if (systematic > 0 && systematic * `WP_Z < zone.coded && (systematic * `WP_Z) % zone.bt_len != 0)
        splits++;
    end
  end
  return splits;
endfunction

// Sample one released sector
function automatic void cover_sector(tb_sector sector, int index);
  logic [`WP_TUSER_W-1:0] user = sector.status_seen;
  int outcome = int'(user[`WP_TU_OUT_LSB+:`WP_OUT_W]);
  int glob = int'(user[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W]);
  int loc = int'(user[`WP_TU_LOC_LSB+:`WP_TU_LOC_W]);
  int unsat = int'(user[`WP_TU_UNSAT_LSB+:`WP_TU_UNSAT_W]);
  bit decoded = outcome == OUT_GOOD || outcome == OUT_NOCONV;
  int followers = 0;
  if (!sector.seen) return;

  if (decoded) begin
    string rates[3] = '{"rate_0g9", "rate_1g5", "rate_2g2"};
    int rate = cover_rate(sector.zone.rate_gbps);
    int target = cover_target(sector.zone);
    string sizes[2] = '{"size_512", "size_4k"};
    string targets[2] = '{"pr12321", "eepr4"};
    cov_format.sample(rate, int'(sector.zone.size4k), target);
    if (rate >= 0 && target >= 0)
      cover_note($sformatf("cg_format.x_format.%s_x_%s_x_%s", rates[rate],
                           sizes[sector.zone.size4k], targets[target]));
    if (unsat != tb_inv_pkg::UNSAT_ERROR) begin
      cov_iterations.sample(glob, loc);
      if (glob >= 1 && glob <= 4 && loc >= 1 && loc <= 5)
        cover_note($sformatf("cg_iterations.x_iterations.glob_%0d_x_loc_%0d", glob, loc));
    end
  end
  if (user[`WP_TU_CUT_BIT]) note_action(ACT_CUT);
  if (outcome == OUT_FLUSHED) note_action(ACT_FLUSH);
  if (user[`WP_TU_RETRY_BIT]) note_action(ACT_RETRY);
  if (outcome == OUT_NOSYNC) note_error(ERR_NOSYNC);
  if (user[`WP_TU_BACKUP_BIT]) note_error(ERR_BACKUP);
  if (user[`WP_TU_TA_BIT]) note_error(ERR_TA);
  if (outcome == OUT_NOCONV && unsat == tb_inv_pkg::UNSAT_ERROR) note_error(ERR_EDGE_LIST);

  // Mark found by the front-end model on the last position of the search window
  if (outcome != OUT_NOSYNC && !user[`WP_TU_BACKUP_BIT] && sector.record >= 0 &&
      tb_record_field(sector.record, REC_STATUS) != FE_NOSYNC &&
      tb_record_field(sector.record, REC_PRIMARY_K) == sector.zone.sync_win)
    note_corner(CORNER_LAST_WINDOW);
  if (outcome == OUT_GOOD && parity_splits(sector.zone) > 0)
    note_corner(CORNER_PARITY_SPLITS_CODEWORD);

  // Budget spent, uncut, with three followers gated before the packet started
  for (int i = index + 1; i < cover_gated.size(); i++)
    if (cover_gate_cycle[i] < sector.first_cycle) followers++;
  if (outcome == OUT_NOCONV && !user[`WP_TU_CUT_BIT] && unsat != tb_inv_pkg::UNSAT_ERROR &&
      glob == sector.zone.gbud && followers >= `WP_SLOTS - 1)
    note_corner(CORNER_BUDGET_FULL);
endfunction

// Follow gates and released sectors. The block's variables are static, so they are assigned and
// not initialized.
always @(negedge clk) begin
  tb_sector sector;
  int index;
  if (formatter != null && scoreboard != null) begin
    if (formatter.gate_count < cover_gated.size()) begin
      cover_gated.delete();
      cover_gate_cycle.delete();
    end
    while (formatter.gate_count > cover_gated.size()) begin
      cover_gated.push_back(formatter.current);
      cover_gate_cycle.push_back(bus.cycle);
    end
    if (scoreboard.done.size() < cover_sampled) cover_sampled = 0;
    while (cover_sampled < scoreboard.done.size()) begin
      sector = scoreboard.done[cover_sampled];
      index  = -1;
      foreach (cover_gated[i]) if (cover_gated[i] == sector) index = i;
      cover_sector(sector, index < 0 ? cover_gated.size() : index);
      cover_sampled++;
    end
  end
end

// Pause in the framed beat stream between two windows of a codeword. Every cycle without a beat
// inside a gate is a cycle in which the interpolator gave fewer than four samples, because the
// packer's queue holds at most three.
localparam int COVER_WINDOW_BEATS = `WP_WIN_LEN / `WP_LANES;
int cover_beat_last;
longint cover_beat_cycle;
longint cover_beat_now;

always @(posedge clk) begin
  int index;
  if (bus.rst_n !== 1'b1) begin
    cover_beat_last  = -1;
    cover_beat_cycle = 0;
    cover_beat_now   = 0;
  end else begin
    cover_beat_now++;
    if (u_dut.u_tb_top_mon.fe_beat_valid === 1'b1) begin
      index = int'(u_dut.u_tb_top_mon.fe_beat_index);
      if (index > 0 && index % COVER_WINDOW_BEATS == 0 && index == cover_beat_last + 1 &&
          cover_beat_now > cover_beat_cycle + 1)
        note_corner(CORNER_INTERP_SKIP_EDGE);
      cover_beat_last  = index;
      cover_beat_cycle = cover_beat_now;
    end
  end
end

// RETRY while a later gate bound a zone of another format than the held sector
function automatic void cover_retry_command();
  int held = scoreboard.done.size();
  if (held >= cover_gated.size() || cover_gated[held] == null) return;
  for (int i = held + 1; i < cover_gated.size(); i++)
    if (cover_gated[i] != null && !same_format(cover_gated[i].zone, cover_gated[held].zone)) begin
      note_corner(CORNER_RETRY_ZONE_CHANGE);
      return;
    end
endfunction

// Watch accepted APB transfers for held sectors, flushes and write faults
always @(posedge clk) begin
  if (bus.rst_n === 1'b1 && bus.psel === 1'b1 && bus.penable === 1'b1 && bus.pready === 1'b1 &&
      bus.pslverr === 1'b0) begin
    if (bus.pwrite === 1'b1 && bus.paddr == REG_CMD &&
        (bus.pwdata[3:0] == OP_RETRY || bus.pwdata[3:0] == OP_RELEASE)) begin
      note_action(ACT_HOLD);
      if (bus.pwdata[3:0] == OP_RETRY) cover_retry_command();
    end
    if (bus.pwrite === 1'b0 && bus.paddr == REG_WFAULT)
      for (int f = 0; f < `WP_WFAULT_W; f++) if (bus.prdata[f] === 1'b1) note_error(4 + f);
  end
end

// Pair each packet with the decision store it was released from. The block's variables are
// static, so they are assigned and not initialized.
always @(posedge clk) begin
  int outcome;
  int unsat;
  bit zero;
  int store;
  if (bus.rst_n === 1'b1 && bus.m_axis_tvalid === 1'b1 && bus.m_axis_tready === 1'b1 &&
      bus.m_axis_tlast === 1'b1) begin
    outcome = int'(bus.m_axis_tuser[`WP_TU_OUT_LSB+:`WP_OUT_W]);
    if (tb_inv_pkg::job_syndrome.size() == 0) begin
      fail("packet ends with no release job behind it");
    end else begin
      unsat = tb_inv_pkg::job_syndrome.pop_front();
      zero  = tb_inv_pkg::job_zero.pop_front();
      store = tb_inv_pkg::job_store.pop_front();
      if (outcome == OUT_GOOD) begin
        tb_inv_pkg::good_packets_checked++;
        check(!zero && unsat == 0, $sformatf(
              "packet seq %0d reported good has zero syndrome in the bench (store %0d, %s)",
              bus.m_axis_tuser[`WP_TU_SEQ_LSB+:`WP_TU_SEQ_W],
              store,
              zero ? "no decode" : (unsat < 0 ? "no decode recorded" : $sformatf(
                  "%0d unsatisfied", unsat))
              ));
      end
    end
  end
end
