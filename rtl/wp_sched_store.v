// Decision stores and release offer
`include "wp_defs.vh"

module wp_sched_store #(
    parameter integer NST   = `WP_STORES,
    parameter integer FMT_W = `WP_B_TUNE_LSB
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        flush,
    input  wire                        offer_block,
    input  wire                        take_store,
    input  wire [           FMT_W-1:0] take_fmt,
    input  wire                        head_ready,
    input  wire                        head_zero,
    input  wire                        head_size,
    input  wire [     `WP_STORE_W-1:0] head_store,
    input  wire [     `WP_TUSER_W-1:0] head_status,
    input  wire                        rel_ready,
    input  wire                        rel_done,
    output wire                        rel_valid,
    output wire [     `WP_STORE_W-1:0] rel_store,
    output wire                        rel_zero,
    output wire [      `WP_BIND_W-1:0] rel_bind,
    output wire [     `WP_TUSER_W-1:0] rel_status,
    output wire                        rel_take,
    output wire                        rel_busy,
    output wire [             NST-1:0] store_busy,
    output reg  [     `WP_STORE_W-1:0] free_stores,
    output wire [       `WP_STORE_W:0] store_pick,
    output reg  [       NST*FMT_W-1:0] store_fmt_all
);

  localparam integer STW = `WP_STORE_W;
  localparam integer BW = `WP_BIND_W;

  integer t;

  // Count and pick free stores
  reg [  NST-1:0] store_busy_reg;
  reg [FMT_W-1:0] store_fmt                 [0:NST-1];

  function automatic [STW:0] lowest_store;
    input [NST-1:0] mask;
    integer k;
    begin
      lowest_store = {1'b0, {STW{1'b0}}};
      for (k = NST - 1; k >= 0; k = k - 1) begin
        if (mask[k]) lowest_store = {1'b1, k[STW-1:0]};
      end
    end
  endfunction

  always @(*) begin
    free_stores = {STW{1'b0}};
    for (t = 0; t < NST; t = t + 1) begin
      free_stores = free_stores + {{(STW - 1) {1'b0}}, !store_busy_reg[t]};
    end
  end

  assign store_pick = lowest_store(~store_busy_reg);
  assign store_busy = store_busy_reg;

  // Release offer
  reg                   rel_valid_reg;
  reg [        STW-1:0] rel_store_reg;
  reg                   rel_zero_reg;
  reg [         BW-1:0] rel_bind_reg;
  reg [`WP_TUSER_W-1:0] rel_status_reg;
  reg                   rel_busy_reg;
  reg                   rel_busy_store_valid_reg;
  reg [        STW-1:0] rel_busy_store_reg;

  wire rel_load = !rel_valid_reg && !rel_busy_reg && head_ready && !flush;

  assign rel_take = rel_valid_reg && !offer_block && rel_ready;

  // Track the decision stores
  always @(posedge clk) begin
    if (!rst_n) begin
      store_busy_reg <= {NST{1'b0}};
    end else begin
      for (t = 0; t < NST; t = t + 1) begin
        if (flush) begin
          store_busy_reg[t] <= rel_busy_reg && rel_busy_store_valid_reg && !rel_done &&
              rel_busy_store_reg == t[STW-1:0];
        end else if (take_store && store_pick[STW-1:0] == t[STW-1:0]) begin
          store_busy_reg[t] <= 1'b1;
        end else if (rel_done && rel_busy_reg && rel_busy_store_valid_reg &&
                     rel_busy_store_reg == t[STW-1:0]) begin
          store_busy_reg[t] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (take_store) begin
      store_fmt[store_pick[STW-1:0]] <= take_fmt;
    end
  end

  always @(*) begin
    for (t = 0; t < NST; t = t + 1) store_fmt_all[t*FMT_W+:FMT_W] = store_fmt[t];
  end

  // Offer the head of the queue to the release
  reg [BW-1:0] head_bind;

  always @(*) begin
    head_bind = {BW{1'b0}};
    if (head_zero) begin
      head_bind[`WP_B_SIZE4K_BIT] = head_size;
    end else begin
      head_bind[FMT_W-1:0] = store_fmt[head_store];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      rel_valid_reg <= 1'b0;
    end else if (rel_load) begin
      rel_valid_reg <= 1'b1;
    end else if (rel_take) begin
      rel_valid_reg <= 1'b0;
    end
  end

  // Send store 0 with a zero-payload packet, whose entry never recorded a store
  always @(posedge clk) begin
    if (!rst_n) begin
      rel_store_reg  <= {STW{1'b0}};
      rel_zero_reg   <= 1'b0;
      rel_bind_reg   <= {BW{1'b0}};
      rel_status_reg <= {`WP_TUSER_W{1'b0}};
    end else if (rel_load) begin
      rel_store_reg  <= head_zero ? {STW{1'b0}} : head_store;
      rel_zero_reg   <= head_zero;
      rel_bind_reg   <= head_bind;
      rel_status_reg <= head_status;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_busy_reg <= 1'b0;
    end else if (rel_take) begin
      rel_busy_reg <= 1'b1;
    end else if (rel_done) begin
      rel_busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rel_take) begin
      rel_busy_store_valid_reg <= !rel_zero_reg;
      rel_busy_store_reg       <= rel_store_reg;
    end
  end

  assign rel_valid  = rel_valid_reg && !offer_block;
  assign rel_store  = rel_store_reg;
  assign rel_zero   = rel_zero_reg;
  assign rel_bind   = rel_bind_reg;
  assign rel_status = rel_status_reg;
  assign rel_busy   = rel_busy_reg;

endmodule
