// Interpolator beat packer
`include "wp_defs.vh"

module wp_interp_pack (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [ `WP_LANES-1:0] s_valid,
    input  wire [`WP_BEAT_W-1:0] s_data,
    input  wire [ `WP_LANES-1:0] s_erase,
    input  wire                  s_start,
    input  wire                  s_gate,
    output wire                  m_valid,
    output wire [`WP_BEAT_W-1:0] m_data,
    output wire [ `WP_LANES-1:0] m_erase,
    output wire                  m_gate
);

  localparam LANES = `WP_LANES;
  localparam SMP_W = `WP_SMP_W;
  localparam QUEUE = LANES - 1;
  localparam SEQ = QUEUE + LANES;
  localparam COUNT_W = 2;
  localparam TOTAL_W = 3;

  reg  [    COUNT_W-1:0] count_reg;
  reg  [QUEUE*SMP_W-1:0] queue_data_reg;
  reg  [      QUEUE-1:0] queue_erase_reg;

  // Count the new samples
  wire [    COUNT_W-1:0] count_used = s_start ? {COUNT_W{1'b0}} : count_reg;
  reg  [    TOTAL_W-1:0] lanes_used;

  always @(*) begin
    casez (s_valid)
      4'b1???: lanes_used = 3'd4;
      4'b01??: lanes_used = 3'd3;
      4'b001?: lanes_used = 3'd2;
      4'b0001: lanes_used = 3'd1;
      default: lanes_used = 3'd0;
    endcase
  end

  wire [  TOTAL_W-1:0] total = {1'b0, count_used} + lanes_used;
  wire                 emit = total[TOTAL_W-1];

  // Append the new samples behind the queue
  reg  [SEQ*SMP_W-1:0] seq_data;
  reg  [      SEQ-1:0] seq_erase;

  always @(*) begin
    case (count_used)
      2'd0: begin
        seq_data  = {{QUEUE * SMP_W{1'b0}}, s_data};
        seq_erase = {{QUEUE{1'b0}}, s_erase};
      end
      2'd1: begin
        seq_data  = {{(QUEUE - 1) * SMP_W{1'b0}}, s_data, queue_data_reg[0+:SMP_W]};
        seq_erase = {{(QUEUE - 1) {1'b0}}, s_erase, queue_erase_reg[0]};
      end
      2'd2: begin
        seq_data  = {{SMP_W{1'b0}}, s_data, queue_data_reg[0+:2*SMP_W]};
        seq_erase = {1'b0, s_erase, queue_erase_reg[1:0]};
      end
      default: begin
        seq_data  = {s_data, queue_data_reg};
        seq_erase = {s_erase, queue_erase_reg};
      end
    endcase
  end

  // Emit a full beat and keep the rest
  reg                   valid_reg;
  reg [LANES*SMP_W-1:0] data_reg;
  reg [      LANES-1:0] erase_reg;
  reg                   gate_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg       <= {COUNT_W{1'b0}};
      queue_data_reg  <= {QUEUE * SMP_W{1'b0}};
      queue_erase_reg <= {QUEUE{1'b0}};
      valid_reg       <= 1'b0;
      data_reg        <= {LANES * SMP_W{1'b0}};
      erase_reg       <= {LANES{1'b0}};
      gate_reg        <= 1'b0;
    end else begin
      gate_reg  <= s_gate;
      valid_reg <= emit;
      if (emit) begin
        count_reg       <= total[COUNT_W-1:0];
        queue_data_reg  <= seq_data[LANES*SMP_W+:QUEUE*SMP_W];
        queue_erase_reg <= seq_erase[LANES+:QUEUE];
        data_reg        <= seq_data[0+:LANES*SMP_W];
        erase_reg       <= seq_erase[0+:LANES];
      end else begin
        count_reg       <= total[COUNT_W-1:0];
        queue_data_reg  <= seq_data[0+:QUEUE*SMP_W];
        queue_erase_reg <= seq_erase[0+:QUEUE];
      end
    end
  end

  assign m_valid = valid_reg;
  assign m_data  = data_reg;
  assign m_erase = erase_reg;
  assign m_gate  = gate_reg;

endmodule
