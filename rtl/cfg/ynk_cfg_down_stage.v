// Configuration tree fan-out register
`include "ynk_defs.vh"

module ynk_cfg_down_stage (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [`YNK_CT_W-1:0] s_word,
    output reg  [`YNK_CT_W-1:0] m_word
);

  always @(posedge clk) begin
    if (!rst_n) begin
      m_word <= {`YNK_CT_W{1'b0}};
    end else begin
      m_word <= s_word;
    end
  end

endmodule
