// Configuration tree reduce register
module ynk_cfg_reduce_stage #(
    parameter WIDTH      = 33,
    parameter COUNT      = 8,
    parameter AND_REDUCE = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [COUNT*WIDTH-1:0] s_terms,
    output reg  [      WIDTH-1:0] m_result
);

  // Fold every term into one word
  reg [WIDTH-1:0] fold;
  integer i;
  always @(*) begin
    fold = AND_REDUCE ? {WIDTH{1'b1}} : {WIDTH{1'b0}};
    for (i = 0; i < COUNT; i = i + 1) begin
      fold = AND_REDUCE ? (fold & s_terms[i*WIDTH+:WIDTH]) : (fold | s_terms[i*WIDTH+:WIDTH]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_result <= {WIDTH{1'b0}};
    end else begin
      m_result <= fold;
    end
  end

endmodule
