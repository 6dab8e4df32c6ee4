// Detector job picker formal harness
`include "wp_defs.vh"

module wp_det_jobs_fv #(
    parameter integer JOBS = 4
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    job_fire,
    input wire [             1:0] free_index,
    input wire [        JOBS-1:0] job_valid_reg,
    input wire [   JOBS*JOBS-1:0] arrival_reg,
    input wire [`WP_TU_SEQ_W-1:0] job_seq_reg  [0:JOBS-1],
    input wire [        JOBS-1:0] eligible,
    input wire [             2:0] window_pick,
    input wire [        JOBS-1:0] complete,
    input wire [             2:0] report_pick
);

`ifdef FORMAL

  localparam integer SEQ_W = `WP_TU_SEQ_W;
  localparam integer HALF = 1 << (SEQ_W - 1);

  integer j;
  integer k;
  integer m;

  // Start in reset
  reg init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  always @(*) begin
    if (init_reg) assume (!rst_n);
  end

  // Record, for each accepted job, the jobs that were already held
  reg [JOBS-1:0] before_reg[0:JOBS-1];

  always @(posedge clk) begin
    for (j = 0; j < JOBS; j = j + 1) begin
      if (job_fire && free_index == j[1:0]) begin
        before_reg[j] <= job_valid_reg & ~(4'b0001 << j);
      end else if (job_fire) begin
        before_reg[j][free_index] <= 1'b0;
      end
    end
  end

  // Keep the previous cycle's jobs, on which the design bases its order
  reg [JOBS-1:0] prev_valid_reg;
  reg [JOBS*SEQ_W-1:0] prev_seqs_reg;
  reg [JOBS*JOBS-1:0] prev_before_reg;
  reg prev_live_reg;

  always @(posedge clk) begin
    prev_live_reg <= rst_n;
    prev_valid_reg <= job_valid_reg;
    for (j = 0; j < JOBS; j = j + 1) begin
      prev_seqs_reg[j*SEQ_W+:SEQ_W] <= job_seq_reg[j];
      prev_before_reg[j*JOBS+:JOBS] <= before_reg[j];
    end
  end

  // Job a is ahead of job b by sequence number, lower entry on a tie or at half the space
  function automatic ahead_of;
    input [JOBS*SEQ_W-1:0] seqs;
    input integer a;
    input integer b;
    reg [SEQ_W-1:0] difference;
    begin
      difference = seqs[b*SEQ_W+:SEQ_W] - seqs[a*SEQ_W+:SEQ_W];
      if (difference == 0 || difference == HALF) ahead_of = a < b;
      else ahead_of = difference < HALF;
    end
  endfunction

  // The sequence order of the held jobs is transitive
  function automatic transitive;
    input [JOBS-1:0] live;
    input [JOBS*SEQ_W-1:0] seqs;
    integer a;
    integer b;
    integer c;
    begin
      transitive = 1'b1;
      for (a = 0; a < JOBS; a = a + 1)
        for (b = 0; b < JOBS; b = b + 1)
          for (c = 0; c < JOBS; c = c + 1)
            if (live[a] && live[b] && live[c] && a != b && b != c && a != c &&
                ahead_of(seqs, a, b) && ahead_of(seqs, b, c) && !ahead_of(seqs, a, c))
              transitive = 1'b0;
    end
  endfunction

  // Pick the candidate that no other candidate is ahead of
  function automatic [2:0] reference_pick;
    input [JOBS-1:0] mask;
    input by_sequence;
    input [JOBS*SEQ_W-1:0] seqs;
    input [JOBS*JOBS-1:0] earlier;
    integer a;
    integer b;
    reg beaten;
    begin
      reference_pick = 3'b000;
      for (a = 0; a < JOBS; a = a + 1) begin
        beaten = !mask[a];
        for (b = 0; b < JOBS; b = b + 1) begin
          if (b != a && mask[b]) begin
            if (by_sequence ? ahead_of(seqs, b, a) : earlier[a*JOBS+b]) beaten = 1'b1;
          end
        end
        if (!beaten) reference_pick = {1'b1, a[1:0]};
      end
    end
  endfunction

  wire by_sequence = transitive(prev_valid_reg, prev_seqs_reg);

  // Check that a candidate is always picked, and that it is the oldest
  always @(*) begin
    if (rst_n && prev_live_reg) begin
      a_window_found : assert ((eligible == {JOBS{1'b0}}) || window_pick[2]);
      a_report_found : assert ((complete == {JOBS{1'b0}}) || report_pick[2]);
      a_window_pick :
      assert (window_pick ==
              reference_pick(eligible, by_sequence, prev_seqs_reg, prev_before_reg));
      a_report_pick :
      assert (report_pick ==
              reference_pick(complete, by_sequence, prev_seqs_reg, prev_before_reg));
    end
  end

  // Candidates were held in the previous cycle with the same sequence number,
  // and held jobs are ordered one way by acceptance
  reg candidates_held;
  reg earlier_one_way;
  reg earlier_chain;
  reg arrival_kept;

  always @(*) begin
    candidates_held = 1'b1;
    earlier_one_way = 1'b1;
    earlier_chain   = 1'b1;
    arrival_kept    = 1'b1;
    for (j = 0; j < JOBS; j = j + 1) begin
      if ((eligible[j] || complete[j]) &&
          !(prev_valid_reg[j] && prev_seqs_reg[j*SEQ_W+:SEQ_W] == job_seq_reg[j]))
        candidates_held = 1'b0;
      if (job_valid_reg[j] && !arrival_reg[j*JOBS+j]) arrival_kept = 1'b0;
      for (k = 0; k < JOBS; k = k + 1) begin
        if (j != k && job_valid_reg[j] && job_valid_reg[k]) begin
          if (before_reg[j][k] == before_reg[k][j]) earlier_one_way = 1'b0;
          if (arrival_reg[j*JOBS+k] != before_reg[k][j]) arrival_kept = 1'b0;
        end
        for (m = 0; m < JOBS; m = m + 1) begin
          if (job_valid_reg[j] && job_valid_reg[k] && job_valid_reg[m] && before_reg[j][k] &&
              before_reg[k][m] && !before_reg[j][m])
            earlier_chain = 1'b0;
        end
      end
    end
  end

  always @(*) begin
    if (rst_n && prev_live_reg) a_candidate_held : assert (candidates_held);
    if (rst_n) begin
      a_earlier_one_way : assert (earlier_one_way);
      a_earlier_chain : assert (earlier_chain);
      a_arrival_kept : assert (arrival_kept);
    end
  end

  // Reach picks among several candidates, across the wrap and by acceptance
  always @(posedge clk) begin
    if (rst_n) begin
      c_window_three : cover ((eligible[0] + eligible[1] + eligible[2] + eligible[3]) >= 3);
      c_window_wrap : cover (window_pick[2] && eligible[0] && eligible[1] &&
                             job_seq_reg[0] > job_seq_reg[1] && window_pick[1:0] == 2'd0);
      c_report_two : cover (complete[0] + complete[1] + complete[2] + complete[3] >= 2);
      c_circle_pick : cover (!by_sequence && window_pick[2] &&
                             (eligible[0] + eligible[1] + eligible[2] + eligible[3]) >= 3);
    end
  end

`endif

endmodule

bind wp_det_jobs wp_det_jobs_fv u_wp_det_jobs_fv (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_fire     (job_fire),
    .free_index   (free_index),
    .job_valid_reg(job_valid_reg),
    .arrival_reg  (arrival_reg),
    .job_seq_reg  (job_seq_reg),
    .eligible     (eligible),
    .window_pick  (window_pick),
    .complete     (complete),
    .report_pick  (report_pick)
);
