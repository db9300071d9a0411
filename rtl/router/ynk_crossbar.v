// Router crossbar
module ynk_crossbar #(
    parameter NUM_PORTS = 5,
    parameter WIDTH     = 283
) (
    input  wire [    NUM_PORTS*WIDTH-1:0] in_flit,
    input  wire [NUM_PORTS*NUM_PORTS-1:0] sel,
    output reg  [    NUM_PORTS*WIDTH-1:0] out_flit
);

  // Mux each output, select is one-hot
  always @(*) begin : mux_output
    integer out_port;
    integer in_port;
    out_flit = {NUM_PORTS * WIDTH{1'b0}};
    for (out_port = 0; out_port < NUM_PORTS; out_port = out_port + 1) begin
      for (in_port = 0; in_port < NUM_PORTS; in_port = in_port + 1) begin
        out_flit[out_port*WIDTH+:WIDTH] = out_flit[out_port*WIDTH+:WIDTH] |
            ({WIDTH{sel[out_port*NUM_PORTS+in_port]}} & in_flit[in_port*WIDTH+:WIDTH]);
      end
    end
  end

endmodule
