// Write data assembly into the entry RAM
`include "ynk_defs.vh"

module ynk_tni_axi_wdata #(
    parameter DATA_WIDTH = `YNK_DATA_WIDTH,
    parameter ENTRY_W    = 6,
    parameter HALF_W     = 256,
    parameter BANK_W     = 288,
    parameter STRB_WIDTH = DATA_WIDTH / 8,
    parameter LINE_LSB   = $clog2(HALF_W / 4)
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    // Packet whose beats come next
    input  wire                s_item_valid,
    output wire                s_item_ready,
    input  wire [ ENTRY_W-1:0] s_item_entry,
    input  wire [LINE_LSB-1:0] s_item_offset,
    input  wire [         2:0] s_item_size,
    input  wire [         7:0] s_item_len,
    input  wire                s_item_discard,

    // AXI write data
    input  wire                  s_w_valid,
    output wire                  s_w_ready,
    input  wire [DATA_WIDTH-1:0] s_w_data,
    input  wire [STRB_WIDTH-1:0] s_w_strb,

    // Entry RAM write, both halves
    input  wire               wport_busy,
    output wire               ram_wr_en,
    output wire [ENTRY_W-1:0] ram_wr_entry,
    output wire [ BANK_W-1:0] ram_wr_low,
    output wire [ BANK_W-1:0] ram_wr_high,

    // Packet data complete
    output wire               done_valid,
    output wire [ENTRY_W-1:0] done_entry,
    output wire               done_discard,

    output wire idle
);

  localparam HALF_BYTES = HALF_W / 8;
  localparam LINE_BYTES = 2 * HALF_BYTES;
  localparam BEAT_BYTES = DATA_WIDTH / 8;
  localparam LANE_W = $clog2(BEAT_BYTES);
  localparam ITEM_W = ENTRY_W + LINE_LSB + 3 + 8 + 1;
  localparam integer BEAT_BYTES_I = BEAT_BYTES;
  localparam [LINE_LSB:0] BEAT_SPAN = BEAT_BYTES_I[LINE_LSB:0];

  // Item queue
  wire                item_valid;
  wire [         2:0] item_count;
  wire [  ITEM_W-1:0] item_data;
  wire                item_pop;
  wire [ ENTRY_W-1:0] item_entry;
  wire [LINE_LSB-1:0] item_offset;
  wire [         2:0] item_size;
  wire [         7:0] item_len;
  wire                item_discard;

  ynk_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(4)
  ) u_items (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_item_valid),
      .s_ready(s_item_ready),
      .s_data ({s_item_entry, s_item_offset, s_item_size, s_item_len, s_item_discard}),
      .m_valid(item_valid),
      .m_ready(item_pop),
      .m_data (item_data),
      .count  (item_count)
  );

  assign {item_entry, item_offset, item_size, item_len, item_discard} = item_data;

  // Beat position inside the packet
  reg [7:0] beat_reg;
  reg [LINE_LSB-1:0] offset_reg;
  reg [LINE_BYTES*8-1:0] line_data_reg;
  reg [LINE_BYTES-1:0] line_strb_reg;

  wire [LINE_LSB-1:0] offset = (beat_reg == 8'd0) ? item_offset : offset_reg;
  wire last_beat = beat_reg == item_len;
  wire write_line = last_beat && !item_discard;

  assign s_w_ready = init_done && item_valid && !(write_line && wport_busy);

  wire beat_take = s_w_valid && s_w_ready;

  assign item_pop = beat_take && last_beat;

  // Byte lanes that the beat covers
  wire [LINE_LSB:0] size_bytes = {{LINE_LSB{1'b0}}, 1'b1} << item_size;
  wire [LINE_LSB-1:0] aligned = offset & ~(size_bytes[LINE_LSB-1:0] - 1'b1);
  wire [LINE_LSB-1:0] beat_slot = offset >> LANE_W;
  wire [LINE_LSB-1:0] lane_start = offset & (BEAT_SPAN[LINE_LSB-1:0] - 1'b1);
  wire [LINE_LSB:0] lane_end = {1'b0, aligned & (BEAT_SPAN[LINE_LSB-1:0] - 1'b1)} + size_bytes;
  reg [LINE_BYTES*8-1:0] merged_data;
  reg [LINE_BYTES-1:0] merged_strb;
  integer byte_index;
  integer lane;

  // Merge the beat into the line
  always @(*) begin
    merged_data = line_data_reg;
    merged_strb = line_strb_reg;
    for (byte_index = 0; byte_index < LINE_BYTES; byte_index = byte_index + 1) begin
      lane = byte_index % BEAT_BYTES;
      if ((byte_index / BEAT_BYTES == {{(32 - LINE_LSB) {1'b0}}, beat_slot}) &&
          (lane >= {{(32 - LINE_LSB) {1'b0}}, lane_start}) &&
          (lane < {{(31 - LINE_LSB) {1'b0}}, lane_end}) &&
          s_w_strb[lane]) begin
        merged_strb[byte_index] = 1'b1;
        merged_data[byte_index*8+:8] = s_w_data[lane*8+:8];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg      <= 8'd0;
      line_strb_reg <= {LINE_BYTES{1'b0}};
      line_data_reg <= {(LINE_BYTES * 8) {1'b0}};
    end else if (beat_take) begin
      beat_reg <= last_beat ? 8'd0 : beat_reg + 1'b1;
      if (last_beat) begin
        line_strb_reg <= {LINE_BYTES{1'b0}};
        line_data_reg <= {(LINE_BYTES * 8) {1'b0}};
      end else begin
        line_strb_reg <= merged_strb;
        line_data_reg <= merged_data;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_take) begin
      offset_reg <= aligned + size_bytes[LINE_LSB-1:0];
    end
  end

  assign ram_wr_en = beat_take && write_line;
  assign ram_wr_entry = item_entry;
  assign ram_wr_low = {merged_strb[0+:HALF_BYTES], merged_data[0+:HALF_W]};
  assign ram_wr_high = {merged_strb[HALF_BYTES+:HALF_BYTES], merged_data[HALF_W+:HALF_W]};

  assign done_valid = item_pop;
  assign done_entry = item_entry;
  assign done_discard = item_discard;

  assign idle = item_count == 3'd0;

endmodule
