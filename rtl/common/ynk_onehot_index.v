// One-hot to index encoder
module ynk_onehot_index #(
    parameter WIDTH       = 64,
    parameter INDEX_WIDTH = 6
) (
    /* verilator lint_off UNUSEDSIGNAL */  // bit 0 encodes as index 0
    input  wire [      WIDTH-1:0] onehot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [INDEX_WIDTH-1:0] index
);

  // OR together the positions that have each index bit set
  genvar bit_pos;
  genvar slot;
  generate
    for (bit_pos = 0; bit_pos < INDEX_WIDTH; bit_pos = bit_pos + 1) begin : g_bit
      wire [WIDTH-1:0] select;

      for (slot = 0; slot < WIDTH; slot = slot + 1) begin : g_slot
        assign select[slot] = ((slot >> bit_pos) & 1) == 1;
      end

      assign index[bit_pos] = |(onehot & select);
    end
  endgenerate

endmodule
