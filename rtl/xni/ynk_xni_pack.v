// Target NI response packer
`include "ynk_defs.vh"

module ynk_xni_pack #(
    parameter FLIT_WIDTH  = 256,
    parameter DATA_WIDTH  = 256,
    parameter ADDR_WIDTH  = 40,
    parameter XNI_ENTRIES = 64,
    parameter ID_WIDTH    = 6,
    parameter HALF_BYTES  = DATA_WIDTH / 8,
    parameter OFFSET_W    = $clog2(2 * HALF_BYTES)
) (
    input wire clk,
    input wire rst_n,

    input wire [`YNK_COORD_W-1:0] coord_x,
    input wire [`YNK_COORD_W-1:0] coord_y,
    input wire [   `YNK_NR_W-1:0] rsp_route,
    input wire                    send_ok,
    input wire                    stop,
    input wire                    drop,

    // Read data from the AXI R channel
    input wire                  rw_valid,
    input wire [  ID_WIDTH-1:0] rw_index,
    input wire                  rw_half,
    input wire [HALF_BYTES-1:0] rw_lanes,
    input wire [HALF_BYTES-1:0] rw_keep,
    input wire [DATA_WIDTH-1:0] rw_data,

    // Completed entries
    input  wire [XNI_ENTRIES-1:0] done_mask,
    output wire [   ID_WIDTH-1:0] read_index,
    input  wire [   OFFSET_W-1:0] read_offset,
    input  wire [            2:0] read_size,
    input  wire [            7:0] read_len,
    input  wire                   read_write,
    input  wire [            9:0] read_route,
    input  wire [           13:0] read_tag,
    input  wire [            1:0] read_resp,
    input  wire                   read_err,
    input  wire [ ADDR_WIDTH-1:0] read_addr,
    output wire                   free_valid,
    output wire [   ID_WIDTH-1:0] free_index,

    // Retry and grant messages, in one queue
    input  wire        msg_valid,
    output wire        msg_ready,
    input  wire        msg_grant,
    input  wire [ 9:0] msg_route,
    input  wire [13:0] msg_tag,

    output wire                             busy,
    output wire                             send,
    output reg                              m_valid,
    output reg  [`YNK_RF_W(FLIT_WIDTH)-1:0] m_flit,
    output reg  [            `YNK_NQ_W-1:0] m_req
);

  localparam E = XNI_ENTRIES;
  localparam integer LINE_LAST_I = 2 * HALF_BYTES - 1;
  localparam [14:0] LINE_LAST = LINE_LAST_I[14:0];

  // Route word fields, {part, src_y, src_x}
  localparam ROUTE_X_LSB = 0;
  localparam ROUTE_Y_LSB = 3;
  localparam ROUTE_PART_LSB = 6;

  // Tag word fields, {epoch, gen, tag}
  localparam TAG_GEN_LSB = 6;
  localparam TAG_EPOCH_LSB = 10;


  // Entry pick, one cycle ahead of the header
  reg pick_valid_reg;
  reg [ID_WIDTH-1:0] pick_index_reg;
  reg pk_busy_reg;
  reg [ID_WIDTH-1:0] pk_index_reg;
  reg pk_half_reg;
  reg pk_last_half_reg;
  reg pk_zero_reg;
  reg [`YNK_RF_CTRL_W-1:0] pk_ctrl_reg;

  reg [ID_WIDTH-1:0] pick_last_reg;
  wire [ID_WIDTH-1:0] pick_index;
  wire pick_found;
  reg [E-1:0] pick_candidates;
  always @(*) begin
    pick_candidates = done_mask;
    if (pk_busy_reg) pick_candidates[pk_index_reg] = 1'b0;
    if (pick_valid_reg) pick_candidates[pick_index_reg] = 1'b0;
  end

  ynk_rr_pick #(
      .WIDTH(E),
      .INDEX_WIDTH(ID_WIDTH)
  ) u_done_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (pick_candidates),
      .last (pick_last_reg),
      .found(pick_found),
      .index(pick_index)
  );

  // Source choice at a packet boundary, alternating when both wait
  reg  turn_reg;
  wire start_ok = !pk_busy_reg && send_ok && !stop;
  wire src_msg = msg_valid && (turn_reg || !pick_valid_reg);
  wire start = start_ok && (msg_valid || pick_valid_reg);
  wire start_entry = start && !src_msg;
  assign msg_ready = start && src_msg;

  // Halves that the entry's beats touch
  wire [OFFSET_W-1:0] size_bytes = {{(OFFSET_W - 1) {1'b0}}, 1'b1} << read_size;
  wire [OFFSET_W-1:0] aligned = read_offset & ~(size_bytes - 1'b1);
  wire [14:0] span = ({7'd0, read_len} + 15'd1) << read_size;
  wire [14:0] end_byte = {{(15 - OFFSET_W) {1'b0}}, aligned} + span - 15'd1;
  wire first_half = read_offset[OFFSET_W-1];
  wire last_half = (end_byte > LINE_LAST) ? 1'b1 : end_byte[OFFSET_W-1];
  wire entry_rdata = !read_write;

  // Header fields by source
  reg [9:0] hdr_route;
  reg [13:0] hdr_tag;
  reg [3:0] hdr_op;
  reg hdr_tail;
  always @(*) begin
    if (src_msg) begin
      hdr_route = msg_route;
      hdr_tag = msg_tag;
      hdr_op = msg_grant ? `YNK_OP_GRANT : `YNK_OP_RETRY;
      hdr_tail = 1'b1;
    end else begin
      hdr_route = read_route;
      hdr_tag = read_tag;
      hdr_op = read_write ? `YNK_OP_WACK : `YNK_OP_RDATA;
      hdr_tail = read_write;
    end
  end

  // First hop on the M_RSP bundle
  wire [`YNK_PORT_WIDTH-1:0] first_port;
  wire first_port_valid;

  ynk_lbdr u_lbdr (
      .cur_x(coord_x),
      .cur_y(coord_y),
      .dst_x(hdr_route[ROUTE_X_LSB+:3]),
      .dst_y(hdr_route[ROUTE_Y_LSB+:3]),
      .dst_m(1'b0),
      .route(rsp_route),
      .port(first_port),
      .port_valid(first_port_valid)
  );

  // Route fields shared by every flit of the packet
  reg [`YNK_RF_CTRL_W-1:0] hdr_ctrl;
  always @(*) begin
    hdr_ctrl = {`YNK_RF_CTRL_W{1'b0}};
    hdr_ctrl[`YNK_RF_CLS] = `YNK_CLS_M_RSP;
    hdr_ctrl[`YNK_RF_HEAD] = 1'b1;
    hdr_ctrl[`YNK_RF_TAIL] = hdr_tail;
    hdr_ctrl[`YNK_RF_DST_X] = hdr_route[ROUTE_X_LSB+:3];
    hdr_ctrl[`YNK_RF_DST_Y] = hdr_route[ROUTE_Y_LSB+:3];
    hdr_ctrl[`YNK_RF_DST_M] = 1'b0;
    hdr_ctrl[`YNK_RF_SRC_X] = coord_x;
    hdr_ctrl[`YNK_RF_SRC_Y] = coord_y;
    hdr_ctrl[`YNK_RF_PART] = hdr_route[ROUTE_PART_LSB+:4];
    hdr_ctrl[`YNK_RF_LA_PORT] = first_port_valid ? first_port : `YNK_PORT_NONE;
  end

  // Header payload
  reg [FLIT_WIDTH-1:0] hdr_payload;
  always @(*) begin
    hdr_payload = {FLIT_WIDTH{1'b0}};
    hdr_payload[`YNK_HM_OP] = hdr_op;
    hdr_payload[`YNK_HM_TAG] = hdr_tag[TAG_GEN_LSB-1:0];
    hdr_payload[`YNK_HM_GEN] = hdr_tag[TAG_GEN_LSB+:4];
    hdr_payload[`YNK_HM_EPOCH] = hdr_tag[TAG_EPOCH_LSB+:4];
    if (!src_msg) begin
      hdr_payload[`YNK_HM_WRITE] = read_write;
      hdr_payload[`YNK_HM_RESP]  = read_resp;
      hdr_payload[`YNK_HM_SIZE]  = read_size;
      hdr_payload[`YNK_HM_BURST] = `YNK_BURST_INCR;
      hdr_payload[`YNK_HM_LEN]   = read_len;
      hdr_payload[`YNK_HM_ADDR]  = {{(64 - ADDR_WIDTH) {1'b0}}, read_addr};
    end
  end

  // Data flit from the read data RAM, zero for a read that was never issued
  wire [DATA_WIDTH-1:0] ram_data;
  reg  [FLIT_WIDTH-1:0] data_payload;
  always @(*) begin
    data_payload = {FLIT_WIDTH{1'b0}};
    if (!pk_zero_reg) data_payload[DATA_WIDTH-1:0] = ram_data;
  end
  reg [`YNK_RF_CTRL_W-1:0] data_ctrl;
  always @(*) begin
    data_ctrl = pk_ctrl_reg;
    data_ctrl[`YNK_RF_HEAD] = 1'b0;
    data_ctrl[`YNK_RF_TAIL] = pk_half_reg == pk_last_half_reg;
  end

  // Data flits leave on a credit, or are dropped one a cycle after a cut
  wire send_data = pk_busy_reg && send_ok && !drop;
  wire drop_data = pk_busy_reg && drop;
  wire step_data = send_data || drop_data;
  wire data_last = pk_half_reg == pk_last_half_reg;
  wire rd_en = (start_entry && entry_rdata) || (send_data && !data_last);
  wire [ID_WIDTH-1:0] rd_index = start_entry ? pick_index_reg : pk_index_reg;
  wire rd_half = start_entry ? first_half : 1'b1;

  assign read_index = pick_index_reg;
  assign free_valid = (start_entry && !entry_rdata) || (step_data && data_last);
  assign free_index = pk_busy_reg ? pk_index_reg : pick_index_reg;
  assign busy = pk_busy_reg;
  assign send = start || send_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      pick_index_reg <= {ID_WIDTH{1'b0}};
      pick_last_reg <= {ID_WIDTH{1'b1}};
      pk_busy_reg <= 1'b0;
      pk_index_reg <= {ID_WIDTH{1'b0}};
      pk_half_reg <= 1'b0;
      pk_last_half_reg <= 1'b0;
      pk_zero_reg <= 1'b0;
      pk_ctrl_reg <= {`YNK_RF_CTRL_W{1'b0}};
      turn_reg <= 1'b0;
      m_valid <= 1'b0;
    end else begin
      m_valid <= 1'b0;

      // Pick the next completed entry
      if (start_entry) pick_valid_reg <= 1'b0;
      if ((!pick_valid_reg || start_entry) && pick_found) begin
        pick_valid_reg <= 1'b1;
        pick_index_reg <= pick_index;
        pick_last_reg  <= pick_index;
      end

      // Header flit
      if (start) begin
        m_valid  <= 1'b1;
        turn_reg <= !src_msg;
        if (start_entry && entry_rdata) begin
          pk_busy_reg <= 1'b1;
          pk_index_reg <= pick_index_reg;
          pk_half_reg <= first_half;
          pk_last_half_reg <= last_half;
          pk_zero_reg <= read_err;
          pk_ctrl_reg <= hdr_ctrl;
        end
      end

      // Data flits
      if (step_data) begin
        m_valid <= send_data;
        pk_half_reg <= 1'b1;
        if (data_last) pk_busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) m_flit <= {hdr_payload, hdr_ctrl};
    else if (send_data) m_flit <= {data_payload, data_ctrl};
  end

  // Register the router's request bundle beside the flit
  reg [`YNK_NQ_W-1:0] send_req;
  always @(*) begin
    send_req = {`YNK_NQ_W{1'b0}};
    send_req[`YNK_NQ_CLS] = 5'd1 << `YNK_CLS_M_RSP;
    if (start) begin
      send_req[`YNK_NQ_PORT] = 6'd1 << hdr_ctrl[`YNK_RF_LA_PORT];
      send_req[`YNK_NQ_HEAD] = 1'b1;
      send_req[`YNK_NQ_TAIL] = hdr_ctrl[`YNK_RF_TAIL];
    end else begin
      send_req[`YNK_NQ_PORT] = 6'd1 << data_ctrl[`YNK_RF_LA_PORT];
      send_req[`YNK_NQ_TAIL] = data_ctrl[`YNK_RF_TAIL];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_req <= {`YNK_NQ_W{1'b0}};
    end else if (start || send_data) begin
      m_req <= send_req;
    end
  end

  // Merge stage, one R beat per cycle
  reg mg_valid_reg;
  reg [ID_WIDTH-1:0] mg_index_reg;
  reg mg_half_reg;
  reg [HALF_BYTES-1:0] mg_lanes_reg;
  reg [HALF_BYTES-1:0] mg_keep_reg;
  reg [DATA_WIDTH-1:0] mg_data_reg;
  reg mg_bypass_reg;
  reg [DATA_WIDTH-1:0] mg_last_row_reg;
  reg rd_half_reg;

  // A beat read the merge RAM in the same edge as the previous beat's write, so a
  // beat right behind one of its own ID takes the earlier row from the register.
  wire [DATA_WIDTH-1:0] merge_ram_row;
  wire [DATA_WIDTH-1:0] merge_prior = mg_bypass_reg ? mg_last_row_reg : merge_ram_row;
  reg [DATA_WIDTH-1:0] merge_row;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < HALF_BYTES; lane = lane + 1) begin
      if (mg_lanes_reg[lane]) merge_row[lane*8+:8] = mg_data_reg[lane*8+:8];
      else if (mg_keep_reg[lane]) merge_row[lane*8+:8] = merge_prior[lane*8+:8];
      else merge_row[lane*8+:8] = 8'd0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mg_valid_reg  <= 1'b0;
      mg_bypass_reg <= 1'b0;
    end else begin
      mg_valid_reg  <= rw_valid;
      mg_bypass_reg <= rw_valid && mg_valid_reg && (mg_index_reg == rw_index);
    end
  end

  always @(posedge clk) begin
    if (rw_valid) begin
      mg_index_reg <= rw_index;
      mg_half_reg  <= rw_half;
      mg_lanes_reg <= rw_lanes;
      mg_keep_reg  <= rw_keep;
      mg_data_reg  <= rw_data;
    end
    if (mg_valid_reg) mg_last_row_reg <= merge_row;
    if (rd_en) rd_half_reg <= rd_half;
  end

  // Latest half of each entry, read by the merge stage only
  ynk_ram_1r1w #(
      .WIDTH (DATA_WIDTH),
      .DEPTH (XNI_ENTRIES),
      .ADDR_W(ID_WIDTH)
  ) u_ram_merge (
      .clk(clk),
      .wr_en(mg_valid_reg),
      .wr_addr(mg_index_reg),
      .wr_data(merge_row),
      .rd_en(rw_valid),
      .rd_addr(rw_index),
      .rd_data(merge_ram_row)
  );

  // Read data halves, lower and upper, read by the packer
  wire [DATA_WIDTH-1:0] ram_low;
  wire [DATA_WIDTH-1:0] ram_high;

  ynk_ram_1r1w #(
      .WIDTH (DATA_WIDTH),
      .DEPTH (XNI_ENTRIES),
      .ADDR_W(ID_WIDTH)
  ) u_ram_low (
      .clk(clk),
      .wr_en(mg_valid_reg && !mg_half_reg),
      .wr_addr(mg_index_reg),
      .wr_data(merge_row),
      .rd_en(rd_en),
      .rd_addr(rd_index),
      .rd_data(ram_low)
  );

  ynk_ram_1r1w #(
      .WIDTH (DATA_WIDTH),
      .DEPTH (XNI_ENTRIES),
      .ADDR_W(ID_WIDTH)
  ) u_ram_high (
      .clk(clk),
      .wr_en(mg_valid_reg && mg_half_reg),
      .wr_addr(mg_index_reg),
      .wr_data(merge_row),
      .rd_en(rd_en),
      .rd_addr(rd_index),
      .rd_data(ram_high)
  );

  assign ram_data = rd_half_reg ? ram_high : ram_low;

endmodule
