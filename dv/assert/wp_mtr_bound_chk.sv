// Branch-table checker on the detector output
`include "wp_defs.vh"

package wp_mtr_chk_pkg;

  // Totals since the bench last cleared them
  int unsigned jobs_checked;
  int unsigned jobs_unconstrained;
  int unsigned jobs_dropped;
  int unsigned jobs_incomplete;
  longint unsigned bits_decided;
  longint unsigned bits_open;
  longint unsigned steps_constrained;
  int unsigned violations;
  int unsigned violating_jobs;

  // Totals of the decision check, which covers every pass
  int unsigned passes_checked;
  int unsigned later_passes_checked;
  longint unsigned decisions_checked;
  int unsigned path_violations;
  int unsigned path_violating_jobs;
  int unsigned path_incomplete;
  int unsigned label_mismatches;

  // A test that proves the checker can fail gives it a reference table of its
  // own for a bank and turns violations into counts instead of errors
  bit expect_violations;
  bit reference_valid[2];
  logic [31:0] reference_enable[2][`WP_BT_POS];

  function automatic void clear();
    jobs_checked = 0;
    jobs_unconstrained = 0;
    jobs_dropped = 0;
    jobs_incomplete = 0;
    bits_decided = 0;
    bits_open = 0;
    steps_constrained = 0;
    violations = 0;
    violating_jobs = 0;
    passes_checked = 0;
    later_passes_checked = 0;
    decisions_checked = 0;
    path_violations = 0;
    path_violating_jobs = 0;
    path_incomplete = 0;
    label_mismatches = 0;
  endfunction

  function automatic void release_reference();
    expect_violations  = 0;
    reference_valid[0] = 0;
    reference_valid[1] = 0;
  endfunction

endpackage

