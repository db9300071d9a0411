// Target NI write data store and W channel
`include "ynk_defs.vh"

module ynk_xni_wdata #(
    parameter XNI_ENTRIES = 64,
    parameter ID_WIDTH    = 6,
    parameter DATA_WIDTH  = 256,
    parameter HALF_BYTES  = DATA_WIDTH / 8,
    parameter OFFSET_W    = $clog2(2 * HALF_BYTES)
) (
    input wire clk,
    input wire rst_n,

    // Line halves from the request packets
    input wire                  store_valid,
    input wire [  ID_WIDTH-1:0] store_index,
    input wire                  store_half,
    input wire [DATA_WIDTH-1:0] store_data,
    input wire [HALF_BYTES-1:0] store_strb,

    // Bursts in AW order
    input  wire                wq_valid,
    output wire                wq_ready,
    input  wire [ID_WIDTH-1:0] wq_index,
    input  wire [OFFSET_W-1:0] wq_offset,
    input  wire [         2:0] wq_size,
    input  wire [         7:0] wq_len,

    // AXI4 write data
    output reg                     m_axi_wvalid,
    input  wire                    m_axi_wready,
    output reg  [  DATA_WIDTH-1:0] m_axi_wdata,
    output reg  [DATA_WIDTH/8-1:0] m_axi_wstrb,
    output reg                     m_axi_wlast
);

  localparam ROW_WIDTH = DATA_WIDTH + HALF_BYTES;
  localparam WQ_DEPTH = 4;
  localparam WQ_WIDTH = ID_WIDTH + OFFSET_W + 3 + 8;
  localparam LANE_W = OFFSET_W - 1;
  localparam integer HALF_I = HALF_BYTES;
  localparam [OFFSET_W:0] HALF_SPAN = HALF_I[OFFSET_W:0];

  // Burst queue
  wire wq_out_valid;
  wire wq_out_ready;
  wire [WQ_WIDTH-1:0] wq_out;
  wire [$clog2(WQ_DEPTH+1)-1:0] wq_count;

  ynk_fifo #(
      .WIDTH(WQ_WIDTH),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(wq_valid),
      .s_ready(wq_ready),
      .s_data({wq_index, wq_offset, wq_size, wq_len}),
      .m_valid(wq_out_valid),
      .m_ready(wq_out_ready),
      .m_data(wq_out),
      .count(wq_count)
  );

  // Beat engine
  reg eng_active_reg;
  reg [ID_WIDTH-1:0] eng_index_reg;
  reg [OFFSET_W-1:0] eng_addr_reg;
  reg [2:0] eng_size_reg;
  reg [7:0] eng_left_reg;

  // RAM output stage
  reg stage_valid_reg;
  reg stage_half_reg;
  reg stage_last_reg;
  reg [HALF_BYTES-1:0] stage_lanes_reg;

  wire out_free = !m_axi_wvalid || m_axi_wready;
  wire stage_move = stage_valid_reg && out_free;
  wire rd_fire = eng_active_reg && (!stage_valid_reg || stage_move);
  wire eng_last = eng_left_reg == 8'd0;
  assign wq_out_ready = !eng_active_reg || (rd_fire && eng_last);

  wire [OFFSET_W:0] size_bytes = {{OFFSET_W{1'b0}}, 1'b1} << eng_size_reg;
  wire [OFFSET_W-1:0] aligned = eng_addr_reg & ~(size_bytes[OFFSET_W-1:0] - 1'b1);
  wire [HALF_BYTES-1:0] lane_upper = {HALF_BYTES{1'b1}} >> (HALF_SPAN - size_bytes);
  wire [HALF_BYTES-1:0] lanes = (lane_upper << aligned[LANE_W-1:0]) &
      ({HALF_BYTES{1'b1}} << eng_addr_reg[LANE_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_active_reg <= 1'b0;
      eng_index_reg <= {ID_WIDTH{1'b0}};
      eng_addr_reg <= {OFFSET_W{1'b0}};
      eng_size_reg <= 3'd0;
      eng_left_reg <= 8'd0;
      stage_valid_reg <= 1'b0;
      stage_half_reg <= 1'b0;
      stage_last_reg <= 1'b0;
      stage_lanes_reg <= {HALF_BYTES{1'b0}};
    end else begin
      // Step the beat address
      if (rd_fire) begin
        eng_addr_reg <= aligned + size_bytes[OFFSET_W-1:0];
        eng_left_reg <= eng_left_reg - 8'd1;
        if (eng_last) eng_active_reg <= 1'b0;
      end

      // Take the next burst
      if (wq_out_valid && wq_out_ready) begin
        eng_active_reg <= 1'b1;
        {eng_index_reg, eng_addr_reg, eng_size_reg, eng_left_reg} <= wq_out;
      end

      // Track the RAM output
      if (rd_fire) begin
        stage_valid_reg <= 1'b1;
        stage_half_reg  <= eng_addr_reg[OFFSET_W-1];
        stage_last_reg  <= eng_last;
        stage_lanes_reg <= lanes;
      end else if (stage_move) begin
        stage_valid_reg <= 1'b0;
      end
    end
  end

  // Line halves, lower and upper
  wire [ROW_WIDTH-1:0] row_low;
  wire [ROW_WIDTH-1:0] row_high;

  ynk_ram_1r1w #(
      .WIDTH (ROW_WIDTH),
      .DEPTH (XNI_ENTRIES),
      .ADDR_W(ID_WIDTH)
  ) u_ram_low (
      .clk(clk),
      .wr_en(store_valid && !store_half),
      .wr_addr(store_index),
      .wr_data({store_strb, store_data}),
      .rd_en(rd_fire),
      .rd_addr(eng_index_reg),
      .rd_data(row_low)
  );

  ynk_ram_1r1w #(
      .WIDTH (ROW_WIDTH),
      .DEPTH (XNI_ENTRIES),
      .ADDR_W(ID_WIDTH)
  ) u_ram_high (
      .clk(clk),
      .wr_en(store_valid && store_half),
      .wr_addr(store_index),
      .wr_data({store_strb, store_data}),
      .rd_en(rd_fire),
      .rd_addr(eng_index_reg),
      .rd_data(row_high)
  );

  // W channel register, WLAST reset with WVALID
  wire [ROW_WIDTH-1:0] stage_row = stage_half_reg ? row_high : row_low;
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_wvalid <= 1'b0;
      m_axi_wlast  <= 1'b0;
    end else if (stage_move) begin
      m_axi_wvalid <= 1'b1;
      m_axi_wlast  <= stage_last_reg;
    end else if (m_axi_wready) begin
      m_axi_wvalid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (stage_move) begin
      m_axi_wdata <= stage_row[DATA_WIDTH-1:0];
      m_axi_wstrb <= stage_row[DATA_WIDTH+:HALF_BYTES] & stage_lanes_reg;
    end
  end

  wire unused_wq_count = ^wq_count;

endmodule
