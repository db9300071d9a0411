// Round-robin pick, log depth
module ynk_rr_pick #(
    parameter WIDTH       = 64,
    parameter INDEX_WIDTH = 6
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [      WIDTH-1:0] req,
    input  wire [INDEX_WIDTH-1:0] last,
    output wire                   found,
    output wire [INDEX_WIDTH-1:0] index
);

  localparam LEAVES = 1 << INDEX_WIDTH;

  // Positions after the last winner, a cycle late, which only bends the rotation
  reg [WIDTH-1:0] after_last_reg;
  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      after_last_reg <= {WIDTH{1'b0}};
    end else begin
      for (i = 0; i < WIDTH; i = i + 1) begin
        after_last_reg[i] <= i[INDEX_WIDTH-1:0] > last;
      end
    end
  end
  wire [WIDTH-1:0] above = req & after_last_reg;

  // Lowest set bit of both vectors, as a binary tree over a heap of nodes
  reg [2*LEAVES-1:0] above_valid;
  reg [2*LEAVES-1:0] any_valid;
  reg [INDEX_WIDTH-1:0] above_index[1:2*LEAVES-1];
  reg [INDEX_WIDTH-1:0] any_index[1:2*LEAVES-1];
  integer node;
  integer leaf;
  always @(*) begin
    above_valid = {(2 * LEAVES) {1'b0}};
    any_valid   = {(2 * LEAVES) {1'b0}};
    for (node = LEAVES; node < 2 * LEAVES; node = node + 1) begin
      if (node - LEAVES < WIDTH) begin
        above_valid[node] = above[node-LEAVES];
        any_valid[node]   = req[node-LEAVES];
      end
      leaf = node - LEAVES;
      above_index[node] = leaf[INDEX_WIDTH-1:0];
      any_index[node] = leaf[INDEX_WIDTH-1:0];
    end
    for (node = LEAVES - 1; node >= 1; node = node - 1) begin
      above_valid[node] = above_valid[2*node] || above_valid[2*node+1];
      above_index[node] = above_valid[2*node] ? above_index[2*node] : above_index[2*node+1];
      any_valid[node]   = any_valid[2*node] || any_valid[2*node+1];
      any_index[node]   = any_valid[2*node] ? any_index[2*node] : any_index[2*node+1];
    end
  end

  assign found = any_valid[1];
  assign index = above_valid[1] ? above_index[1] : any_index[1];

  wire unused_roots = above_valid[0] ^ any_valid[0] ^ (^leaf);

endmodule
