// Router output packet checker
`include "ynk_defs.vh"

module ynk_formal_router_chk #(
    parameter int FLIT_WIDTH = `YNK_FLIT_WIDTH,
    parameter int NUM_PORTS  = 5
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [                      NUM_PORTS-1:0] st_valid,
    input logic [NUM_PORTS*`YNK_RF_W(FLIT_WIDTH)-1:0] xbar_flit
);

  localparam int RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam int NUM_VC = `YNK_NUM_VC;

  // Open packet per output VC, followed on the flits in ST
  logic [NUM_VC-1:0] open_reg[NUM_PORTS];

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    wire [RF_W-1:0] flit = xbar_flit[o*RF_W+:RF_W];
    wire [`YNK_CLS_WIDTH-1:0] cls = flit[`YNK_RF_CLS];

    always_ff @(posedge clk) begin
      if (!rst_n) open_reg[o] <= '0;
      else if (st_valid[o] && (int'(cls) < NUM_VC)) open_reg[o][cls] <= !flit[`YNK_RF_TAIL];
    end

    // One packet at a time in each output VC, never interleaved
    a_head_when_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        st_valid[o] |-> (int'(cls) < NUM_VC) && (flit[`YNK_RF_HEAD] == !open_reg[o][cls]))
    else $error("output %0d VC %0d interleaves packets", o, cls);
  end

endmodule
