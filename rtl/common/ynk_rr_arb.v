// Round-robin arbiter
module ynk_rr_arb #(
    parameter NUM_REQ = 4
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [NUM_REQ-1:0] req,
    input  wire               advance,
    output wire [NUM_REQ-1:0] gnt
);

  // Serve requests above the last winner first
  reg  [NUM_REQ-1:0] mask_reg;
  wire [NUM_REQ-1:0] mask_next;
  wire [NUM_REQ-1:0] req_masked = req & mask_reg;
  wire [NUM_REQ-1:0] gnt_masked = req_masked & (~req_masked + 1'b1);
  wire [NUM_REQ-1:0] gnt_plain = req & (~req + 1'b1);

  assign gnt = (|req_masked) ? gnt_masked : gnt_plain;

  // Move the boundary just past the winner
  assign mask_next = ~((gnt << 1) - 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {NUM_REQ{1'b1}};
    end else if (advance && (|gnt)) begin
      mask_reg <= mask_next;
    end
  end

endmodule
