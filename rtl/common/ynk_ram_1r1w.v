// One-read one-write RAM
`include "ynk_defs.vh"

module ynk_ram_1r1w #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input wire clk,

    // Write port
    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire [ WIDTH-1:0] wr_data,

    // Read port, data one cycle after rd_en and held until the next read
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam MACRO_WIDTH = 64;
  localparam MACRO_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

`ifdef YNK_RAM_MACRO
  localparam MACRO_BITS = 4096;
  localparam MACRO_DEPTH = 64;
  localparam USE_MACRO = (WIDTH * DEPTH > MACRO_BITS) && (DEPTH == MACRO_DEPTH);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
      // Tile the register-file macro across the width
      wire [MACRO_TILES*MACRO_WIDTH-1:0] wide_wr_data;
      /* verilator lint_off UNUSEDSIGNAL */  // padding bits of the last macro
      wire [MACRO_TILES*MACRO_WIDTH-1:0] wide_rd_data;
      /* verilator lint_on UNUSEDSIGNAL */
      genvar tile;

      if (MACRO_TILES * MACRO_WIDTH == WIDTH) begin : g_exact
        assign wide_wr_data = wr_data;
      end else begin : g_pad
        assign wide_wr_data = {{(MACRO_TILES * MACRO_WIDTH - WIDTH) {1'b0}}, wr_data};
      end
      assign rd_data = wide_rd_data[WIDTH-1:0];

      for (tile = 0; tile < MACRO_TILES; tile = tile + 1) begin : g_tile
        fakeregfile_64x64 u_regfile (
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(wide_rd_data[tile*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (wide_wr_data[tile*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end else begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      // Store write data
      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
      end

      // Read, old data on a same-address write
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
