// Mark mismatch count
module wp_frame_popcount (
    input  wire [15:0] bits,
    output wire [ 4:0] count
);

  // Add in pairs, then nibbles, then bytes
  wire [1:0] pair  [0:7];
  wire [2:0] nibble[0:3];
  wire [3:0] half  [0:1];

  genvar gi;
  generate
    for (gi = 0; gi < 8; gi = gi + 1) begin : g_pair
      assign pair[gi] = {1'b0, bits[2*gi]} + {1'b0, bits[2*gi+1]};
    end
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_nibble
      assign nibble[gi] = {1'b0, pair[2*gi]} + {1'b0, pair[2*gi+1]};
    end
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_half
      assign half[gi] = {1'b0, nibble[2*gi]} + {1'b0, nibble[2*gi+1]};
    end
  endgenerate

  assign count = {1'b0, half[0]} + {1'b0, half[1]};

endmodule
