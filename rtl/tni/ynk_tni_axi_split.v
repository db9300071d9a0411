// Burst to line packet splitter
`include "ynk_defs.vh"

module ynk_tni_axi_split #(
    parameter ADDR_WIDTH   = `YNK_ADDR_WIDTH,
    parameter AXI_ID_WIDTH = `YNK_AXI_ID_WIDTH,
    parameter NUM_CTRL     = `YNK_MESH_Y,
    parameter CTRL_W       = `YNK_COORD_W,
    parameter HALF_W       = 256,
    parameter LINE_LSB     = $clog2(HALF_W / 4),
    parameter LINE_IDX_W   = 12 - LINE_LSB
) (
    input wire clk,
    input wire rst_n,

    // Checked burst
    input  wire                    s_burst_valid,
    output wire                    s_burst_ready,
    input  wire                    s_burst_write,
    input  wire [AXI_ID_WIDTH-1:0] s_burst_id,
    input  wire [  ADDR_WIDTH-1:0] s_burst_addr,
    input  wire [             7:0] s_burst_len,
    input  wire [             2:0] s_burst_size,
    input  wire [             1:0] s_burst_type,
    input  wire                    s_burst_lock,
    input  wire [             3:0] s_burst_cache,
    input  wire [             2:0] s_burst_prot,
    input  wire [             3:0] s_burst_qos,
    input  wire [             3:0] s_burst_region,
    input  wire [             1:0] s_burst_resp,
    input  wire [             8:0] s_burst_first_beats,
    input  wire [             6:0] s_burst_line_beats,
    input  wire [    LINE_LSB-1:0] s_burst_restart,
    input  wire                    s_burst_wrap_big,
    input  wire [  LINE_IDX_W-1:0] s_burst_wrap_mask,
    input  wire [  LINE_IDX_W-1:0] s_burst_next_line,

    // One packet, at most one line
    output wire                    m_pkt_valid,
    input  wire                    m_pkt_ready,
    output wire                    m_pkt_write,
    output wire [AXI_ID_WIDTH-1:0] m_pkt_id,
    output wire [  ADDR_WIDTH-1:0] m_pkt_addr,
    output wire [             7:0] m_pkt_len,
    output wire [             2:0] m_pkt_size,
    output wire [             1:0] m_pkt_type,
    output wire                    m_pkt_lock,
    output wire [             3:0] m_pkt_cache,
    output wire [             2:0] m_pkt_prot,
    output wire [             3:0] m_pkt_qos,
    output wire [             3:0] m_pkt_region,
    output wire [             1:0] m_pkt_resp,
    output wire [             1:0] m_pkt_halves,
    output wire [    LINE_LSB-1:0] m_pkt_end,
    output wire [      CTRL_W-1:0] m_pkt_ctrl,
    output wire                    m_pkt_last,

    output wire idle
);

  localparam OFFSET_W = 7;
  localparam CTRL_LSB = $clog2(`YNK_LINE_BYTES);
  localparam COUNT_W = 9;
  localparam HALF_BIT = LINE_LSB - 1;
  localparam integer HALF_BYTES_I = 1 << HALF_BIT;
  localparam [OFFSET_W+6:0] HALF_BYTES = HALF_BYTES_I[OFFSET_W+6:0];
  localparam integer CTRL_MASK_INT = NUM_CTRL - 1;
  localparam [CTRL_W-1:0] CTRL_MASK = CTRL_MASK_INT[CTRL_W-1:0];

  // Position inside the current burst
  reg active_reg;
  reg [LINE_IDX_W-1:0] line_reg;
  reg [COUNT_W-1:0] left_reg;

  // Packet register
  reg pkt_valid_reg;
  reg pkt_write_reg;
  reg [AXI_ID_WIDTH-1:0] pkt_id_reg;
  reg [ADDR_WIDTH-1:0] pkt_addr_reg;
  reg [7:0] pkt_len_reg;
  reg [2:0] pkt_size_reg;
  reg [1:0] pkt_type_reg;
  reg pkt_lock_reg;
  reg [3:0] pkt_cache_reg;
  reg [2:0] pkt_prot_reg;
  reg [3:0] pkt_qos_reg;
  reg [3:0] pkt_region_reg;
  reg [1:0] pkt_resp_reg;
  reg [1:0] pkt_halves_reg;
  reg pkt_last_reg;
  reg [LINE_LSB-1:0] pkt_end_reg;

  wire pkt_free = !pkt_valid_reg || m_pkt_ready;
  wire rejected = s_burst_resp != `YNK_RESP_OKAY;
  wire fixed = s_burst_type == `YNK_BURST_FIXED;
  wire [COUNT_W-1:0] total = {1'b0, s_burst_len} + 1'b1;

  // First packet from the burst address
  wire [LINE_LSB-1:0] size_mask = {LINE_LSB{1'b1}} << s_burst_size;
  wire [OFFSET_W+6:0] first_bytes = {{(OFFSET_W - 2) {1'b0}}, s_burst_first_beats} << s_burst_size;
  wire [  OFFSET_W+6:0] first_end = {{(OFFSET_W + 7 - LINE_LSB) {1'b0}},
      s_burst_addr[LINE_LSB-1:0] & size_mask} + first_bytes - 1'b1;
  wire first_end_high = first_end >= HALF_BYTES;
  wire [            1:0] first_halves = (s_burst_addr[HALF_BIT] != first_end_high) ? 2'b11 :
      (s_burst_addr[HALF_BIT] ? 2'b10 : 2'b01);

  // Later packets: whole lines from the restart offset, the last one shorter
  wire [COUNT_W-1:0] line_beats = {2'b00, s_burst_line_beats};
  wire [    COUNT_W-1:0] later_beats = fixed ? {{(COUNT_W - 1) {1'b0}}, 1'b1} :
      ((left_reg < line_beats) ? left_reg : line_beats);
  wire [COUNT_W-1:0] half_beats = {3'b000, s_burst_line_beats[6:1]};
  wire later_final = left_reg <= line_beats;

  // Offset-wide sums wrap a whole line to the last byte of the line
  wire [LINE_LSB-1:0] final_bytes = left_reg[LINE_LSB-1:0] << s_burst_size;
  wire [LINE_LSB-1:0] final_end = s_burst_restart + final_bytes - 1'b1;
  wire [LINE_LSB-1:0] later_end = later_final ? final_end : {LINE_LSB{1'b1}};
  wire [            1:0] later_halves = fixed ? first_halves :
      (s_burst_restart[HALF_BIT] ? 2'b10 : ((left_reg <= half_beats) ? 2'b01 : 2'b11));
  wire [ADDR_WIDTH-1:0] later_addr = fixed ? s_burst_addr :
      {s_burst_addr[ADDR_WIDTH-1:12], line_reg, s_burst_restart};

  // Next line, back to the wrap base at the end of the wrap window
  wire [LINE_IDX_W-1:0] line_after = line_reg + 1'b1;
  wire [LINE_IDX_W-1:0] later_next_line = (s_burst_wrap_big &&
      ((line_after & s_burst_wrap_mask) == {LINE_IDX_W{1'b0}})) ? (line_reg & ~s_burst_wrap_mask) :
      line_after;

  // This packet
  wire [COUNT_W-1:0] left = active_reg ? left_reg : total;
  wire [COUNT_W-1:0] beats = active_reg ? later_beats : s_burst_first_beats;
  wire last_packet = rejected || (beats == left);
  wire advance = s_burst_valid && pkt_free;

  assign s_burst_ready = advance && last_packet;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
    end else if (advance) begin
      active_reg <= !last_packet;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      line_reg <= active_reg ? later_next_line : s_burst_next_line;
      left_reg <= left - beats;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pkt_valid_reg <= 1'b0;
    end else if (pkt_free) begin
      pkt_valid_reg <= s_burst_valid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      pkt_write_reg  <= s_burst_write;
      pkt_id_reg     <= s_burst_id;
      pkt_addr_reg   <= active_reg ? later_addr : s_burst_addr;
      pkt_len_reg    <= rejected ? s_burst_len : beats[7:0] - 1'b1;
      pkt_size_reg   <= s_burst_size;
      pkt_type_reg   <= s_burst_type;
      pkt_lock_reg   <= s_burst_lock;
      pkt_cache_reg  <= s_burst_cache;
      pkt_prot_reg   <= s_burst_prot;
      pkt_qos_reg    <= s_burst_qos;
      pkt_region_reg <= s_burst_region;
      pkt_resp_reg   <= s_burst_resp;
      pkt_halves_reg <= rejected ? 2'b00 : (active_reg ? later_halves : first_halves);
      pkt_end_reg    <= (active_reg && !fixed) ? later_end : first_end[LINE_LSB-1:0];
      pkt_last_reg   <= last_packet;
    end
  end

  assign m_pkt_valid  = pkt_valid_reg;
  assign m_pkt_write  = pkt_write_reg;
  assign m_pkt_id     = pkt_id_reg;
  assign m_pkt_addr   = pkt_addr_reg;
  assign m_pkt_len    = pkt_len_reg;
  assign m_pkt_size   = pkt_size_reg;
  assign m_pkt_type   = pkt_type_reg;
  assign m_pkt_lock   = pkt_lock_reg;
  assign m_pkt_cache  = pkt_cache_reg;
  assign m_pkt_prot   = pkt_prot_reg;
  assign m_pkt_qos    = pkt_qos_reg;
  assign m_pkt_region = pkt_region_reg;
  assign m_pkt_resp   = pkt_resp_reg;
  assign m_pkt_halves = pkt_halves_reg;
  assign m_pkt_end    = pkt_end_reg;
  assign m_pkt_ctrl   = pkt_addr_reg[CTRL_LSB+:CTRL_W] & CTRL_MASK;
  assign m_pkt_last   = pkt_last_reg;

  assign idle         = !active_reg && !pkt_valid_reg;

endmodule
