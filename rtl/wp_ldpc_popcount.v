// LDPC unsatisfied row count
module wp_ldpc_popcount (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         s_valid,
    input  wire [383:0] s_unsatisfied,
    output wire         m_valid,
    output wire [  8:0] m_count
);

  localparam integer GROUP = 16;
  localparam integer GROUPS = 24;
  localparam integer GROUP_COUNT_W = 5;
  localparam integer COUNT_W = 9;

  reg [GROUPS*GROUP_COUNT_W-1:0] group_count_reg;
  reg [             COUNT_W-1:0] count_reg;
  reg [                     1:0] valid_reg;

  // Count each group of sixteen through a tree of small adders
  genvar g;
  genvar i;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire [15:0] bits = s_unsatisfied[g*GROUP+:GROUP];
      wire [1:0] pairs[0:7];
      wire [2:0] quads[0:3];
      wire [3:0] octets[0:1];
      for (i = 0; i < 8; i = i + 1) begin : g_pair
        assign pairs[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
      end
      for (i = 0; i < 4; i = i + 1) begin : g_quad
        assign quads[i] = {1'b0, pairs[2*i]} + {1'b0, pairs[2*i+1]};
      end
      for (i = 0; i < 2; i = i + 1) begin : g_octet
        assign octets[i] = {1'b0, quads[2*i]} + {1'b0, quads[2*i+1]};
      end
      always @(posedge clk) begin
        group_count_reg[g*GROUP_COUNT_W+:GROUP_COUNT_W] <= {1'b0, octets[0]} + {1'b0, octets[1]};
      end
    end
  endgenerate

  // Sum the group counts through a balanced tree
  wire [5:0] sum12[0:11];
  wire [6:0] sum6 [ 0:5];
  wire [7:0] sum3 [ 0:2];

  generate
    for (i = 0; i < 12; i = i + 1) begin : g_sum12
      assign sum12[i] = {1'b0, group_count_reg[(2*i)*GROUP_COUNT_W+:GROUP_COUNT_W]} +
          {1'b0, group_count_reg[(2*i+1)*GROUP_COUNT_W+:GROUP_COUNT_W]};
    end
    for (i = 0; i < 6; i = i + 1) begin : g_sum6
      assign sum6[i] = {1'b0, sum12[2*i]} + {1'b0, sum12[2*i+1]};
    end
    for (i = 0; i < 3; i = i + 1) begin : g_sum3
      assign sum3[i] = {1'b0, sum6[2*i]} + {1'b0, sum6[2*i+1]};
    end
  endgenerate

  always @(posedge clk) begin
    count_reg <= {1'b0, sum3[0]} + {1'b0, sum3[1]} + {1'b0, sum3[2]};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 2'b00;
    end else begin
      valid_reg <= {valid_reg[0], s_valid};
    end
  end

  assign m_valid = valid_reg[1];
  assign m_count = count_reg;

endmodule
