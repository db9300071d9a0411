// Fault log
`include "ynk_defs.vh"

module ynk_cfg_log #(
    parameter ENTRY_WIDTH = 59
) (
    input wire clk,
    input wire rst_n,

    input wire                   push,
    input wire [ENTRY_WIDTH-1:0] push_entry,
    input wire                   pop,

    output wire [ENTRY_WIDTH-1:0] head,
    output wire                   not_empty,
    output wire [            5:0] count,
    output reg  [           31:0] overflow,
    output wire                   overflow_pulse
);

  localparam DEPTH = `YNK_LOG_DEPTH;
  localparam PTR_WIDTH = 5;

  reg [ENTRY_WIDTH-1:0] entry_reg[0:DEPTH-1];
  reg [PTR_WIDTH-1:0] rd_ptr_reg;
  reg [PTR_WIDTH-1:0] wr_ptr_reg;
  reg [PTR_WIDTH:0] count_reg;

  wire full = count_reg == DEPTH;
  wire do_pop = pop && (count_reg != 0);
  wire do_push = push && (!full || do_pop);

  // Store entries, data only so no reset needed
  always @(posedge clk) begin
    if (do_push) entry_reg[wr_ptr_reg] <= push_entry;
  end

  // Pointers and counts
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= {PTR_WIDTH{1'b0}};
      wr_ptr_reg <= {PTR_WIDTH{1'b0}};
      count_reg  <= {(PTR_WIDTH + 1) {1'b0}};
      overflow   <= 32'd0;
    end else begin
      if (do_push) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      if (do_pop) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      count_reg <= count_reg + {{PTR_WIDTH{1'b0}}, do_push} - {{PTR_WIDTH{1'b0}}, do_pop};
      if (push && !do_push && overflow != 32'hffffffff) overflow <= overflow + 32'd1;
    end
  end

  assign head = entry_reg[rd_ptr_reg];
  assign not_empty = count_reg != 0;
  assign count = count_reg;
  assign overflow_pulse = push && !do_push;

endmodule
