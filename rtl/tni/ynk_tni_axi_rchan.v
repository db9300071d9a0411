// AXI read data return
`include "ynk_defs.vh"

module ynk_tni_axi_rchan #(
    parameter DATA_WIDTH   = `YNK_DATA_WIDTH,
    parameter AXI_ID_WIDTH = `YNK_AXI_ID_WIDTH,
    parameter ENTRY_W      = 6,
    parameter HALF_W       = 256,
    parameter LINE_LSB     = $clog2(HALF_W / 4)
) (
    input wire clk,
    input wire rst_n,

    // Next entry to return, in AXI order
    input  wire                    s_pick_valid,
    output wire                    s_pick_ready,
    input  wire [     ENTRY_W-1:0] s_pick_entry,
    input  wire [AXI_ID_WIDTH-1:0] s_pick_id,
    input  wire [    LINE_LSB-1:0] s_pick_offset,
    input  wire [             2:0] s_pick_size,
    input  wire [             7:0] s_pick_len,
    input  wire [             1:0] s_pick_resp,
    input  wire                    s_pick_nodata,
    input  wire                    s_pick_last,

    // Entry RAM read
    output wire               rd_req,
    input  wire               rd_grant,
    output wire [ENTRY_W-1:0] rd_entry,
    input  wire [ HALF_W-1:0] bank_low,
    input  wire [ HALF_W-1:0] bank_high,

    // Entry fully returned
    output wire               retire_valid,
    output wire [ENTRY_W-1:0] retire_entry,

    // AXI read data
    output wire                    m_r_valid,
    input  wire                    m_r_ready,
    output wire [AXI_ID_WIDTH-1:0] m_r_id,
    output wire [  DATA_WIDTH-1:0] m_r_data,
    output wire [             1:0] m_r_resp,
    output wire                    m_r_last
);

  localparam BEAT_BYTES = DATA_WIDTH / 8;
  localparam LANE_W = $clog2(BEAT_BYTES);
  localparam R_W = AXI_ID_WIDTH + DATA_WIDTH + 2 + 1;

  // Entry being returned
  reg                     active_reg;
  reg  [     ENTRY_W-1:0] entry_reg;
  reg  [AXI_ID_WIDTH-1:0] id_reg;
  reg  [    LINE_LSB-1:0] offset_reg;
  reg  [             2:0] size_reg;
  reg  [             7:0] left_reg;
  reg  [             1:0] resp_reg;
  reg                     nodata_reg;
  reg                     last_reg;

  // Beat in the RAM read
  reg                     inflight_reg;
  reg  [AXI_ID_WIDTH-1:0] inflight_id_reg;
  reg  [             1:0] inflight_resp_reg;
  reg                     inflight_last_reg;
  reg                     inflight_nodata_reg;
  reg  [    LINE_LSB-1:0] inflight_offset_reg;

  // Output queue, two beats cover the read latency
  wire [             1:0] queue_count;
  wire                    queue_ready;
  wire                    room = queue_ready && ({1'b0, queue_count} + {2'd0, inflight_reg}) < 3'd2;

  assign rd_req   = active_reg && !nodata_reg && room;
  assign rd_entry = entry_reg;

  wire issue = active_reg && room && (nodata_reg || rd_grant);
  wire final_beat = left_reg == 8'd0;

  assign s_pick_ready = !active_reg || (issue && final_beat);
  assign retire_valid = issue && final_beat;
  assign retire_entry = entry_reg;

  wire [LINE_LSB-1:0] size_bytes = {{(LINE_LSB - 1) {1'b0}}, 1'b1} << size_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
    end else if (s_pick_ready) begin
      active_reg <= s_pick_valid;
    end
  end

  always @(posedge clk) begin
    if (s_pick_ready && s_pick_valid) begin
      entry_reg  <= s_pick_entry;
      id_reg     <= s_pick_id;
      offset_reg <= s_pick_offset;
      size_reg   <= s_pick_size;
      left_reg   <= s_pick_len;
      resp_reg   <= s_pick_resp;
      nodata_reg <= s_pick_nodata;
      last_reg   <= s_pick_last;
    end else if (issue) begin
      offset_reg <= (offset_reg & ~(size_bytes - 1'b1)) + size_bytes;
      left_reg   <= left_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= 1'b0;
    end else begin
      inflight_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      inflight_id_reg     <= id_reg;
      inflight_resp_reg   <= resp_reg;
      inflight_last_reg   <= last_reg && final_beat;
      inflight_nodata_reg <= nodata_reg;
      inflight_offset_reg <= offset_reg;
    end
  end

  // Beat lanes from the half that holds them
  wire [HALF_W-1:0] half_data = inflight_offset_reg[LINE_LSB-1] ? bank_high : bank_low;
  wire [LINE_LSB-1:0] slot = {1'b0, inflight_offset_reg[LINE_LSB-2:0]} >> LANE_W;
  wire [DATA_WIDTH-1:0] beat_data = inflight_nodata_reg ? {DATA_WIDTH{1'b0}} :
      half_data[slot*DATA_WIDTH+:DATA_WIDTH];

  wire [R_W-1:0] queue_data;

  ynk_fifo #(
      .WIDTH(R_W),
      .DEPTH(2)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(inflight_reg),
      .s_ready(queue_ready),
      .s_data ({inflight_id_reg, beat_data, inflight_resp_reg, inflight_last_reg}),
      .m_valid(m_r_valid),
      .m_ready(m_r_ready),
      .m_data (queue_data),
      .count  (queue_count)
  );

  assign {m_r_id, m_r_data, m_r_resp, m_r_last} = queue_data;


endmodule
