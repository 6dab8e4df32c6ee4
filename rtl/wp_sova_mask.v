// SOVA end mask
`include "wp_defs.vh"

module wp_sova_mask (
    input  wire                                                clk,
    input  wire                                                rst_n,
    input  wire                                                advance,
    input  wire                                                clear,
    input  wire                                                cfg_end_given,
    input  wire [                                         3:0] seam_state,
    input  wire [                     `WP_END_MASK_STEPS-1:0] s_stage_valid,
    input  wire [                     `WP_END_MASK_STEPS-1:0] s_stage_last,
    input  wire [(`WP_END_MASK_STEPS-1)*2*`WP_STATES-1:0] s_stage_enable,
    output reg  [                             `WP_STATES-1:0] m_mask,
    output reg                                                 m_mask_on
);

  localparam integer STATES = `WP_STATES;
  localparam integer BRANCHES = 2 * STATES;
  localparam integer STEPS = `WP_END_MASK_STEPS;
  localparam [STATES-1:0] ALL_STATES = {STATES{1'b1}};

  genvar d;

  // States with an enabled branch into the mask of the step after
  function automatic [STATES-1:0] predecessors;
    input [STATES-1:0] mask;
    input [BRANCHES-1:0] enable;
    integer state;
    begin
      for (state = 0; state < STATES; state = state + 1) begin
        predecessors[state] = (enable[2*state] & mask[(2*state)%STATES]) |
            (enable[2*state+1] & mask[(2*state+1)%STATES]);
      end
    end
  endfunction

  wire [STATES-1:0] seam_onehot = {{(STATES - 1) {1'b0}}, 1'b1} << seam_state;

  // Walk back from the last step through the steps behind it
  wire [STATES-1:0] mask_at[0:STEPS-1];
  wire [STEPS-1:0] active_at;

  generate
    for (d = STEPS - 1; d >= 0; d = d - 1) begin : g_stage
      wire hit = s_stage_valid[d] & s_stage_last[d];
      if (d == STEPS - 1) begin : g_top
        assign active_at[d] = hit;
        assign mask_at[d]   = hit ? seam_onehot : ALL_STATES;
      end else begin : g_below
        wire [BRANCHES-1:0] enable_after = s_stage_enable[d*BRANCHES+:BRANCHES];
        assign active_at[d] = hit | active_at[d+1];
        assign mask_at[d] = hit ? seam_onehot :
            (active_at[d+1] ? predecessors(mask_at[d+1], enable_after) : ALL_STATES);
      end
    end
  endgenerate

  // Register the mask of the step that enters the path memory next
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      m_mask    <= ALL_STATES;
      m_mask_on <= 1'b0;
    end else if (advance) begin
      m_mask    <= mask_at[0];
      m_mask_on <= cfg_end_given & active_at[0];
    end
  end

endmodule
