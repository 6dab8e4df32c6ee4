// Detector job picker checker
`include "wp_defs.vh"

module wp_det_jobs_chk #(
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

  localparam integer SEQ_W = `WP_TU_SEQ_W;
  localparam integer HALF = 1 << (SEQ_W - 1);

  // Some job is always the oldest candidate
  a_window_found :
  assert property (@(posedge clk) disable iff (!rst_n) eligible != '0 |-> window_pick[2]);
  a_report_found :
  assert property (@(posedge clk) disable iff (!rst_n) complete != '0 |-> report_pick[2]);

  // The pick is a candidate
  a_window_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_pick[2] |-> eligible[window_pick[1:0]]);
  a_report_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_pick[2] |-> complete[report_pick[1:0]]);

  // Record the jobs held when each job was accepted
  logic [JOBS-1:0] before_reg[JOBS];

  always @(posedge clk) begin
    for (int j = 0; j < JOBS; j++) begin
      if (!rst_n) begin
        before_reg[j] <= '0;
      end else if (job_fire && int'(free_index) == j) begin
        before_reg[j] <= job_valid_reg & ~(JOBS'(1) << j);
      end else if (job_fire) begin
        before_reg[j][free_index] <= 1'b0;
      end
    end
  end

  // Keep the jobs of the previous cycle, which the registered order describes
  logic prev_live_reg;
  logic [JOBS-1:0] prev_valid_reg;
  logic [JOBS*SEQ_W-1:0] prev_seqs_reg;
  logic [JOBS*JOBS-1:0] prev_before_reg;

  always @(posedge clk) begin
    prev_live_reg  <= rst_n;
    prev_valid_reg <= job_valid_reg;
    for (int j = 0; j < JOBS; j++) begin
      prev_seqs_reg[j*SEQ_W+:SEQ_W] <= job_seq_reg[j];
      prev_before_reg[j*JOBS+:JOBS] <= before_reg[j];
    end
  end

  // Test whether job a is ahead of job b by sequence number, the lower entry
  // winning a tie or a distance of half the space
  function automatic logic ahead_of(input logic [JOBS*SEQ_W-1:0] seqs, input int a, input int b);
    logic [SEQ_W-1:0] difference;
    difference = seqs[b*SEQ_W+:SEQ_W] - seqs[a*SEQ_W+:SEQ_W];
    if (difference == '0 || int'(difference) == HALF) return a < b;
    return int'(difference) < HALF;
  endfunction

  // Test the sequence order of the held jobs for transitivity
  function automatic logic transitive(input logic [JOBS-1:0] live,
                                      input logic [JOBS*JOBS-1:0] ahead);
    for (int a = 0; a < JOBS; a++) begin
      for (int b = 0; b < JOBS; b++) begin
        for (int c = 0; c < JOBS; c++) begin
          if (live[a] && live[b] && live[c] && a != b && b != c && a != c &&
              ahead[a*JOBS+b] && ahead[b*JOBS+c] && !ahead[a*JOBS+c])
            return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Pick the candidate that no other candidate is ahead of
  function automatic logic [2:0] reference_pick(input logic [JOBS-1:0] mask,
                                                input logic [JOBS*JOBS-1:0] ahead);
    logic beaten;
    reference_pick = 3'b000;
    for (int a = 0; a < JOBS; a++) begin
      beaten = !mask[a];
      for (int b = 0; b < JOBS; b++) begin
        if (b != a && mask[b] && ahead[b*JOBS+a]) beaten = 1'b1;
      end
      if (!beaten) reference_pick = {1'b1, 2'(a)};
    end
  endfunction

  // Order the previous cycle's jobs by sequence number, or else by acceptance
  logic [JOBS*JOBS-1:0] sequence_ahead;
  logic [JOBS*JOBS-1:0] arrival_ahead;
  logic by_sequence;
  logic [2:0] window_expect;
  logic [2:0] report_expect;

  always_comb begin
    for (int a = 0; a < JOBS; a++) begin
      for (int b = 0; b < JOBS; b++) begin
        sequence_ahead[a*JOBS+b] = ahead_of(prev_seqs_reg, a, b);
        arrival_ahead[a*JOBS+b]  = prev_before_reg[b*JOBS+a];
      end
    end
    by_sequence = transitive(prev_valid_reg, sequence_ahead);
  end

  // Work out the reference picks
  always_comb begin
    window_expect = reference_pick(eligible, by_sequence ? sequence_ahead : arrival_ahead);
    report_expect = reference_pick(complete, by_sequence ? sequence_ahead : arrival_ahead);
  end

  // Compare both picks with the reference
  a_window_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_live_reg |-> window_pick == window_expect);
  a_report_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_live_reg |-> report_pick == report_expect);

  // Check the candidates and the acceptance order of the held jobs
  logic candidates_held;
  logic earlier_one_way;
  logic earlier_chain;
  logic arrival_kept;

  always_comb begin
    candidates_held = 1'b1;
    earlier_one_way = 1'b1;
    earlier_chain   = 1'b1;
    arrival_kept    = 1'b1;
    for (int j = 0; j < JOBS; j++) begin
      if ((eligible[j] || complete[j]) &&
          !(prev_valid_reg[j] && prev_seqs_reg[j*SEQ_W+:SEQ_W] == job_seq_reg[j]))
        candidates_held = 1'b0;
      if (job_valid_reg[j] && !arrival_reg[j*JOBS+j]) arrival_kept = 1'b0;
      for (int k = 0; k < JOBS; k++) begin
        if (j != k && job_valid_reg[j] && job_valid_reg[k]) begin
          if (before_reg[j][k] == before_reg[k][j]) earlier_one_way = 1'b0;
          if (arrival_reg[j*JOBS+k] != before_reg[k][j]) arrival_kept = 1'b0;
        end
        for (int m = 0; m < JOBS; m++) begin
          if (job_valid_reg[j] && job_valid_reg[k] && job_valid_reg[m] && before_reg[j][k] &&
              before_reg[k][m] && !before_reg[j][m])
            earlier_chain = 1'b0;
        end
      end
    end
  end

  // Require every candidate to have been held in the previous cycle with the same sequence number
  a_candidate_held :
  assert property (@(posedge clk) disable iff (!rst_n) prev_live_reg |-> candidates_held);

  // Check that the acceptance order is strict and total, and that the array keeps the same one
  a_earlier_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) earlier_one_way);
  a_earlier_chain :
  assert property (@(posedge clk) disable iff (!rst_n) earlier_chain);
  a_arrival_kept :
  assert property (@(posedge clk) disable iff (!rst_n) arrival_kept);

endmodule

bind wp_det_jobs wp_det_jobs_chk u_wp_det_jobs_chk (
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
