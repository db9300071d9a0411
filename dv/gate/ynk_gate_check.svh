// Gate-level check scaffolding

// Error and cycle counts
integer errors = 0;
integer unknown_cycles = 0;
integer cycle = 0;
reg checking = 1'b0;

// Count one error and show the first ones
task automatic fail(input string message);
  errors = errors + 1;
  if (errors <= 20) $display("gate: cycle %0d %0s", cycle, message);
endtask

// Show each unknown control bit. A testbench that names its control bits
// defines YNK_GATE_NAMED_CONTROL and its own show_unknown.
`ifndef YNK_GATE_NAMED_CONTROL
task automatic show_unknown();
  for (int bit_index = 0; bit_index < $bits(control); bit_index++)
    if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1)
      $display("gate: cycle %0d control bit %0d is %b", cycle, bit_index, control[bit_index]);
endtask
`endif

// Check every control output in every cycle once reset is released
always @(negedge clk) begin
  #0.5;
  if (checking) begin
    cycle = cycle + 1;
    if (cycle % 100 == 0) $display("gate: cycle %0d", cycle);
    if (^control === 1'bx) begin
      unknown_cycles = unknown_cycles + 1;
      if (unknown_cycles <= 5) show_unknown();
    end
  end
end

// Hold reset, then check the outputs in its last cycle
task automatic hold_reset();
  repeat (RESET_CYCLES) @(posedge clk);
  #0.5;
  if (^control === 1'bx) begin
    fail("a control output is unknown in reset");
    show_unknown();
  end
endtask

// Release reset at a falling edge and start the per-cycle check
task automatic release_reset();
  @(negedge clk);
  rst_n = 1'b1;
  checking = 1'b1;
endtask

// Print the verdict
task automatic finish_test();
  if (unknown_cycles != 0)
    fail($sformatf("%0d cycles with an unknown control output", unknown_cycles));
  if (errors == 0) $display("gate: PASS, %0d cycles with every control output known", cycle);
  else $display("gate: FAIL, %0d errors", errors);
  $finish;
endtask
