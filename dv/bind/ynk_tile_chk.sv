// NI port framing checker
`include "ynk_defs.vh"

// Totals over every NI port, read by the tests
package ynk_tile_chk_pkg;
  int unsigned short_resets_open = 0;
  int unsigned heads_after_short_reset = 0;
endpackage

module ynk_tile_chk #(
    parameter int FLIT_WIDTH = `YNK_FLIT_WIDTH
) (
    input logic clk,
    input logic rst_n,
    input logic ni_reset,
    input logic valid,
    input logic [`YNK_RF_W(FLIT_WIDTH)-1:0] flit
);

  localparam int NUM_VC = `YNK_NUM_VC;

  // Flits the NI takes
  wire taken = valid && !ni_reset;
  wire [2:0] cls = flit[`YNK_RF_CLS];
  wire head = flit[`YNK_RF_HEAD];
  wire tail = flit[`YNK_RF_TAIL];

  // Track the packet open on each class since the last reset
  logic [NUM_VC-1:0] open_reg;
  logic [NUM_VC-1:0] open_at_reset_reg;
  logic [NUM_VC-1:0] await_reg;
  int reset_length;

  always_ff @(posedge clk) begin
    if (!rst_n || ni_reset) open_reg <= '0;
    else if (taken && cls < NUM_VC) open_reg[cls] <= !tail;
  end

  // Measure each reset and what it cut
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_length <= 0;
      open_at_reset_reg <= '0;
    end else if (ni_reset) begin
      reset_length <= reset_length + 1;
      if (reset_length == 0) open_at_reset_reg <= open_reg;
    end else begin
      reset_length <= 0;
    end
  end

  wire short_end = !ni_reset && reset_length inside {[1 : 3]};

  // Count short resets that cut an open packet, and the first flit of that class after them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      await_reg <= '0;
    end else begin
      if (short_end && open_at_reset_reg != '0) begin
        ynk_tile_chk_pkg::short_resets_open++;
        await_reg <= open_at_reset_reg;
      end else if (ni_reset) begin
        await_reg <= '0;
      end
      if (taken && cls < NUM_VC && await_reg[cls]) begin
        await_reg[cls] <= 1'b0;
        if (head) ynk_tile_chk_pkg::heads_after_short_reset++;
      end
    end
  end

  a_head_first :
  assert property (@(posedge clk) disable iff (!rst_n) taken && !open_reg[cls] |-> head)
  else $error("flit of class %0d reached the NI without its head", cls);

  c_short_reset_open :
  cover property (@(posedge clk) disable iff (!rst_n) short_end && open_at_reset_reg != '0);

endmodule