module wp_mtr_bound_chk (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  dp_flush,
    input logic                                  tbl_wr_valid,
    input logic [                `WP_TSEL_W-1:0] tbl_wr_sel,
    input logic                                  tbl_wr_bank,
    input logic [               `WP_TADDR_W-1:0] tbl_wr_addr,
    input logic [                          31:0] tbl_wr_data,
    input logic                                  job_valid,
    input logic                                  job_ready,
    input logic [                `WP_SLOT_W-1:0] job_slot,
    input logic                                  job_first,
    input logic [                `WP_BIND_W-1:0] job_bind,
    input logic                                  det_cancel,
    input logic [                `WP_SLOT_W-1:0] det_cancel_slot,
    input logic                                  job_done_valid,
    input logic [                `WP_SLOT_W-1:0] job_done_slot,
    input logic [               `WP_ENGINES-1:0] dwr_valid,
    input logic [               `WP_ENGINES-1:0] dwr_ready,
    input logic [    `WP_ENGINES*`WP_SLOT_W-1:0] dwr_slot,
    input logic [`WP_ENGINES*`WP_WORD_IDX_W-1:0] dwr_word,
    input logic [   `WP_ENGINES*`WP_LWORD_W-1:0] dwr_data
);
  import wp_mtr_chk_pkg::*;

  import "DPI-C" function void wp_det_path_clear(input int slot);
  import "DPI-C" function int wp_det_path_get(
    input int slot,
    input int position
  );
  import "DPI-C" function int wp_det_path_extra(input int slot);

  localparam int SPAN = 5;
  localparam byte unsigned LABEL_ZERO = 8'd0;
  localparam byte unsigned LABEL_ONE = 8'd1;
  localparam byte unsigned LABEL_OPEN = 8'd2;
  localparam byte unsigned LABEL_MISSING = 8'd3;

  // Job and window trace for locating a report of another checker
  bit trace;
  longint cycle;
  int engine_slot[`WP_ENGINES];
  int engine_word[`WP_ENGINES];
  initial trace = $test$plusargs("mtr_chk_trace");

  // Branch tables as loaded through the table bus
  logic [31:0] loaded_enable[2][`WP_BT_POS];

  // Jobs by slot
  bit tracked[`WP_SLOTS];
  bit job_first_pass[`WP_SLOTS];
  bit job_table[`WP_SLOTS];
  int job_nb[`WP_SLOTS];
  int job_len[`WP_SLOTS];
  int job_coded[`WP_SLOTS];
  bit job_precoded[`WP_SLOTS];
  logic [3:0] job_start[`WP_SLOTS];
  int job_block_rank[`WP_SLOTS][`WP_NB_MAX];
  logic [31:0] job_enable[`WP_SLOTS][`WP_BT_POS];
  byte unsigned label[`WP_SLOTS][`WP_CW_BITS_MAX];

  // Systematic rank of each media block, or -1 for parity
  function automatic void lay_out(int slot, int nb, int mb, int pper);
    int systematic = 0;
    int parity = 0;
    int since_parity = 0;
    for (int b = 0; b < `WP_NB_MAX; b++) begin
      job_block_rank[slot][b] = -1;
      if (b >= nb) continue;
      if (systematic < nb - mb && !(pper > 0 && since_parity == pper && parity < mb)) begin
        job_block_rank[slot][b] = systematic;
        systematic++;
        since_parity++;
      end else begin
        parity++;
        since_parity = 0;
      end
    end
  endfunction

  // Record a job and the table it runs under
  function automatic void start_job(int slot, bit first, logic [`WP_BIND_W-1:0] binding);
    bit bank = binding[`WP_B_BT_BANK_BIT];
    tracked[slot] = 0;
    job_first_pass[slot] = first;
    job_table[slot] = binding[`WP_B_BT_EN_BIT];
    wp_det_path_clear(slot);
    if (!job_table[slot] && first) jobs_unconstrained++;
    job_nb[slot] = int'(binding[`WP_B_NB_LSB+:`WP_NB_W]);
    job_len[slot] = int'(binding[`WP_B_BT_LEN_LSB+:`WP_BT_POS_W]);
    job_coded[slot] = int'(binding[`WP_B_CODED_LSB+:`WP_B_CODED_W]);
    job_precoded[slot] = binding[`WP_B_PRE_EN_BIT];
    job_start[slot] = binding[`WP_B_START_LSB+:4];
    lay_out(slot, job_nb[slot], int'(binding[`WP_B_MB_LSB+:`WP_MB_W]),
            int'(binding[`WP_B_PPER_LSB+:`WP_B_PPER_W]));
    for (int p = 0; p < `WP_BT_POS; p++) begin
      job_enable[slot][p] = reference_valid[bank] ? reference_enable[bank][p]
                                                  : loaded_enable[bank][p];
    end
    for (int i = 0; i < job_nb[slot] * `WP_Z; i++) label[slot][i] = LABEL_MISSING;
    tracked[slot] = 1;
  endfunction

  // Label of each LLR of a written word: its sign, or open where it is zero
  function automatic void take_word(int slot, int word, logic [`WP_LWORD_W-1:0] data);
    logic signed [`WP_LLR_W-1:0] llr;
    if (word < 0 || 32 * word + 31 >= job_nb[slot] * `WP_Z) begin
      $error("wp_mtr: LLR word %0d of slot %0d lies outside the codeword", word, slot);
      return;
    end
    for (int p = 0; p < 32; p++) begin
      llr = data[`WP_LLR_W*p+:`WP_LLR_W];
      label[slot][32*word+p] = llr == 0 ? LABEL_OPEN : (llr < 0 ? LABEL_ONE : LABEL_ZERO);
    end
  endfunction

  // Walk the decisions the engines emitted from START, joined across every
  // window seam, and check each branch against the table. In a first pass the
  // sign of each written LLR must also agree with the label of the decisions.
  function automatic void finish_path(int slot);
    int n = job_nb[slot] * `WP_Z;
    int len = job_len[slot];
    logic [3:0] history = job_start[slot];
    logic [4:0] branch;
    int run = 0;
    int missing = 0;
    int twice = 0;
    int found = 0;
    int mismatched = 0;
    int decision;
    int rank;
    int s;
    int position;
    int u;

    for (int k = 0; k < n; k++) begin
      rank = job_block_rank[slot][k/`WP_Z];
      s = rank * `WP_Z + k % `WP_Z;
      if (rank >= 0 && s < job_coded[slot]) run++;
      else run = 0;
      position = len > 0 && s >= 0 ? s % len : 0;
      decision = wp_det_path_get(slot, k);
      if (decision > 1) begin
        if (decision == 2) missing++;
        else twice++;
        decision = 0;
      end
      branch = {history, decision[0]};

      // Branch against the table
      if (job_table[slot] && run >= SPAN && !job_enable[slot][position][branch]) begin
        found++;
        if (found <= 4) begin
          if (expect_violations)
            $display("wp_mtr: expected violation in the decisions of slot %0d, bit %0d, branch %0d",
                     slot, k, branch);
          else
            $error(
                "wp_mtr: decisions of slot %0d (%s pass) take disabled branch %0d at bit %0d (systematic %0d, position %0d)",
                slot,
                job_first_pass[slot] ? "first" : "later",
                branch,
                k,
                s,
                position
            );
        end
      end

      // Label against the written LLR
      u = job_precoded[slot] ? (decision ^ int'(history[0])) : decision;
      if (job_first_pass[slot] && label[slot][k] <= LABEL_ONE && u != int'(label[slot][k])) begin
        mismatched++;
        if (mismatched <= 4)
          $error("wp_mtr: decision of slot %0d bit %0d has label %0d but its LLR has the other sign",
                 slot, k, u);
      end
      history = branch[3:0];
    end

    passes_checked++;
    if (!job_first_pass[slot]) later_passes_checked++;
    decisions_checked += longint'(n - missing - twice);
    path_violations += found;
    label_mismatches += mismatched;
    if (found > 0) path_violating_jobs++;
    if (missing > 0 || twice > 0 || wp_det_path_extra(slot) > 0) begin
      path_incomplete++;
      $error("wp_mtr: pass of slot %0d left %0d of %0d bits undecided, %0d decided twice, %0d outside",
             slot, missing, n, twice, wp_det_path_extra(slot));
    end
  endfunction

  // Walk the sector keeping every state that some sequence allowed by the
  // table and consistent with the decided labels can reach
  function automatic void finish_job(int slot);
    int n = job_nb[slot] * `WP_Z;
    int len = job_len[slot];
    logic [15:0] reach = 16'(1) << job_start[slot];
    logic [15:0] next;
    int run = 0;
    int missing = 0;
    int found = 0;
    int rank;
    int s;
    int position;
    bit constrained;
    bit violated;
    logic [4:0] branch;
    int u;
    string history;

    if (len < 1 || len > `WP_BT_POS) begin
      $error("wp_mtr: slot %0d runs a branch table with BT_LEN %0d", slot, len);
      return;
    end
    for (int k = 0; k < n; k++) begin
      rank = job_block_rank[slot][k/`WP_Z];
      s = rank * `WP_Z + k % `WP_Z;
      if (rank >= 0 && s < job_coded[slot]) run++;
      else run = 0;
      constrained = run >= SPAN;
      position = constrained ? s % len : 0;
      if (constrained) steps_constrained++;
      case (label[slot][k])
        LABEL_ZERO, LABEL_ONE: bits_decided++;
        LABEL_OPEN: bits_open++;
        default: missing++;
      endcase

      // Extend every reachable state by both bits
      violated = 0;
      for (int pass = 0; pass < 2; pass++) begin
        next = '0;
        for (int t = 0; t < 16; t++) begin
          if (!reach[t]) continue;
          for (int x = 0; x < 2; x++) begin
            branch = {t[3:0], x[0]};
            if (pass == 0 && constrained && !job_enable[slot][position][branch]) continue;
            u = job_precoded[slot] ? (x ^ int'(t[0])) : x;
            if (label[slot][k] <= LABEL_ONE && u != int'(label[slot][k])) continue;
            next[branch[3:0]] = 1'b1;
          end
        end
        if (next != '0) break;

        // Restart from the decided label alone after a violation
        violated = 1;
      end

      if (violated) begin
        violations++;
        found++;
        history = "";
        for (int i = (k >= 11 ? k - 11 : 0); i <= k; i++) begin
          history = {
            history, label[slot][i] == LABEL_ZERO ? "0" : (label[slot][i] == LABEL_ONE ? "1" : "?")
          };
        end
        if (found <= 4) begin
          if (expect_violations)
            $display(
                "wp_mtr: expected violation, slot %0d bit %0d, position %0d, labels %s",
                slot,
                k,
                position,
                history
            );
          else
            $error(
                "wp_mtr: detector output of slot %0d takes a disabled branch at bit %0d (systematic %0d, position %0d), labels up to it %s",
                slot,
                k,
                s,
                position,
                history
            );
        end
      end
      reach = next;
    end

    jobs_checked++;
    if (found > 0) begin
      violating_jobs++;
      if (!expect_violations && found > 4)
        $display("wp_mtr: %0d violations in slot %0d in all", found, slot);
    end
    if (missing > 0) begin
      jobs_incomplete++;
      $error("wp_mtr: job of slot %0d finished with %0d of %0d LLRs unwritten", slot, missing, n);
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) cycle = 0;
    if (rst_n !== 1'b1 || dp_flush === 1'b1) begin
      for (int slot = 0; slot < `WP_SLOTS; slot++) begin
        if (tracked[slot]) jobs_dropped++;
        tracked[slot] = 0;
      end
    end else begin
      cycle++;

      // Trace jobs and the windows engines write
      if (trace) begin
        if (job_valid === 1'b1 && job_ready === 1'b1)
          $display(
              "wp_mtr: [%0t] cycle %0d job accepted, slot %0d, first %0d, BT_EN %0d",
              $time,
              cycle,
              job_slot,
              job_first,
              job_bind[`WP_B_BT_EN_BIT]
          );
        if (job_done_valid === 1'b1)
          $display("wp_mtr: [%0t] cycle %0d job done, slot %0d", $time, cycle, job_done_slot);
        for (int e = 0; e < `WP_ENGINES; e++) begin
          if (dwr_valid[e] === 1'b1 && dwr_ready[e] === 1'b1) begin
            if (int'(dwr_slot[e*`WP_SLOT_W+:`WP_SLOT_W]) != engine_slot[e] ||
                int'(dwr_word[e*`WP_WORD_IDX_W+:`WP_WORD_IDX_W]) != engine_word[e] + 1)
              $display(
                  "wp_mtr: [%0t] cycle %0d engine %0d writes slot %0d from word %0d",
                  $time,
                  cycle,
                  e,
                  dwr_slot[e*`WP_SLOT_W+:`WP_SLOT_W],
                  dwr_word[e*`WP_WORD_IDX_W+:`WP_WORD_IDX_W]
              );
            engine_slot[e] = int'(dwr_slot[e*`WP_SLOT_W+:`WP_SLOT_W]);
            engine_word[e] = int'(dwr_word[e*`WP_WORD_IDX_W+:`WP_WORD_IDX_W]);
          end
        end
      end

      // Copy branch-table writes
      if (tbl_wr_valid === 1'b1 && tbl_wr_sel == `WP_TSEL_BRANCH && tbl_wr_addr < `WP_BT_POS)
        loaded_enable[tbl_wr_bank][tbl_wr_addr[`WP_BT_POS_W-1:0]] = tbl_wr_data;

      // Collect the accepted LLR words of tracked first passes
      for (int e = 0; e < `WP_ENGINES; e++) begin
        if (dwr_valid[e] === 1'b1 && dwr_ready[e] === 1'b1 &&
            tracked[dwr_slot[e*`WP_SLOT_W+:`WP_SLOT_W]] &&
            job_first_pass[dwr_slot[e*`WP_SLOT_W+:`WP_SLOT_W]])
          take_word(int'(dwr_slot[e*`WP_SLOT_W+:`WP_SLOT_W]),
                    int'(dwr_word[e*`WP_WORD_IDX_W+:`WP_WORD_IDX_W]),
                    dwr_data[e*`WP_LWORD_W+:`WP_LWORD_W]);
      end

      // Check a job when it reports done, and drop a cancelled one
      if (job_done_valid === 1'b1 && tracked[job_done_slot]) begin
        if (job_first_pass[job_done_slot] && job_table[job_done_slot])
          finish_job(int'(job_done_slot));
        finish_path(int'(job_done_slot));
        tracked[job_done_slot] = 0;
      end
      if (det_cancel === 1'b1 && tracked[det_cancel_slot]) begin
        jobs_dropped++;
        tracked[det_cancel_slot] = 0;
      end

      // Start tracking a pass
      if (job_valid === 1'b1 && job_ready === 1'b1)
        start_job(int'(job_slot), job_first === 1'b1, job_bind);
    end
  end

endmodule

bind wp_det wp_mtr_bound_chk u_wp_mtr_bound_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .dp_flush       (dp_flush),
    .tbl_wr_valid   (tbl_wr_valid),
    .tbl_wr_sel     (tbl_wr_sel),
    .tbl_wr_bank    (tbl_wr_bank),
    .tbl_wr_addr    (tbl_wr_addr),
    .tbl_wr_data    (tbl_wr_data),
    .job_valid      (job_valid),
    .job_ready      (job_ready),
    .job_slot       (job_slot),
    .job_first      (job_first),
    .job_bind       (job_bind),
    .det_cancel     (det_cancel),
    .det_cancel_slot(det_cancel_slot),
    .job_done_valid (job_done_valid),
    .job_done_slot  (job_done_slot),
    .dwr_valid      (dwr_valid),
    .dwr_ready      (dwr_ready),
    .dwr_slot       (dwr_slot),
    .dwr_word       (dwr_word),
    .dwr_data       (dwr_data)
);
