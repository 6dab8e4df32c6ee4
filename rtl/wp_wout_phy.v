// Rate FIFO and write PHY port
`include "wp_defs.vh"

module wp_wout_phy (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         wgate,
    input  wire                         wphy_pull,
    output wire                         wphy_valid,
    output wire [      `WP_GROUP_W-1:0] wphy_nrz,
    output wire [`WP_GROUP_PCOMP_W-1:0] wphy_precomp,
    input  wire                         grp_valid,
    input  wire [      `WP_GROUP_W-1:0] grp_nrz,
    input  wire [`WP_GROUP_PCOMP_W-1:0] grp_pcomp,
    input  wire [  `WP_WSEQ_W-1:0] grp_tag,
    input  wire                         grp_first,
    input  wire                         grp_last,
    output wire [                  5:0] fifo_count,
    input  wire [  `WP_WSEQS-1:0] killed,
    input  wire [  `WP_WSEQ_W-1:0] next_seq,
    input  wire                         dp_flush,
    output wire                         drain_valid,
    output wire [  `WP_WSEQ_W-1:0] drain_seq,
    output wire [  `WP_WSEQ_W-1:0] phy_seq,
    output wire [                 15:0] wdone,
    output wire                         fault_early,
    output wire                         fault_underrun,
    output wire                         fault_drop
);

  localparam integer DEPTH = 32;
  localparam integer PTR_W = 5;
  localparam integer ENTRY_W = `WP_GROUP_W + `WP_GROUP_PCOMP_W + `WP_WSEQ_W + 2;
  localparam [5:0] PREFILL = 6'd16;

  // Entry fields
  localparam integer E_PCOMP_LSB = `WP_GROUP_W;
  localparam integer E_TAG_LSB = E_PCOMP_LSB + `WP_GROUP_PCOMP_W;
  localparam integer E_FIRST_BIT = E_TAG_LSB + `WP_WSEQ_W;
  localparam integer E_LAST_BIT = E_FIRST_BIT + 1;

  // Port states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ACTIVE = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;

  // FIFO in flops
  reg  [ENTRY_W-1:0] mem       [0:DEPTH-1];
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [        5:0] count_reg;

  wire [ENTRY_W-1:0] head = mem[rd_ptr_reg];
  wire [`WP_WSEQ_W-1:0] head_tag = head[E_TAG_LSB+:`WP_WSEQ_W];
  wire               head_first = head[E_FIRST_BIT];
  wire               head_last = head[E_LAST_BIT];
  wire               head_killed = count_reg != 6'd0 && killed[head_tag];
  wire               push = grp_valid && !killed[grp_tag];

  // Port state
  reg  [        1:0] state_reg;
  reg  [`WP_WSEQ_W-1:0] phy_seq_reg;
  reg                wgate_reg;
  reg  [       15:0] wdone_reg;
  reg                early_reg;
  reg                underrun_reg;
  reg                drop_reg;
  reg                drain_valid_reg;
  reg  [`WP_WSEQ_W-1:0] drain_seq_reg;

  wire               gate_edge = wgate && !wgate_reg;
  wire               head_ours = count_reg != 6'd0 && head_tag == phy_seq_reg && !killed[head_tag];
  wire               ready_idle = head_ours && head_first && count_reg >= PREFILL;
  wire               valid_int = (state_reg == ST_IDLE && ready_idle) ||
      (state_reg == ST_ACTIVE && head_ours);

  // Transfers of the gate
  wire               in_gate = !dp_flush && wgate &&
      (state_reg == ST_ACTIVE || (state_reg == ST_IDLE && gate_edge));
  wire               pop_data = in_gate && wphy_pull && valid_int;
  wire               pop_kill = head_killed;
  wire               pop = pop_data || pop_kill;
  wire               sector_exists = phy_seq_reg != next_seq;

  // Faults
  wire               early_now = !dp_flush && state_reg == ST_IDLE && gate_edge && !ready_idle;
  wire               underrun_now = !dp_flush && state_reg == ST_ACTIVE && wgate && wphy_pull &&
      !head_ours;
  wire               drop_now = !dp_flush && state_reg == ST_ACTIVE && !wgate;
  wire               drain_now = (early_now && sector_exists) || underrun_now || drop_now;
  wire               done_now = pop_data && head_last;

  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_reg] <= {grp_last, grp_first, grp_tag, grp_pcomp, grp_nrz};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg      <= {PTR_W{1'b0}};
      rd_ptr_reg      <= {PTR_W{1'b0}};
      count_reg       <= 6'd0;
      state_reg       <= ST_IDLE;
      phy_seq_reg     <= {`WP_WSEQ_W{1'b0}};
      wgate_reg       <= 1'b0;
      wdone_reg       <= 16'd0;
      early_reg       <= 1'b0;
      underrun_reg    <= 1'b0;
      drop_reg        <= 1'b0;
      drain_valid_reg <= 1'b0;
      drain_seq_reg   <= {`WP_WSEQ_W{1'b0}};
    end else begin
      wgate_reg       <= wgate;
      early_reg       <= early_now;
      underrun_reg    <= underrun_now;
      drop_reg        <= drop_now;
      drain_valid_reg <= drain_now;
      drain_seq_reg   <= phy_seq_reg;

      // FIFO pointers
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {5'd0, push} - {5'd0, pop};

      // Gate sequence
      if (dp_flush) begin
        // A gate high at the flush is ignored until it falls
        phy_seq_reg <= next_seq;
        state_reg   <= wgate ? ST_WAIT : ST_IDLE;
      end else begin
        if (drain_now || done_now) begin
          phy_seq_reg <= phy_seq_reg + 1'b1;
        end
        if (done_now) begin
          wdone_reg <= wdone_reg + 1'b1;
        end
        case (state_reg)
          ST_IDLE: begin
            if (gate_edge) begin
              state_reg <= ready_idle ? ST_ACTIVE : ST_WAIT;
            end
          end
          ST_ACTIVE: begin
            if (drop_now) begin
              state_reg <= ST_IDLE;
            end else if (underrun_now || done_now) begin
              state_reg <= ST_WAIT;
            end
          end
          default: begin
            if (!wgate) begin
              state_reg <= ST_IDLE;
            end
          end
        endcase
      end
    end
  end

  assign wphy_valid     = rst_n && valid_int;
  assign wphy_nrz       = wphy_valid ? head[0+:`WP_GROUP_W] : {`WP_GROUP_W{1'b0}};
  assign wphy_precomp   = wphy_valid ? head[E_PCOMP_LSB+:`WP_GROUP_PCOMP_W] :
      {`WP_GROUP_PCOMP_W{1'b0}};
  assign fifo_count     = count_reg;
  assign drain_valid    = drain_valid_reg;
  assign drain_seq      = drain_seq_reg;
  assign phy_seq        = phy_seq_reg;
  assign wdone          = wdone_reg;
  assign fault_early    = early_reg;
  assign fault_underrun = underrun_reg;
  assign fault_drop     = drop_reg;

endmodule
