// Link channel
module ynk_channel #(
    parameter WIDTH = 1
) (
    /* verilator lint_off UNUSEDSIGNAL */  // a testbench channel model uses the clock
    input  wire             clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [WIDTH-1:0] s_data,
    output wire [WIDTH-1:0] m_data
);

  assign m_data = s_data;

endmodule
