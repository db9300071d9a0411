// Target NI request table and AXI issue
`include "ynk_defs.vh"

module ynk_xni_table #(
    parameter ADDR_WIDTH  = 40,
    parameter XNI_ENTRIES = 64,
    parameter ID_WIDTH    = 6,
    parameter DATA_WIDTH  = 256,
    parameter HALF_BYTES  = DATA_WIDTH / 8,
    parameter OFFSET_W    = $clog2(2 * HALF_BYTES)
) (
    input wire clk,
    input wire rst_n,

    // Allocation of a new entry
    input wire                  alloc_valid,
    input wire [  ID_WIDTH-1:0] alloc_index,
    input wire [ADDR_WIDTH-1:0] alloc_addr,
    input wire [           2:0] alloc_size,
    input wire [           7:0] alloc_len,
    input wire                  alloc_write,
    input wire [          14:0] alloc_attr,
    input wire [           9:0] alloc_route,
    input wire [          13:0] alloc_tag,
    input wire                  alloc_complete,
    input wire                  alloc_err,

    // End of the request packet
    input wire                recv_valid,
    input wire [ID_WIDTH-1:0] recv_index,
    input wire                recv_err,

    // Response sent, entry released
    input  wire                free_valid,
    input  wire [ID_WIDTH-1:0] free_index,
    output wire [         3:0] free_part,

    output wire [XNI_ENTRIES-1:0] free_mask,
    output wire [XNI_ENTRIES-1:0] done_mask,
    output wire [XNI_ENTRIES-1:0] busy_mask,

    // Entry fields for the response packer
    input  wire [  ID_WIDTH-1:0] read_index,
    output wire [  OFFSET_W-1:0] read_offset,
    output wire [           2:0] read_size,
    output wire [           7:0] read_len,
    output wire                  read_write,
    output wire [           9:0] read_route,
    output wire [          13:0] read_tag,
    output wire [           1:0] read_resp,
    output wire                  read_err,
    output wire [ADDR_WIDTH-1:0] read_addr,

    // Write data engine
    output wire                wq_valid,
    input  wire                wq_ready,
    output wire [ID_WIDTH-1:0] wq_index,
    output wire [OFFSET_W-1:0] wq_offset,
    output wire [         2:0] wq_size,
    output wire [         7:0] wq_len,

    // Read data into the response RAM
    output wire                  rw_valid,
    output wire [  ID_WIDTH-1:0] rw_index,
    output wire                  rw_half,
    output wire [HALF_BYTES-1:0] rw_lanes,
    output wire [HALF_BYTES-1:0] rw_keep,
    output wire [DATA_WIDTH-1:0] rw_data,

    // AXI4 write address
    output reg                   m_axi_awvalid,
    input  wire                  m_axi_awready,
    output reg  [  ID_WIDTH-1:0] m_axi_awid,
    output reg  [ADDR_WIDTH-1:0] m_axi_awaddr,
    output reg  [           7:0] m_axi_awlen,
    output reg  [           2:0] m_axi_awsize,
    output wire [           1:0] m_axi_awburst,
    output wire                  m_axi_awlock,
    output reg  [           3:0] m_axi_awcache,
    output reg  [           2:0] m_axi_awprot,
    output reg  [           3:0] m_axi_awqos,
    output reg  [           3:0] m_axi_awregion,

    // AXI4 write response
    input  wire                m_axi_bvalid,
    output wire                m_axi_bready,
    input  wire [ID_WIDTH-1:0] m_axi_bid,
    input  wire [         1:0] m_axi_bresp,

    // AXI4 read address
    output reg                   m_axi_arvalid,
    input  wire                  m_axi_arready,
    output reg  [  ID_WIDTH-1:0] m_axi_arid,
    output reg  [ADDR_WIDTH-1:0] m_axi_araddr,
    output reg  [           7:0] m_axi_arlen,
    output reg  [           2:0] m_axi_arsize,
    output wire [           1:0] m_axi_arburst,
    output wire                  m_axi_arlock,
    output reg  [           3:0] m_axi_arcache,
    output reg  [           2:0] m_axi_arprot,
    output reg  [           3:0] m_axi_arqos,
    output reg  [           3:0] m_axi_arregion,

    // AXI4 read data
    input  wire                  m_axi_rvalid,
    output wire                  m_axi_rready,
    input  wire [  ID_WIDTH-1:0] m_axi_rid,
    input  wire [DATA_WIDTH-1:0] m_axi_rdata,
    input  wire [           1:0] m_axi_rresp,
    input  wire                  m_axi_rlast
);

  localparam E = XNI_ENTRIES;
  localparam LINE_WIDTH = ADDR_WIDTH - OFFSET_W;
  localparam LANE_W = OFFSET_W - 1;
  localparam integer HALF_I = HALF_BYTES;
  localparam [OFFSET_W:0] HALF_SPAN = HALF_I[OFFSET_W:0];
  localparam ROUTE_PART_LSB = 6;

  // Entry states
  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_RECV = 3'd1;
  localparam [2:0] ST_WAIT = 3'd2;
  localparam [2:0] ST_ISSUED = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  // Attribute word
  localparam ATTR_CACHE_LSB = 0;
  localparam ATTR_PROT_LSB = 4;
  localparam ATTR_QOS_LSB = 7;
  localparam ATTR_REGION_LSB = 11;

  // Control state. The entry states are a flat vector rather than an array, because synthesis
  // maps a reset array as a memory whose reset is one more write port.
  reg [E*3-1:0] state_reg;
  reg [E-1:0] dep_valid_reg;
  reg [ID_WIDTH-1:0] dep_index_reg[0:E-1];
  reg [E-1:0] tail_reg;
  reg [E-1:0] err_reg;
  reg [E-1:0] rfirst_reg;

  // Request fields, written at allocation
  reg [LINE_WIDTH-1:0] line_reg[0:E-1];
  reg [OFFSET_W-1:0] offset_reg[0:E-1];
  reg [2:0] size_reg[0:E-1];
  reg [7:0] len_reg[0:E-1];
  reg [E-1:0] write_reg;
  reg [14:0] attr_reg[0:E-1];
  reg [9:0] route_reg[0:E-1];
  reg [13:0] tag_reg[0:E-1];

  // Response progress
  reg [1:0] resp_reg[0:E-1];
  reg [OFFSET_W-1:0] raddr_reg[0:E-1];

  // State vectors
  reg [E-1:0] free_vec;
  reg [E-1:0] done_vec;
  reg [E-1:0] ready_vec;
  reg [E-1:0] line_active_vec;
  integer i;
  always @(*) begin
    for (i = 0; i < E; i = i + 1) begin
      free_vec[i] = state_reg[i*3+:3] == ST_FREE;
      done_vec[i] = state_reg[i*3+:3] == ST_DONE;
      ready_vec[i] = (state_reg[i*3+:3] == ST_WAIT) && !dep_valid_reg[i];
      line_active_vec[i] = (state_reg[i*3+:3] == ST_RECV) || (state_reg[i*3+:3] == ST_WAIT) ||
          (state_reg[i*3+:3] == ST_ISSUED);
    end
  end

  assign free_mask = free_vec;
  assign done_mask = done_vec;
  assign busy_mask = ~free_vec;

  // Issue stage
  reg iss_valid_reg;
  reg [ID_WIDTH-1:0] iss_index_reg;
  wire iss_write = write_reg[iss_index_reg];
  wire iss_err = err_reg[iss_index_reg];
  wire ar_free = !m_axi_arvalid || m_axi_arready;
  wire aw_free = !m_axi_awvalid || m_axi_awready;
  wire iss_to_ar = iss_valid_reg && !iss_err && !iss_write && ar_free;
  wire iss_to_aw = iss_valid_reg && !iss_err && iss_write && aw_free && wq_ready;
  wire iss_to_err = iss_valid_reg && iss_err;
  wire iss_drain = iss_to_ar || iss_to_aw || iss_to_err;
  wire iss_take = !iss_valid_reg || iss_drain;

  // Round-robin pick of a ready entry
  reg [ID_WIDTH-1:0] pick_last_reg;
  wire [ID_WIDTH-1:0] pick_index;
  wire pick_found;

  ynk_rr_pick #(
      .WIDTH(E),
      .INDEX_WIDTH(ID_WIDTH)
  ) u_issue_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (ready_vec),
      .last (pick_last_reg),
      .found(pick_found),
      .index(pick_index)
  );

  wire pick_fire = pick_found && iss_take;

  // Read beat placement
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire [OFFSET_W-1:0] r_addr = raddr_reg[m_axi_rid];
  wire [2:0] r_size = size_reg[m_axi_rid];
  wire [OFFSET_W:0] r_size_bytes = {{OFFSET_W{1'b0}}, 1'b1} << r_size;
  wire [OFFSET_W-1:0] r_aligned = r_addr & ~(r_size_bytes[OFFSET_W-1:0] - 1'b1);
  wire [OFFSET_W-1:0] r_next = r_aligned + r_size_bytes[OFFSET_W-1:0];
  wire [HALF_BYTES-1:0] r_lane_upper = {HALF_BYTES{1'b1}} >> (HALF_SPAN - r_size_bytes);
  wire [HALF_BYTES-1:0] r_lanes = (r_lane_upper << r_aligned[LANE_W-1:0]) &
      ({HALF_BYTES{1'b1}} << r_addr[LANE_W-1:0]);
  wire r_first = rfirst_reg[m_axi_rid];
  wire [1:0] r_resp_old = resp_reg[m_axi_rid];
  wire [1:0] r_resp_new = (m_axi_rresp > r_resp_old) ? m_axi_rresp : r_resp_old;
  wire r_last = r_fire && m_axi_rlast;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  // Keep the bytes of earlier beats in the half, below this beat's own lanes
  assign rw_valid = r_fire;
  assign rw_index = m_axi_rid;
  assign rw_half  = r_addr[OFFSET_W-1];
  assign rw_lanes = r_lanes;
  assign rw_keep  = r_first ? {HALF_BYTES{1'b0}} : ~({HALF_BYTES{1'b1}} << r_addr[LANE_W-1:0]);
  assign rw_data  = m_axi_rdata;

  // Completions release same-line successors
  wire [E-1:0] complete_vec = (r_last ? ({{(E - 1) {1'b0}}, 1'b1} << m_axi_rid) : {E{1'b0}}) |
      (b_fire ? ({{(E - 1) {1'b0}}, 1'b1} << m_axi_bid) : {E{1'b0}}) |
      (iss_to_err ? ({{(E - 1) {1'b0}}, 1'b1} << iss_index_reg) : {E{1'b0}});

  // Youngest earlier entry of the same line, at most one matches
  wire [LINE_WIDTH-1:0] alloc_line = alloc_addr[ADDR_WIDTH-1:OFFSET_W];
  reg [E-1:0] line_match;
  integer j;
  always @(*) begin
    for (j = 0; j < E; j = j + 1) begin
      line_match[j] = line_active_vec[j] && tail_reg[j] && !complete_vec[j] &&
          (line_reg[j] == alloc_line);
    end
  end

  wire dep_found;
  wire [ID_WIDTH-1:0] dep_found_index;

  ynk_rr_pick #(
      .WIDTH(E),
      .INDEX_WIDTH(ID_WIDTH)
  ) u_dep_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (line_match),
      .last ({ID_WIDTH{1'b1}}),
      .found(dep_found),
      .index(dep_found_index)
  );

  // Entry control state
  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= {E{ST_FREE}};
      dep_valid_reg <= {E{1'b0}};
      tail_reg <= {E{1'b0}};
      err_reg <= {E{1'b0}};
      rfirst_reg <= {E{1'b0}};
      iss_valid_reg <= 1'b0;
      iss_index_reg <= {ID_WIDTH{1'b0}};
      pick_last_reg <= {ID_WIDTH{1'b1}};
    end else begin
      // Clear dependencies on completed entries
      for (k = 0; k < E; k = k + 1) begin
        if (dep_valid_reg[k] && complete_vec[dep_index_reg[k]]) dep_valid_reg[k] <= 1'b0;
      end

      // New entry
      if (alloc_valid) begin
        state_reg[alloc_index*3+:3] <= alloc_complete ? ST_WAIT : ST_RECV;
        dep_valid_reg[alloc_index] <= dep_found;
        dep_index_reg[alloc_index] <= dep_found_index;
        tail_reg[alloc_index] <= 1'b1;
        err_reg[alloc_index] <= alloc_err;
        if (dep_found) tail_reg[dep_found_index] <= 1'b0;
      end

      // Packet received
      if (recv_valid) begin
        state_reg[recv_index*3+:3] <= ST_WAIT;
        if (recv_err) err_reg[recv_index] <= 1'b1;
      end

      // Issue
      if (iss_drain) iss_valid_reg <= 1'b0;
      if (pick_fire) begin
        state_reg[pick_index*3+:3] <= ST_ISSUED;
        iss_valid_reg <= 1'b1;
        iss_index_reg <= pick_index;
        pick_last_reg <= pick_index;
      end

      // First R beat of a read
      if (iss_to_ar) rfirst_reg[iss_index_reg] <= 1'b1;
      if (r_fire) rfirst_reg[m_axi_rid] <= 1'b0;

      // Completion
      if (iss_to_err) state_reg[iss_index_reg*3+:3] <= ST_DONE;
      if (r_last) state_reg[m_axi_rid*3+:3] <= ST_DONE;
      if (b_fire) state_reg[m_axi_bid*3+:3] <= ST_DONE;
      if (free_valid) state_reg[free_index*3+:3] <= ST_FREE;
    end
  end

  // Request fields
  always @(posedge clk) begin
    if (alloc_valid) begin
      line_reg[alloc_index] <= alloc_line;
      offset_reg[alloc_index] <= alloc_addr[OFFSET_W-1:0];
      size_reg[alloc_index] <= alloc_size;
      len_reg[alloc_index] <= alloc_len;
      write_reg[alloc_index] <= alloc_write;
      attr_reg[alloc_index] <= alloc_attr;
      route_reg[alloc_index] <= alloc_route;
      tag_reg[alloc_index] <= alloc_tag;
    end
  end

  // Response accumulation
  always @(posedge clk) begin
    if (iss_to_ar || iss_to_aw) begin
      resp_reg[iss_index_reg]  <= `YNK_RESP_OKAY;
      raddr_reg[iss_index_reg] <= offset_reg[iss_index_reg];
    end
    if (iss_to_err) resp_reg[iss_index_reg] <= `YNK_RESP_SLVERR;
    if (r_fire) begin
      resp_reg[m_axi_rid]  <= r_resp_new;
      raddr_reg[m_axi_rid] <= r_next;
    end
    if (b_fire) resp_reg[m_axi_bid] <= m_axi_bresp;
  end

  // Address channels
  wire [ADDR_WIDTH-1:0] iss_addr = {line_reg[iss_index_reg], offset_reg[iss_index_reg]};
  wire [14:0] iss_attr = attr_reg[iss_index_reg];
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      m_axi_awvalid <= 1'b0;
    end else begin
      if (m_axi_arready) m_axi_arvalid <= 1'b0;
      if (m_axi_awready) m_axi_awvalid <= 1'b0;
      if (iss_to_ar) m_axi_arvalid <= 1'b1;
      if (iss_to_aw) m_axi_awvalid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (iss_to_ar) begin
      m_axi_arid <= iss_index_reg;
      m_axi_araddr <= iss_addr;
      m_axi_arlen <= len_reg[iss_index_reg];
      m_axi_arsize <= size_reg[iss_index_reg];
      m_axi_arcache <= iss_attr[ATTR_CACHE_LSB+:4];
      m_axi_arprot <= iss_attr[ATTR_PROT_LSB+:3];
      m_axi_arqos <= iss_attr[ATTR_QOS_LSB+:4];
      m_axi_arregion <= iss_attr[ATTR_REGION_LSB+:4];
    end
    if (iss_to_aw) begin
      m_axi_awid <= iss_index_reg;
      m_axi_awaddr <= iss_addr;
      m_axi_awlen <= len_reg[iss_index_reg];
      m_axi_awsize <= size_reg[iss_index_reg];
      m_axi_awcache <= iss_attr[ATTR_CACHE_LSB+:4];
      m_axi_awprot <= iss_attr[ATTR_PROT_LSB+:3];
      m_axi_awqos <= iss_attr[ATTR_QOS_LSB+:4];
      m_axi_awregion <= iss_attr[ATTR_REGION_LSB+:4];
    end
  end

  // Issue exclusive access as normal, accept responses outside reset only
  assign m_axi_arburst = `YNK_BURST_INCR;
  assign m_axi_awburst = `YNK_BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_awlock = 1'b0;
  assign m_axi_rready = rst_n;
  assign m_axi_bready = rst_n;

  // Write data order follows the AW order
  assign wq_valid = iss_to_aw;
  assign wq_index = iss_index_reg;
  assign wq_offset = offset_reg[iss_index_reg];
  assign wq_size = size_reg[iss_index_reg];
  assign wq_len = len_reg[iss_index_reg];

  // Packer view
  assign free_part = route_reg[free_index][ROUTE_PART_LSB+:4];
  assign read_offset = offset_reg[read_index];
  assign read_size = size_reg[read_index];
  assign read_len = len_reg[read_index];
  assign read_write = write_reg[read_index];
  assign read_route = route_reg[read_index];
  assign read_tag = tag_reg[read_index];
  assign read_resp = resp_reg[read_index];
  assign read_err = err_reg[read_index];
  assign read_addr = {line_reg[read_index], offset_reg[read_index]};

endmodule
