// Scheduler random traffic
`include "wp_defs.vh"

`ifndef WP_SIM_NS
`define WP_SIM_NS 2
`endif
`ifndef WP_SIM_QW
`define WP_SIM_QW 2
`endif
`ifndef WP_SIM_NST
`define WP_SIM_NST 3
`endif
`ifndef WP_SIM_FQ_W
`define WP_SIM_FQ_W 2
`endif
`ifndef WP_SIM_STALL
`define WP_SIM_STALL 0
`endif
`ifndef WP_SIM_RUN_W
`define WP_SIM_RUN_W 2
`endif

module wp_sched_sim;

  localparam integer NS = `WP_SIM_NS;
  localparam integer QW = `WP_SIM_QW;
  localparam integer NST = `WP_SIM_NST;
  localparam integer FQ_W = `WP_SIM_FQ_W;
  localparam integer RUN_W = `WP_SIM_RUN_W;
  localparam integer FQ_D = 1 << FQ_W;
  localparam integer SW = `WP_SLOT_W;
  localparam integer ANSWER = 3;
  localparam integer CYCLES = 200000;
  localparam integer SEED = 1;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1 clk = !clk;

  // Scheduler inputs
  reg                              rgate;
  reg  [           `WP_BIND_W-1:0] zone_bind;
  reg  [           `WP_TUNE_W-1:0] retry_tune;
  reg                              hold_en;
  reg                              dp_flush;
  reg                              sch_cmd_valid;
  reg  [           `WP_SCMD_W-1:0] sch_cmd_op;
  reg                              fe_beat_valid;
  reg  [       `WP_BEAT_IDX_W-1:0] fe_beat_index;
  reg                              fe_beat_last;
  reg                              fe_done_valid;
  reg  [          `WP_FE_ST_W-1:0] fe_done_status;
  reg                              fe_done_backup;
  reg                              fe_done_ta;
  reg                              fe_lead;
  reg                              job_ready;
  reg                              det_cancel_done;
  reg                              job_done_valid;
  reg  [                   SW-1:0] job_done_slot;
  reg                              dec_start_ready;
  reg                              dec_done_valid;
  reg                              dec_done_conv;
  reg  [         `WP_TU_LOC_W-1:0] dec_done_iters;
  reg  [       `WP_TU_UNSAT_W-1:0] dec_done_unsat;
  reg                              rel_ready;
  reg                              rel_done;
  reg  [            `WP_OUT_W-1:0] rel_outcome;

  // Scheduler outputs
  wire                             sch_cmd_done;
  wire                             sch_cmd_ok;
  wire                             sch_held;
  wire [         `WP_TU_SEQ_W-1:0] sch_held_seq;
  wire                             sch_busy;
  wire [                      5:0] bank_use;
  wire [            `WP_IRQ_W-1:0] sch_events;
  wire                             fe_wr_en;
  wire [                   SW-1:0] fe_wr_slot;
  wire                             job_valid;
  wire [                   SW-1:0] job_slot;
  wire [         `WP_TU_SEQ_W-1:0] job_seq;
  wire                             job_first;
  wire [           `WP_BIND_W-1:0] job_bind;
  wire [NS*(`WP_WORD_IDX_W+1)-1:0] slot_words;
  wire                             res_active;
  wire [                   SW-1:0] res_slot;
  wire [                     15:0] res_cycles;
  wire                             det_cancel;
  wire [                   SW-1:0] det_cancel_slot;
  wire                             dec_start_valid;
  wire [                   SW-1:0] dec_slot;
  wire [          `WP_STORE_W-1:0] dec_store;
  wire [           `WP_BIND_W-1:0] dec_bind;
  wire                             dec_stop;
  wire                             rel_valid;
  wire [          `WP_STORE_W-1:0] rel_store;
  wire                             rel_zero;
  wire [           `WP_BIND_W-1:0] rel_bind;
  wire [          `WP_TUSER_W-1:0] rel_status;
  wire                             met_sec_valid;
  wire [        `WP_TU_GLOB_W-1:0] met_sec_glob;
  wire [         `WP_TU_LOC_W-1:0] met_sec_loc;
  wire                             met_sec_fail;
  wire                             met_sec_cut;
  wire                             met_sec_overrun;
  wire [       `WP_TU_UNSAT_W-1:0] met_sec_unsat;

  wp_sched #(
      .QW   (QW),
      .NS   (NS),
      .NST  (NST),
      .FQ_W (FQ_W),
      .RUN_W(RUN_W)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .rgate          (rgate),
      .zone_bind      (zone_bind),
      .retry_tune     (retry_tune),
      .hold_en        (hold_en),
      .dp_flush       (dp_flush),
      .sch_cmd_valid  (sch_cmd_valid),
      .sch_cmd_op     (sch_cmd_op),
      .sch_cmd_done   (sch_cmd_done),
      .sch_cmd_ok     (sch_cmd_ok),
      .sch_held       (sch_held),
      .sch_held_seq   (sch_held_seq),
      .sch_busy       (sch_busy),
      .bank_use       (bank_use),
      .sch_events     (sch_events),
      .fe_beat_valid  (fe_beat_valid),
      .fe_beat_index  (fe_beat_index),
      .fe_beat_last   (fe_beat_last),
      .fe_done_valid  (fe_done_valid),
      .fe_done_status (fe_done_status),
      .fe_done_backup (fe_done_backup),
      .fe_done_ta     (fe_done_ta),
      .fe_lead        (fe_lead),
      .fe_wr_en       (fe_wr_en),
      .fe_wr_slot     (fe_wr_slot),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job_slot       (job_slot),
      .job_seq        (job_seq),
      .job_first      (job_first),
      .job_bind       (job_bind),
      .slot_words     (slot_words),
      .res_active     (res_active),
      .res_slot       (res_slot),
      .res_cycles     (res_cycles),
      .det_cancel     (det_cancel),
      .det_cancel_slot(det_cancel_slot),
      .det_cancel_done(det_cancel_done),
      .job_done_valid (job_done_valid),
      .job_done_slot  (job_done_slot),
      .dec_start_valid(dec_start_valid),
      .dec_start_ready(dec_start_ready),
      .dec_slot       (dec_slot),
      .dec_store      (dec_store),
      .dec_bind       (dec_bind),
      .dec_stop       (dec_stop),
      .dec_done_valid (dec_done_valid),
      .dec_done_conv  (dec_done_conv),
      .dec_done_iters (dec_done_iters),
      .dec_done_unsat (dec_done_unsat),
      .dec_iter_cycles(16'd40),
      .rel_valid      (rel_valid),
      .rel_ready      (rel_ready),
      .rel_store      (rel_store),
      .rel_zero       (rel_zero),
      .rel_bind       (rel_bind),
      .rel_status     (rel_status),
      .rel_done       (rel_done),
      .rel_outcome    (rel_outcome),
      .met_sec_valid  (met_sec_valid),
      .met_sec_glob   (met_sec_glob),
      .met_sec_loc    (met_sec_loc),
      .met_sec_fail   (met_sec_fail),
      .met_sec_cut    (met_sec_cut),
      .met_sec_overrun(met_sec_overrun),
      .met_sec_unsat  (met_sec_unsat)
  );

  // Neighbour state, kept to the interface rules of the formal harness
  integer fe_pending;
  integer fe_age;
  integer since_done;
  integer edge_age[0:FQ_D-1];
  integer fe_beats;
  reg [NS-1:0] job_open;
  integer job_age[0:NS-1];
  integer cancel_age;
  reg cancel_open;
  reg [SW-1:0] cancel_slot;
  reg dec_open;
  integer dec_age;
  reg rel_open;
  integer rel_age;
  integer held_age;
  integer retries;
  integer n_repeat;
  integer wait_job;
  integer wait_dec;
  integer wait_rel;
  integer gate_low;
  integer stall;
  integer media_hold;
  integer k;
  integer cycle;

  // Coverage of the interesting events
  integer n_gates;
  integer n_packets;
  integer n_cuts;
  integer n_holds;
  integer n_retries;
  integer n_overruns;
  integer n_runs;
  integer n_flushes;
  integer n_run_waits;
  integer n_run_flushed;
  integer n_good;
  integer max_wait;
  integer n_failed;

  function automatic integer chance(input integer percent);
    chance = ($urandom % 100) < percent;
  endfunction

  // Drive one cycle of neighbour behaviour before the clock edge
  task automatic drive;
    integer settled;
    begin
      settled = 0;
      for (k = 0; k < fe_pending; k = k + 1) if (edge_age[k] >= 8) settled = settled + 1;

      // Read gate and zone
      if (rgate) begin
        if (chance(10)) rgate = 1'b0;
      end else if (gate_low > 0 && fe_pending < FQ_D && chance(3)) begin
        rgate = 1'b1;
      end
      zone_bind[`WP_B_SIZE4K_BIT] = $urandom;
      zone_bind[`WP_B_GBUD_LSB+:`WP_B_GBUD_W] = $urandom;
      retry_tune = {`WP_TUNE_W{1'b0}};
      retry_tune[`WP_B_GBUD_LSB-`WP_B_TUNE_LSB+:`WP_B_GBUD_W] = $urandom;
      hold_en = cycle % 20000 < 10000;
      dp_flush = ($urandom % 4000) == 0;
      fe_lead = chance(2);

      // Keep a sector on the media now and then, as a 4 KiB sector at a slow zone would
      if (media_hold > 0) begin
        media_hold = media_hold - 1;
      end else if (`WP_SIM_STALL > 0 && ($urandom % `WP_SIM_STALL) == 0) begin
        media_hold = $urandom % (`WP_SIM_STALL / 4);
      end

      // Front-end beats and end status
      fe_done_valid = 1'b0;
      fe_beat_valid = 1'b0;
      if (settled > 0 && media_hold == 0 && (fe_age >= ANSWER * 8 || chance(4))) begin
        fe_done_valid = 1'b1;
        fe_done_status = fe_beats ? ($urandom % 2 ? `WP_FE_ST_OK : `WP_FE_ST_TRUNC) :
            ($urandom % 2 ? `WP_FE_ST_NOSYNC : `WP_FE_ST_TRUNC);
        fe_done_backup = $urandom;
        fe_done_ta = $urandom;
      end else if (settled > 0 && since_done >= 8 && chance(60)) begin
        fe_beat_valid = 1'b1;
      end
      fe_beat_index = $urandom;
      fe_beat_last = chance(5);

      // Detector
      job_ready = wait_job >= ANSWER || chance(50);
      job_done_valid = 1'b0;
      for (k = 0; k < NS; k = k + 1) begin
        if (job_open[k] && !job_done_valid && (job_age[k] >= ANSWER || chance(
                30
            )) && !(u_sched.fe_sector && !u_sched.u_queue.e_fe_seen[u_sched.fe_entry] &&
                    u_sched.sl_entry[k*QW+:QW] == u_sched.fe_entry)) begin
          job_done_valid = 1'b1;
          job_done_slot  = k[SW-1:0];
        end
      end
      det_cancel_done = cancel_open && (cancel_age >= ANSWER || chance(50));

      // Decoder
      dec_start_ready = wait_dec >= ANSWER || chance(50);
      dec_done_valid = dec_open && (dec_age >= ANSWER || chance(30));
      dec_done_conv = chance(40);
      dec_done_iters = $urandom;
      dec_done_unsat = $urandom;

      // Release
      rel_ready = wait_rel >= ANSWER || chance(50);

      // Stall the release now and then so that the queue fills
      if (stall > 0) begin
        stall = stall - 1;
        rel_ready = 1'b0;
      end else if (`WP_SIM_STALL > 0 && ($urandom % `WP_SIM_STALL) == 0) begin
        stall = $urandom % (`WP_SIM_STALL / 4);
      end
      rel_done = rel_open && (rel_age >= ANSWER || chance(30));

      // Firmware
      sch_cmd_valid = sch_held && (held_age >= ANSWER || chance(20));
      sch_cmd_op = (retries < 3 && chance(50)) ? `WP_SCMD_RETRY : `WP_SCMD_RELEASE;
      if (!sch_held && chance(1)) begin
        sch_cmd_valid = 1'b1;
        sch_cmd_op    = `WP_SCMD_RELEASE;
      end
    end
  endtask

  // Update the neighbour state at the clock edge
  task automatic update;
    integer job_take;
    integer rel_take;
    begin
      job_take = job_valid && job_ready;
      rel_take = rel_valid && rel_ready;
      if (rgate && !u_sched.rgate_reg) begin
        edge_age[fe_pending] = 0;
        fe_pending = fe_pending + 1;
        n_gates = n_gates + 1;
      end
      if (fe_done_valid) begin
        for (k = 0; k < FQ_D - 1; k = k + 1) edge_age[k] = edge_age[k+1];
        fe_pending = fe_pending - 1;
        fe_beats   = 0;
        since_done = 0;
      end else begin
        since_done = since_done + 1;
        if (fe_beat_valid) fe_beats = 1;
      end
      for (k = 0; k < FQ_D; k = k + 1) edge_age[k] = edge_age[k] + 1;
      fe_age   = (settled_any() && !fe_done_valid) ? fe_age + 1 : 0;
      gate_low = rgate ? 0 : gate_low + 1;

      for (k = 0; k < NS; k = k + 1) begin
        if (dp_flush) job_open[k] = 1'b0;
        else if (job_take && job_slot == k[SW-1:0]) job_open[k] = 1'b1;
        else if (job_done_valid && job_done_slot == k[SW-1:0]) job_open[k] = 1'b0;
        else if (det_cancel_done && cancel_slot == k[SW-1:0]) job_open[k] = 1'b0;
        job_age[k] = job_open[k] ? job_age[k] + 1 : 0;
      end
      if (dp_flush || det_cancel_done) begin
        cancel_open = 1'b0;
      end else if (det_cancel) begin
        cancel_open = 1'b1;
        cancel_slot = det_cancel_slot;
      end
      cancel_age = cancel_open ? cancel_age + 1 : 0;
      if (dp_flush || dec_done_valid) dec_open = 1'b0;
      else if (dec_start_valid && dec_start_ready) dec_open = 1'b1;
      dec_age = dec_open ? dec_age + 1 : 0;
      if (rel_done) rel_open = 1'b0;
      else if (rel_take) rel_open = 1'b1;
      rel_age  = rel_open ? rel_age + 1 : 0;
      wait_job = (job_valid && !job_ready) ? wait_job + 1 : 0;
      wait_dec = (dec_start_valid && !dec_start_ready) ? wait_dec + 1 : 0;
      wait_rel = (rel_valid && !rel_ready) ? wait_rel + 1 : 0;
      held_age = (sch_held && !sch_cmd_valid) ? held_age + 1 : 0;

      // Keep the outcome of the open packet as the release would end it
      if (rel_take) rel_outcome = rel_status[`WP_TU_OUT_LSB+:`WP_OUT_W];
      else if (dp_flush && rel_open) rel_outcome = `WP_OUT_FLUSHED;

      if (rel_take || dp_flush) begin
        retries = 0;
      end else if (sch_held && sch_cmd_valid && sch_cmd_op == `WP_SCMD_RETRY) begin
        retries = retries + 1;
        if (retries > 1) n_repeat = n_repeat + 1;
      end

      // Count events
      if (rel_take) begin
        n_packets = n_packets + 1;
        if (rel_status[`WP_TU_OUT_LSB+:`WP_OUT_W] == `WP_OUT_GOOD) n_good = n_good + 1;
        else n_failed = n_failed + 1;
        if (rel_status[`WP_TU_CUT_BIT]) n_cuts = n_cuts + 1;
        if (rel_status[`WP_TU_RETRY_BIT]) n_retries = n_retries + 1;
      end
      if (sch_events[`WP_IRQ_HOLD]) n_holds = n_holds + 1;
      if (sch_events[`WP_IRQ_OVERRUN]) n_overruns = n_overruns + 1;
      if (u_sched.run_merge) n_runs = n_runs + 1;
      if (dp_flush) n_flushes = n_flushes + 1;
      if (rel_take && u_sched.u_queue.e_run[u_sched.head] &&
          rel_status[`WP_TU_OUT_LSB+:`WP_OUT_W] == `WP_OUT_FLUSHED)
        n_run_flushed = n_run_flushed + 1;
      if (u_sched.used != 0 && u_sched.u_queue.e_run[u_sched.head] &&
          u_sched.u_queue.e_ended[u_sched.head] == 0 && !rel_open)
        n_run_waits = n_run_waits + 1;
      if (u_sched.u_wp_sched_chk.head_wait > max_wait) max_wait = u_sched.u_wp_sched_chk.head_wait;
    end
  endtask

  function automatic integer settled_any;
    settled_any = fe_pending > 0 && edge_age[0] >= 8;
  endfunction

  integer failures;

  initial begin
    void'($urandom(SEED));
    failures = 0;
    rgate = 1'b0;
    zone_bind = {`WP_BIND_W{1'b0}};
    retry_tune = {`WP_TUNE_W{1'b0}};
    hold_en = 1'b0;
    dp_flush = 1'b0;
    sch_cmd_valid = 1'b0;
    sch_cmd_op = `WP_SCMD_RELEASE;
    fe_beat_valid = 1'b0;
    fe_beat_index = '0;
    fe_beat_last = 1'b0;
    fe_done_valid = 1'b0;
    fe_done_status = `WP_FE_ST_OK;
    fe_done_backup = 1'b0;
    fe_done_ta = 1'b0;
    fe_lead = 1'b0;
    job_ready = 1'b0;
    det_cancel_done = 1'b0;
    job_done_valid = 1'b0;
    job_done_slot = '0;
    dec_start_ready = 1'b0;
    dec_done_valid = 1'b0;
    dec_done_conv = 1'b0;
    dec_done_iters = '0;
    dec_done_unsat = '0;
    rel_ready = 1'b0;
    rel_done = 1'b0;
    rel_outcome = `WP_OUT_GOOD;
    fe_pending = 0;
    fe_age = 0;
    since_done = 100;
    fe_beats = 0;
    job_open = '0;
    cancel_open = 1'b0;
    cancel_slot = '0;
    cancel_age = 0;
    dec_open = 1'b0;
    dec_age = 0;
    rel_open = 1'b0;
    rel_age = 0;
    held_age = 0;
    retries = 0;
    n_repeat = 0;
    wait_job = 0;
    wait_dec = 0;
    wait_rel = 0;
    gate_low = 0;
    stall = 0;
    media_hold = 0;
    n_gates = 0;
    n_packets = 0;
    n_cuts = 0;
    n_holds = 0;
    n_retries = 0;
    n_overruns = 0;
    n_runs = 0;
    n_flushes = 0;
    n_run_waits = 0;
    n_run_flushed = 0;
    n_good = 0;
    max_wait = 0;
    n_failed = 0;
    for (k = 0; k < FQ_D; k = k + 1) edge_age[k] = 0;
    for (k = 0; k < NS; k = k + 1) job_age[k] = 0;

    $display("wp_sched_sim: %0d slots, %0d stores, queue of %0d, %0d cycles", NS, NST, 1 << QW,
             CYCLES);
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      drive();
      @(posedge clk);
      update();
      #0.5;
      if (cycle % 50000 == 49999) begin
        $display("wp_sched_sim: cycle %0d, %0d gates, %0d packets", cycle + 1, n_gates, n_packets);
      end
    end

    // Stop the gates and let every sector leave
    rgate = 1'b0;
    for (cycle = 0; cycle < 2000 && (u_sched.used != 0 || rel_open); cycle = cycle + 1) begin
      drive();
      rgate = 1'b0;
      dp_flush = 1'b0;
      @(posedge clk);
      update();
      #0.5;
    end

    $display("wp_sched_sim: %0d gates, %0d packets (%0d good, %0d failed)", n_gates, n_packets,
             n_good, n_failed);
    $display("wp_sched_sim: longest wait for a packet %0d cycles", max_wait);
    $display(
        "wp_sched_sim: %0d cut, %0d held, %0d retried (%0d repeated), %0d overrun events, %0d run joins, %0d flushes",
        n_cuts, n_holds, n_retries, n_repeat, n_overruns, n_runs, n_flushes);
    $display("wp_sched_sim: %0d cycles with a run at the head waiting for an end report, %0d flushed run packets",
             n_run_waits, n_run_flushed);
    if (n_packets != n_gates) begin
      $display("wp_sched_sim: FAIL %0d gates but %0d packets", n_gates, n_packets);
      failures = failures + 1;
    end
    if (n_cuts == 0 || n_holds == 0 || n_retries == 0 || n_repeat == 0 || n_overruns == 0 ||
        n_runs == 0 ||
        n_flushes == 0 || n_good == 0 || n_run_waits == 0 || n_run_flushed == 0) begin
      $display("wp_sched_sim: FAIL an event class was never reached");
      failures = failures + 1;
    end
    $display("wp_sched_sim: %0d passed, %0d failed", failures == 0 ? 2 : 2 - failures, failures);
    if (failures != 0) $fatal(1);
    $finish;
  end

endmodule
