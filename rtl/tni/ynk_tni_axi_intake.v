// AXI address intake and burst checks
`include "ynk_defs.vh"

module ynk_tni_axi_intake #(
    parameter DATA_WIDTH   = `YNK_DATA_WIDTH,
    parameter ADDR_WIDTH   = `YNK_ADDR_WIDTH,
    parameter AXI_ID_WIDTH = `YNK_AXI_ID_WIDTH,
    parameter NUM_CTRL     = `YNK_MESH_Y,
    parameter HALF_W       = 256,
    parameter LINE_LSB     = $clog2(HALF_W / 4),
    parameter LINE_IDX_W   = 12 - LINE_LSB
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    input wire [ADDR_WIDTH-1:0] cfg_win_base,
    input wire [ADDR_WIDTH-1:0] cfg_win_limit,
    input wire [  NUM_CTRL-1:0] cfg_ctrl_en,

    // Write address
    input  wire                    s_aw_valid,
    output wire                    s_aw_ready,
    input  wire [AXI_ID_WIDTH-1:0] s_aw_id,
    input  wire [  ADDR_WIDTH-1:0] s_aw_addr,
    input  wire [             7:0] s_aw_len,
    input  wire [             2:0] s_aw_size,
    input  wire [             1:0] s_aw_burst,
    input  wire                    s_aw_lock,
    input  wire [             3:0] s_aw_cache,
    input  wire [             2:0] s_aw_prot,
    input  wire [             3:0] s_aw_qos,
    input  wire [             3:0] s_aw_region,

    // Read address
    input  wire                    s_ar_valid,
    output wire                    s_ar_ready,
    input  wire [AXI_ID_WIDTH-1:0] s_ar_id,
    input  wire [  ADDR_WIDTH-1:0] s_ar_addr,
    input  wire [             7:0] s_ar_len,
    input  wire [             2:0] s_ar_size,
    input  wire [             1:0] s_ar_burst,
    input  wire                    s_ar_lock,
    input  wire [             3:0] s_ar_cache,
    input  wire [             2:0] s_ar_prot,
    input  wire [             3:0] s_ar_qos,
    input  wire [             3:0] s_ar_region,

    // Checked burst
    output wire                    m_burst_valid,
    input  wire                    m_burst_ready,
    output wire                    m_burst_write,
    output wire [AXI_ID_WIDTH-1:0] m_burst_id,
    output wire [  ADDR_WIDTH-1:0] m_burst_addr,
    output wire [             7:0] m_burst_len,
    output wire [             2:0] m_burst_size,
    output wire [             1:0] m_burst_type,
    output wire                    m_burst_lock,
    output wire [             3:0] m_burst_cache,
    output wire [             2:0] m_burst_prot,
    output wire [             3:0] m_burst_qos,
    output wire [             3:0] m_burst_region,
    output wire [             1:0] m_burst_resp,

    // Plan of the packets: the first one, then whole lines
    output wire [           8:0] m_burst_first_beats,
    output wire [           6:0] m_burst_line_beats,
    output wire [  LINE_LSB-1:0] m_burst_restart,
    output wire                  m_burst_wrap_big,
    output wire [LINE_IDX_W-1:0] m_burst_wrap_mask,
    output wire [LINE_IDX_W-1:0] m_burst_next_line,

    output wire idle
);

  localparam CMD_W = AXI_ID_WIDTH + ADDR_WIDTH + 8 + 3 + 2 + 1 + 4 + 3 + 4 + 4;
  localparam BEAT_BYTES = DATA_WIDTH / 8;
  localparam MAX_SIZE = $clog2(BEAT_BYTES);
  localparam CTRL_W = (NUM_CTRL > 1) ? $clog2(NUM_CTRL) : 1;
  localparam PAGE_W = 12;
  localparam CTRL_LSB = $clog2(`YNK_LINE_BYTES);
  localparam SPAN_W = 16;

  // Address queues, two deep so that the readies come straight from flops
  wire             aw_valid;
  wire             aw_queue_ready;
  wire [CMD_W-1:0] aw_cmd;
  wire [      1:0] aw_count;
  wire             ar_valid;
  wire             ar_queue_ready;
  wire [CMD_W-1:0] ar_cmd;
  wire [      1:0] ar_count;

  // Checked burst register
  reg              burst_valid_reg;
  reg              burst_write_reg;
  reg  [CMD_W-1:0] burst_cmd_reg;
  reg  [      1:0] burst_resp_reg;

  wire             burst_free = !burst_valid_reg || m_burst_ready;

  // Arrival order of the queued addresses, oldest in bit 0, 1 for a write
  localparam ORDER_DEPTH = 4;
  localparam ORDER_W = 3;

  reg  [ORDER_DEPTH-1:0] order_reg;
  reg  [    ORDER_W-1:0] order_count_reg;
  reg  [ORDER_DEPTH-1:0] order_next;
  reg  [    ORDER_W-1:0] order_count_next;

  wire                   aw_push = s_aw_valid && s_aw_ready;
  wire                   ar_push = s_ar_valid && s_ar_ready;

  // Take the oldest address, so a read never passes a write accepted before it
  wire                   pick_write = aw_valid && order_reg[0];
  wire                   pick_read = ar_valid && !order_reg[0];
  wire                   take = burst_free && (pick_write || pick_read);
  wire                   aw_pop = take && pick_write;
  wire                   ar_pop = take && pick_read;

  assign s_aw_ready = init_done && aw_queue_ready;
  assign s_ar_ready = init_done && ar_queue_ready;

  // Queue a write ahead of a read accepted in the same cycle
  always @(*) begin
    order_next = take ? {1'b0, order_reg[ORDER_DEPTH-1:1]} : order_reg;
    order_count_next = order_count_reg - {{(ORDER_W - 1) {1'b0}}, take};
    if (aw_push) begin
      order_next[order_count_next[1:0]] = 1'b1;
      order_count_next = order_count_next + 1'b1;
    end
    if (ar_push) begin
      order_next[order_count_next[1:0]] = 1'b0;
      order_count_next = order_count_next + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      order_reg       <= {ORDER_DEPTH{1'b0}};
      order_count_reg <= {ORDER_W{1'b0}};
    end else begin
      order_reg       <= order_next;
      order_count_reg <= order_count_next;
    end
  end

  ynk_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(2)
  ) u_aw_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_aw_valid && init_done),
      .s_ready(aw_queue_ready),
      .s_data({
        s_aw_id,
        s_aw_addr,
        s_aw_len,
        s_aw_size,
        s_aw_burst,
        s_aw_lock,
        s_aw_cache,
        s_aw_prot,
        s_aw_qos,
        s_aw_region
      }),
      .m_valid(aw_valid),
      .m_ready(aw_pop),
      .m_data(aw_cmd),
      .count(aw_count)
  );

  ynk_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(2)
  ) u_ar_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_ar_valid && init_done),
      .s_ready(ar_queue_ready),
      .s_data({
        s_ar_id,
        s_ar_addr,
        s_ar_len,
        s_ar_size,
        s_ar_burst,
        s_ar_lock,
        s_ar_cache,
        s_ar_prot,
        s_ar_qos,
        s_ar_region
      }),
      .m_valid(ar_valid),
      .m_ready(ar_pop),
      .m_data(ar_cmd),
      .count(ar_count)
  );

  // Unpack the picked command
  localparam BURST_LSB = 16;
  localparam SIZE_LSB = 18;
  localparam LEN_LSB = 21;
  localparam ADDR_LSB = 29;

  wire [CMD_W-1:0] cmd = pick_write ? aw_cmd : ar_cmd;
  wire [ADDR_WIDTH-1:0] cmd_addr = cmd[ADDR_LSB+:ADDR_WIDTH];
  wire [7:0] cmd_len = cmd[LEN_LSB+:8];
  wire [2:0] cmd_size = cmd[SIZE_LSB+:3];
  wire [1:0] cmd_burst = cmd[BURST_LSB+:2];

  // Burst legality
  wire [SPAN_W-1:0] low_mask = ~({SPAN_W{1'b1}} << cmd_size);
  wire [SPAN_W-1:0] total_last = ({{(SPAN_W - 8) {1'b0}}, cmd_len} << cmd_size) | low_mask;
  wire [SPAN_W-1:0] page_offset = {{(SPAN_W - PAGE_W) {1'b0}}, cmd_addr[PAGE_W-1:0]};
  wire [SPAN_W-1:0] aligned_offset = page_offset & ~low_mask;
  wire wrap_len_ok = (cmd_len == 8'd1) || (cmd_len == 8'd3) || (cmd_len == 8'd7) ||
      (cmd_len == 8'd15);

  wire size_bad = cmd_size > MAX_SIZE[2:0];
  wire type_bad = cmd_burst == 2'b11;
  wire wrap_bad = (cmd_burst == `YNK_BURST_WRAP) && (!wrap_len_ok || (page_offset != aligned_offset));
  wire fixed_bad = (cmd_burst == `YNK_BURST_FIXED) && (cmd_len > 8'd15);

  // Byte span of the burst inside its 4 KB page. Only INCR needs an adder,
  // because a wrap window is aligned to its own size.
  wire [PAGE_W-1:0] wrap_base = cmd_addr[PAGE_W-1:0] & ~total_last[PAGE_W-1:0];
  reg [PAGE_W-1:0] span_low;
  reg [SPAN_W-1:0] span_high;

  always @(*) begin
    case (cmd_burst)
      `YNK_BURST_FIXED: begin
        span_low  = cmd_addr[PAGE_W-1:0];
        span_high = aligned_offset | low_mask;
      end
      `YNK_BURST_WRAP: begin
        span_low  = wrap_base;
        span_high = {{(SPAN_W - PAGE_W) {1'b0}}, wrap_base} | total_last;
      end
      default: begin
        span_low  = cmd_addr[PAGE_W-1:0];
        span_high = aligned_offset + total_last;
      end
    endcase
  end

  wire page_cross = span_high[SPAN_W-1:PAGE_W] != {(SPAN_W - PAGE_W) {1'b0}};
  wire illegal = size_bad || type_bad || wrap_bad || fixed_bad || page_cross;

  // Partition window, any byte of the burst
  wire [ADDR_WIDTH-1:0] addr_low = {cmd_addr[ADDR_WIDTH-1:PAGE_W], span_low};
  wire [ADDR_WIDTH-1:0] addr_high = {cmd_addr[ADDR_WIDTH-1:PAGE_W], span_high[PAGE_W-1:0]};
  wire outside = (addr_low < cfg_win_base) || (addr_high > cfg_win_limit);

  // Controllers of every 64-byte block touched
  wire [PAGE_W-CTRL_LSB-1:0] block_low = span_low[PAGE_W-1:CTRL_LSB];
  wire [PAGE_W-CTRL_LSB-1:0] block_high = span_high[PAGE_W-1:CTRL_LSB];
  wire [PAGE_W-CTRL_LSB:0] block_count = {1'b0, block_high - block_low} + 1'b1;
  reg [NUM_CTRL-1:0] ctrl_used;
  integer ctrl;

  always @(*) begin
    for (ctrl = 0; ctrl < NUM_CTRL; ctrl = ctrl + 1) begin
      ctrl_used[ctrl] = ({{(PAGE_W - CTRL_LSB + 1 - CTRL_W) {1'b0}},
                         ctrl[CTRL_W-1:0] - block_low[CTRL_W-1:0]} < block_count);
    end
  end

  wire ctrl_off = |(ctrl_used & ~cfg_ctrl_en);

  // First packet in beats, up to the line end or the wrap point
  localparam BEATS_W = 9;
  localparam integer LINE_BYTES = 1 << LINE_LSB;
  localparam [SPAN_W-1:0] LINE_SPAN = LINE_BYTES[SPAN_W-1:0];
  localparam [6:0] LINE_BEATS = LINE_BYTES[6:0];

  wire is_wrap = cmd_burst == `YNK_BURST_WRAP;
  wire is_fixed = cmd_burst == `YNK_BURST_FIXED;
  wire wrap_small = is_wrap && (total_last < LINE_SPAN);
  wire wrap_big = is_wrap && !wrap_small;
  wire [BEATS_W-1:0] total_beats = {1'b0, cmd_len} + 1'b1;
  wire [BEATS_W-1:0] line_beats = {2'b00, LINE_BEATS >> cmd_size};
  wire [BEATS_W-1:0] start_beat = {
    {(BEATS_W - LINE_LSB) {1'b0}}, cmd_addr[LINE_LSB-1:0] >> cmd_size
  };
  wire [BEATS_W-1:0] to_line_beats = line_beats - start_beat;
  wire [BEATS_W-1:0] to_wrap_beats = total_beats - (start_beat & {1'b0, cmd_len});
  reg [BEATS_W-1:0] first_beats;

  always @(*) begin
    first_beats = total_beats;
    if (to_line_beats < first_beats) begin
      first_beats = to_line_beats;
    end
    if (wrap_small && (to_wrap_beats < first_beats)) begin
      first_beats = to_wrap_beats;
    end
    if (is_fixed) begin
      first_beats = {{(BEATS_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Later packets start on a line, or at the wrap base for a wrap inside one line
  wire [LINE_IDX_W-1:0] first_line = cmd_addr[PAGE_W-1:LINE_LSB];
  wire [LINE_IDX_W-1:0] line_after = first_line + 1'b1;
  wire [LINE_IDX_W-1:0] wrap_mask = total_last[PAGE_W-1:LINE_LSB];
  reg  [LINE_IDX_W-1:0] next_line;

  always @(*) begin
    if (wrap_small) begin
      next_line = first_line;
    end else if (wrap_big && ((line_after & wrap_mask) == {LINE_IDX_W{1'b0}})) begin
      next_line = first_line & ~wrap_mask;
    end else begin
      next_line = line_after;
    end
  end

  reg [8:0] plan_first_beats_reg;
  reg [6:0] plan_line_beats_reg;
  reg [LINE_LSB-1:0] plan_restart_reg;
  reg plan_wrap_big_reg;
  reg [LINE_IDX_W-1:0] plan_wrap_mask_reg;
  reg [LINE_IDX_W-1:0] plan_next_line_reg;

  always @(posedge clk) begin
    if (take) begin
      plan_first_beats_reg <= first_beats;
      plan_line_beats_reg  <= line_beats[6:0];
      plan_restart_reg     <= wrap_small ? wrap_base[LINE_LSB-1:0] : {LINE_LSB{1'b0}};
      plan_wrap_big_reg    <= wrap_big;
      plan_wrap_mask_reg   <= wrap_mask;
      plan_next_line_reg   <= next_line;
    end
  end

  assign m_burst_first_beats = plan_first_beats_reg;
  assign m_burst_line_beats = plan_line_beats_reg;
  assign m_burst_restart = plan_restart_reg;
  assign m_burst_wrap_big = plan_wrap_big_reg;
  assign m_burst_wrap_mask = plan_wrap_mask_reg;
  assign m_burst_next_line = plan_next_line_reg;

  // Register the checked burst
  always @(posedge clk) begin
    if (!rst_n) begin
      burst_valid_reg <= 1'b0;
    end else if (burst_free) begin
      burst_valid_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      burst_write_reg <= pick_write;
      burst_cmd_reg   <= cmd;
      if (illegal) begin
        burst_resp_reg <= `YNK_RESP_SLVERR;
      end else if (outside || ctrl_off) begin
        burst_resp_reg <= `YNK_RESP_DECERR;
      end else begin
        burst_resp_reg <= `YNK_RESP_OKAY;
      end
    end
  end

  assign m_burst_valid = burst_valid_reg;
  assign m_burst_write = burst_write_reg;
  assign {m_burst_id, m_burst_addr, m_burst_len, m_burst_size, m_burst_type, m_burst_lock,
          m_burst_cache, m_burst_prot, m_burst_qos, m_burst_region} = burst_cmd_reg;
  assign m_burst_resp = burst_resp_reg;

  assign idle = (aw_count == 2'd0) && (ar_count == 2'd0) && !burst_valid_reg;

endmodule
