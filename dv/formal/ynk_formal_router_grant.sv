// Granted head departure check
`include "ynk_defs.vh"

module ynk_formal_router_grant #(
    parameter int FLIT_WIDTH = 4,
    parameter int NUM_PORTS  = 5
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [            NUM_PORTS*NUM_PORTS-1:0] out_gnt,
    input logic [                      NUM_PORTS-1:0] req_head,
    input logic [                      NUM_PORTS-1:0] st_valid,
    input logic [NUM_PORTS*`YNK_RF_W(FLIT_WIDTH)-1:0] xbar_flit
);

  localparam int RF_W = `YNK_RF_W(FLIT_WIDTH);

  // Record the head grants of the last cycle
  logic [NUM_PORTS-1:0] head_granted_reg;
  integer out;
  integer in;
  always @(posedge clk) begin
    for (out = 0; out < NUM_PORTS; out = out + 1) begin
      head_granted_reg[out] <= 1'b0;
      for (in = 0; in < NUM_PORTS; in = in + 1) begin
        if (rst_n && out_gnt[out*NUM_PORTS+in] && req_head[in]) begin
          head_granted_reg[out] <= 1'b1;
        end
      end
    end
  end

  // A granted head is in ST one cycle later
  always @(posedge clk) begin
    for (out = 0; out < NUM_PORTS; out = out + 1) begin
      if (rst_n && head_granted_reg[out]) begin
        assert (st_valid[out] && xbar_flit[out*RF_W+`YNK_RF_HEAD]);
      end
    end
  end

endmodule
