// Round robin among the highest-priority requests
module ynk_prio_rr #(
    parameter NUM_REQ = 5,
    parameter KEY_W   = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [      NUM_REQ-1:0] req,
    input  wire [NUM_REQ*KEY_W-1:0] key,
    output wire [      NUM_REQ-1:0] gnt
);

  // Keep requests that no other request outranks
  reg [NUM_REQ-1:0] top;
  always @(*) begin : keep_requests
    integer mine;
    integer other;
    for (mine = 0; mine < NUM_REQ; mine = mine + 1) begin
      top[mine] = req[mine];
      for (other = 0; other < NUM_REQ; other = other + 1) begin
        if (req[other] && (key[other*KEY_W+:KEY_W] > key[mine*KEY_W+:KEY_W])) begin
          top[mine] = 1'b0;
        end
      end
    end
  end

  ynk_rr_arb #(
      .NUM_REQ(NUM_REQ)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (top),
      .advance(1'b1),
      .gnt    (gnt)
  );

endmodule
