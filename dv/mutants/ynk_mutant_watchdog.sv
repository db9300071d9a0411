// Mutant cycle watchdog
module ynk_mutant_watchdog (
    input logic clk
);

  longint cycles = 0;
  longint limit = 0;

  initial void'($value$plusargs("ynk_mutant_cycles=%d", limit));

  // Stop a run that takes far longer than the clean one
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (limit > 0 && cycles == limit) begin
      $display("FAIL mutant watchdog after %0d cycles", cycles);
      $display("0 passed, 1 failed");
      $finish;
    end
  end

  final $display("mutant watchdog: %0d cycles", cycles);

endmodule
