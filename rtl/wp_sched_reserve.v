// Engine reservation for the oldest sector
`include "wp_defs.vh"

module wp_sched_reserve (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  flush,
    input  wire                  dec_take,
    input  wire                  dec_done,
    input  wire [           3:0] dec_lbud,
    input  wire [  `WP_NB_W-1:0] dec_nb,
    input  wire [          15:0] dec_iter_cycles,
    input  wire                  reserve,
    input  wire [`WP_SLOT_W-1:0] dec_busy_slot,
    output wire                  res_active,
    output wire [`WP_SLOT_W-1:0] res_slot,
    output wire [          15:0] res_cycles
);

  localparam integer RES_W = 16;
  localparam integer PROD_W = 20;

  // Decode budget of the running decode
  reg                   active_reg;
  reg  [`WP_SLOT_W-1:0] slot_reg;
  reg  [           1:0] stage_reg;
  reg  [           3:0] lbud_reg;
  reg  [  `WP_NB_W-1:0] nb_reg;
  reg  [    PROD_W-1:0] prod_reg;
  reg  [     RES_W-1:0] count_reg;
  wire [    PROD_W-1:0] total = prod_reg + {{(PROD_W - `WP_NB_W - 1) {1'b0}}, nb_reg, 1'b0} + 32;

  // Load the estimate three cycles after the start and count it down
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg <= 1'b0;
      stage_reg  <= 2'd0;
      count_reg  <= {RES_W{1'b0}};
    end else begin
      active_reg <= reserve && !dec_done;
      if (dec_take) begin
        stage_reg <= 2'd1;
        count_reg <= {RES_W{1'b0}};
      end else if (stage_reg == 2'd1) begin
        stage_reg <= 2'd2;
      end else if (stage_reg == 2'd2) begin
        stage_reg <= 2'd0;
        count_reg <= (total[PROD_W-1:RES_W] != {(PROD_W - RES_W) {1'b0}}) ?
            {RES_W{1'b1}} : total[RES_W-1:0];
      end else if (count_reg != {RES_W{1'b0}}) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Keep the budget of the decode
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_reg <= {`WP_SLOT_W{1'b0}};
    end else begin
      slot_reg <= dec_busy_slot;
    end
  end

  always @(posedge clk) begin
    if (dec_take) begin
      lbud_reg <= dec_lbud;
      nb_reg   <= dec_nb;
    end
    if (stage_reg == 2'd1) prod_reg <= lbud_reg * dec_iter_cycles;
  end

  assign res_active = active_reg;
  assign res_slot   = slot_reg;
  assign res_cycles = count_reg;

endmodule
