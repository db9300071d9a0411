// Target network interface
`include "ynk_defs.vh"

module ynk_target_ni #(
    parameter FLIT_WIDTH  = `YNK_FLIT_WIDTH,
    parameter DATA_WIDTH  = `YNK_DATA_WIDTH,
    parameter ADDR_WIDTH  = `YNK_ADDR_WIDTH,
    parameter XNI_ENTRIES = `YNK_XNI_ENTRIES,
    parameter VC_DEPTH    = `YNK_VC_DEPTH,
    parameter MESH_X      = `YNK_MESH_X,
    parameter MESH_Y      = `YNK_MESH_Y,
    parameter CTRL_INDEX  = 0
) (
    input wire clk,
    input wire rst_n,
    input wire ctrl_rst_n,

    // Position and configuration
    input wire [`YNK_COORD_W-1:0] coord_x,
    input wire [`YNK_COORD_W-1:0] coord_y,
    input wire                    init_done,
    input wire [   `YNK_RX_W-1:0] cfg_route,
    input wire [       16*16-1:0] cfg_quota,
    input wire [            15:0] cfg_grant_timeout,
    input wire [ `YNK_NUM_VC-1:0] cfg_stop,
    input wire                    drain_exclude,

    // Injection into the router M port
    output wire                             m_rtr_valid,
    output wire [`YNK_RF_W(FLIT_WIDTH)-1:0] m_rtr_flit,
    output wire [            `YNK_NQ_W-1:0] m_rtr_req,
    input  wire [          `YNK_NUM_VC-1:0] s_rtr_credit,

    // Ejection from the router M port
    input  wire                             s_rtr_valid,
    input  wire [`YNK_RF_W(FLIT_WIDTH)-1:0] s_rtr_flit,
    output reg  [          `YNK_NUM_VC-1:0] m_rtr_credit,
    output wire                             ni_reset,
    input  wire                             rtr_rx_empty,

    // AXI4 write address
    output wire                           m_axi_awvalid,
    input  wire                           m_axi_awready,
    output wire [$clog2(XNI_ENTRIES)-1:0] m_axi_awid,
    output wire [         ADDR_WIDTH-1:0] m_axi_awaddr,
    output wire [                    7:0] m_axi_awlen,
    output wire [                    2:0] m_axi_awsize,
    output wire [                    1:0] m_axi_awburst,
    output wire                           m_axi_awlock,
    output wire [                    3:0] m_axi_awcache,
    output wire [                    2:0] m_axi_awprot,
    output wire [                    3:0] m_axi_awqos,
    output wire [                    3:0] m_axi_awregion,

    // AXI4 write data
    output wire                    m_axi_wvalid,
    input  wire                    m_axi_wready,
    output wire [  DATA_WIDTH-1:0] m_axi_wdata,
    output wire [DATA_WIDTH/8-1:0] m_axi_wstrb,
    output wire                    m_axi_wlast,

    // AXI4 write response
    input  wire                           m_axi_bvalid,
    output wire                           m_axi_bready,
    input  wire [$clog2(XNI_ENTRIES)-1:0] m_axi_bid,
    input  wire [                    1:0] m_axi_bresp,

    // AXI4 read address
    output wire                           m_axi_arvalid,
    input  wire                           m_axi_arready,
    output wire [$clog2(XNI_ENTRIES)-1:0] m_axi_arid,
    output wire [         ADDR_WIDTH-1:0] m_axi_araddr,
    output wire [                    7:0] m_axi_arlen,
    output wire [                    2:0] m_axi_arsize,
    output wire [                    1:0] m_axi_arburst,
    output wire                           m_axi_arlock,
    output wire [                    3:0] m_axi_arcache,
    output wire [                    2:0] m_axi_arprot,
    output wire [                    3:0] m_axi_arqos,
    output wire [                    3:0] m_axi_arregion,

    // AXI4 read data
    input  wire                           m_axi_rvalid,
    output wire                           m_axi_rready,
    input  wire [$clog2(XNI_ENTRIES)-1:0] m_axi_rid,
    input  wire [         DATA_WIDTH-1:0] m_axi_rdata,
    input  wire [                    1:0] m_axi_rresp,
    input  wire                           m_axi_rlast,

    // Drain and events
    output wire [    `YNK_NUM_VC-1:0] idle,
    output reg                        evt_valid,
    output reg  [`YNK_EVT_CODE_W-1:0] evt_code,
    output reg  [`YNK_EVT_DATA_W-1:0] evt_data,
    output reg                        evt_lost
);

  localparam RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam PL = `YNK_RF_CTRL_W;
  localparam ID_WIDTH = $clog2(XNI_ENTRIES);
  localparam E = XNI_ENTRIES;
  localparam NUM_PARTS = 16;
  localparam COUNT_WIDTH = 7;
  localparam SUM_WIDTH = 11;
  localparam VC = `YNK_NUM_VC;
  localparam CREDIT_WIDTH = $clog2(VC_DEPTH + 1);
  localparam integer VC_DEPTH_I = VC_DEPTH;
  localparam [CREDIT_WIDTH-1:0] CREDIT_FULL = VC_DEPTH_I[CREDIT_WIDTH-1:0];
  localparam integer ENTRIES_I = XNI_ENTRIES;
  localparam [SUM_WIDTH-1:0] ENTRIES_SUM = ENTRIES_I[SUM_WIDTH-1:0];
  localparam RETRY_DEPTH = 4;

  // A data flit carries one half line of DATA_WIDTH bits
  localparam HALF_BYTES = DATA_WIDTH / 8;
  localparam LINE_BYTES = 2 * HALF_BYTES;
  localparam OFFSET_W = $clog2(LINE_BYTES);

  // Response route {part, src_y, src_x} and tag {epoch, gen, tag}
  localparam ROUTE_WIDTH = 10;
  localparam TAG_WIDTH = 14;
  localparam MSG_WIDTH = ROUTE_WIDTH + TAG_WIDTH + 1;
  localparam integer CTRL_I = CTRL_INDEX;
  localparam [`YNK_PORT_WIDTH-1:0] PORT_M = `YNK_PORT_M;
  localparam [`YNK_CLS_WIDTH-1:0] CLASS_M_REQ = `YNK_CLS_M_REQ;
  localparam integer MESH_X_I = MESH_X;
  localparam [`YNK_TILE_W-1:0] MESH_X_TILE = MESH_X_I[`YNK_TILE_W-1:0];

  // Tile number {y, x} of a position
  function [`YNK_TILE_W-1:0] tile_number;
    input [`YNK_COORD_W-1:0] x;
    input [`YNK_COORD_W-1:0] y;
    begin
      tile_number = y * MESH_X_TILE + {{(`YNK_TILE_W - `YNK_COORD_W) {1'b0}}, x};
    end
  endfunction

  // Intake states
  localparam [1:0] IN_IDLE = 2'd0;
  localparam [1:0] IN_HDR = 2'd1;
  localparam [1:0] IN_BODY = 2'd2;

  // Block reset with the controller reset
  wire rst_int_n = rst_n && ctrl_rst_n;
  assign ni_reset = !rst_int_n;

  // Eject buffer for M_REQ, other classes are dropped with their credit
  wire [`YNK_CLS_WIDTH-1:0] rx_cls = s_rtr_flit[`YNK_RF_CLS];
  wire rx_mreq = s_rtr_valid && rst_int_n && (rx_cls == `YNK_CLS_M_REQ);
  wire rx_other = s_rtr_valid && rst_int_n && (rx_cls != `YNK_CLS_M_REQ);
  wire ej_valid;
  wire ej_pop;
  wire [RF_W-1:0] ej_flit;
  wire ej_space;
  wire [$clog2(VC_DEPTH+1)-1:0] ej_count;

  // Flush the buffer on drain exclude. The router reloads its credits toward this port to
  // full there, so a flit left in the buffer would let a later one overflow it.
  wire eject_rst_n = rst_int_n && !drain_exclude;

  ynk_fifo #(
      .WIDTH(RF_W),
      .DEPTH(VC_DEPTH)
  ) u_eject (
      .clk(clk),
      .rst_n(eject_rst_n),
      .s_valid(rx_mreq),
      .s_ready(ej_space),
      .s_data(s_rtr_flit),
      .m_valid(ej_valid),
      .m_ready(ej_pop),
      .m_data(ej_flit),
      .count(ej_count)
  );

  localparam [VC-1:0] MREQ_CREDIT = 1 << `YNK_CLS_M_REQ;
  reg [VC-1:0] other_credit;
  always @(*) begin
    other_credit = {VC{1'b0}};
    if (rx_other) other_credit[rx_cls] = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_int_n) begin
      m_rtr_credit <= {VC{1'b0}};
    end else begin
      m_rtr_credit <= drain_exclude ? {VC{1'b0}} :
          (other_credit | (ej_pop ? MREQ_CREDIT : {VC{1'b0}}));
    end
  end

  // Injection credits, loaded once the router input is empty. The router ignores this
  // input and its credits while drain exclude is set, so the count is dropped there and
  // loaded again after the exclusion, as after a reset.
  reg credit_live_reg;
  reg [CREDIT_WIDTH-1:0] credit_count_reg;
  wire flit_sent;
  wire credit_back = s_rtr_credit[`YNK_CLS_M_RSP];
  always @(posedge clk) begin
    if (!rst_int_n || drain_exclude) begin
      credit_live_reg  <= 1'b0;
      credit_count_reg <= {CREDIT_WIDTH{1'b0}};
    end else if (!credit_live_reg) begin
      if (rtr_rx_empty) begin
        credit_live_reg  <= 1'b1;
        credit_count_reg <= CREDIT_FULL;
      end
    end else begin
      credit_count_reg <= credit_count_reg + {{(CREDIT_WIDTH - 1) {1'b0}}, credit_back} -
          {{(CREDIT_WIDTH - 1) {1'b0}}, flit_sent};
    end
  end
  wire send_ok = credit_live_reg && init_done && !drain_exclude &&
      (credit_count_reg != {CREDIT_WIDTH{1'b0}});

  // Drop the rest of a response packet that an exclusion cut, even past its end, because
  // the router has closed that packet with an error tail
  wire pack_busy;
  reg rsp_cut_reg;
  wire rsp_drop = drain_exclude || rsp_cut_reg;
  always @(posedge clk) begin
    if (!rst_int_n) rsp_cut_reg <= 1'b0;
    else rsp_cut_reg <= pack_busy && rsp_drop;
  end

  // Header fields of the request at the eject head
  wire [FLIT_WIDTH-1:0] ej_payload = ej_flit[PL+:FLIT_WIDTH];
  wire ej_head = ej_flit[`YNK_RF_HEAD];
  wire ej_tail = ej_flit[`YNK_RF_TAIL];
  wire ej_err = ej_flit[`YNK_RF_ERR];
  wire [63:0] ej_addr = ej_payload[`YNK_HM_ADDR];
  wire [63:0] ej_strb = ej_payload[`YNK_HM_STRB];

  // Header register
  reg [1:0] in_state_reg;
  reg [3:0] hdr_part_reg;
  reg [`YNK_COORD_W-1:0] hdr_src_x_reg;
  reg [`YNK_COORD_W-1:0] hdr_src_y_reg;
  reg hdr_granted_reg;
  reg hdr_write_reg;
  reg [13:0] hdr_tag_reg;
  reg [2:0] hdr_size_reg;
  reg [7:0] hdr_len_reg;
  reg [14:0] hdr_attr_reg;
  reg [ADDR_WIDTH-1:0] hdr_addr_reg;
  reg [LINE_BYTES-1:0] hdr_strb_reg;
  reg hdr_tail_reg;
  reg hdr_err_reg;

  // Body progress
  reg body_accept_reg;
  reg [ID_WIDTH-1:0] body_index_reg;
  reg body_half_reg;

  // Partition accounting
  reg [COUNT_WIDTH-1:0] count_reg[0:NUM_PARTS-1];
  reg [SUM_WIDTH-1:0] claimed_reg;
  reg [ID_WIDTH:0] free_count_reg;
  reg cooldown_reg;
  wire [`YNK_TILE_W:0] grants_live;
  wire [NUM_PARTS-1:0] waiting_parts;

  // Entry table outputs
  wire [E-1:0] free_mask;
  wire [E-1:0] done_mask;
  wire [E-1:0] busy_mask;
  wire [3:0] free_part;
  wire entry_free_valid;
  wire [ID_WIDTH-1:0] entry_free_index;

  // Lowest free entry, picked a cycle ahead
  wire [ID_WIDTH-1:0] free_pick;
  wire free_pick_found;
  reg [ID_WIDTH-1:0] alloc_index;
  reg alloc_found;

  ynk_rr_pick #(
      .WIDTH(E),
      .INDEX_WIDTH(ID_WIDTH)
  ) u_alloc_pick (
      .clk  (clk),
      .rst_n(rst_int_n),
      .req  (free_mask),
      .last ({ID_WIDTH{1'b1}}),
      .found(free_pick_found),
      .index(free_pick)
  );

  // Admissions are never in consecutive cycles, so the registered pick is still free
  always @(posedge clk) begin
    if (!rst_int_n) begin
      alloc_index <= {ID_WIDTH{1'b0}};
      alloc_found <= 1'b0;
    end else begin
      alloc_index <= free_pick;
      alloc_found <= free_pick_found;
    end
  end

  // Admission rule per partition
  reg [NUM_PARTS-1:0] eligible;
  wire pool_room = claimed_reg < ENTRIES_SUM;
  wire entry_room = {{(`YNK_TILE_W - ID_WIDTH) {1'b0}}, free_count_reg} > grants_live;
  integer i;
  always @(*) begin
    for (i = 0; i < NUM_PARTS; i = i + 1) begin
      eligible[i] = (count_reg[i] < cfg_quota[i*16+:COUNT_WIDTH]) &&
          ((count_reg[i] < cfg_quota[i*16+8+:COUNT_WIDTH]) || pool_room) && entry_room;
    end
  end

  // Sum of max(count, reservation), as an adder tree
  reg [SUM_WIDTH-1:0] claim_node[1:2*NUM_PARTS-1];
  integer node;
  always @(*) begin
    for (node = NUM_PARTS; node < 2 * NUM_PARTS; node = node + 1) begin
      claim_node[node] = {
        {(SUM_WIDTH - COUNT_WIDTH) {1'b0}},
        (count_reg[node-NUM_PARTS] > cfg_quota[(node-NUM_PARTS)*16+8+:COUNT_WIDTH]) ?
          count_reg[node-NUM_PARTS] : cfg_quota[(node-NUM_PARTS)*16+8+:COUNT_WIDTH]
      };
    end
    for (node = NUM_PARTS - 1; node >= 1; node = node - 1) begin
      claim_node[node] = claim_node[2*node] + claim_node[2*node+1];
    end
  end
  wire [SUM_WIDTH-1:0] claimed_next = claim_node[1];

  // Free entries, as an adder tree
  reg [ID_WIDTH:0] free_node[1:2*E-1];
  integer entry_node;
  always @(*) begin
    for (entry_node = E; entry_node < 2 * E; entry_node = entry_node + 1) begin
      free_node[entry_node] = {{ID_WIDTH{1'b0}}, free_mask[entry_node-E]};
    end
    for (entry_node = E - 1; entry_node >= 1; entry_node = entry_node - 1) begin
      free_node[entry_node] = free_node[2*entry_node] + free_node[2*entry_node+1];
    end
  end
  wire [ID_WIDTH:0] free_count_next = free_node[1];

  // Source tile of the header being registered
  wire hdr_load = (in_state_reg == IN_IDLE) && ej_valid && ej_head;
  wire [`YNK_COORD_W-1:0] ej_src_x = ej_flit[`YNK_RF_SRC_X];
  wire [`YNK_COORD_W-1:0] ej_src_y = ej_flit[`YNK_RF_SRC_Y];
  wire [`YNK_TILE_W-1:0] ej_tile = tile_number(ej_src_x, ej_src_y);

  // Decision on the registered header
  wire [`YNK_TILE_W-1:0] hdr_tile = tile_number(hdr_src_x_reg, hdr_src_y_reg);
  wire use_hit;
  wire [3:0] use_part;
  wire retry_space;
  wire grant_msg_valid;
  wire decide = (in_state_reg == IN_HDR) && !cooldown_reg;
  wire accept_grant = hdr_granted_reg && use_hit && alloc_found;
  wire accept_plain = eligible[hdr_part_reg] && !waiting_parts[hdr_part_reg] && alloc_found;

  // A resend whose grant was reclaimed before it arrived goes ahead of the waiting tiles,
  // because it has already had its turn
  wire accept_late = hdr_granted_reg && !use_hit && eligible[hdr_part_reg] && alloc_found;
  wire accept_any = accept_grant || accept_plain || accept_late;
  wire accept = decide && accept_any;

  // A pending GRANT enters the message queue ahead of a new refusal. Refusals arriving back
  // to back would otherwise take every place that frees and hold the GRANT for as long as
  // requests keep coming.
  wire refuse = decide && !accept_any && retry_space && !grant_msg_valid;
  wire use_take = accept && accept_grant;

  // Grant offer when no request is admitted
  wire offer_valid;
  wire [3:0] offer_part;
  wire offer_take = offer_valid && eligible[offer_part] && !cooldown_reg && !accept;

  // An exclusion flushes the flits behind the one taken in its first cycle, so the request
  // being taken then is cut unless that flit is its tail
  reg cut_pending_reg;
  wire cut_now = drain_exclude && (
      ((in_state_reg == IN_IDLE) && ej_valid && ej_head && !ej_tail) ||
      ((in_state_reg == IN_HDR) && !hdr_tail_reg) ||
      ((in_state_reg == IN_BODY) && !(ej_valid && ej_tail && !cut_pending_reg)));

  // Body flits, and the end of a cut request before anything that arrives after it
  wire body_flit = (in_state_reg == IN_BODY) && ej_valid && !cut_pending_reg;
  wire cut_end = cut_pending_reg && (in_state_reg == IN_BODY);
  wire body_end = (body_flit && ej_tail) || cut_end;
  wire store_valid = body_flit && body_accept_reg;
  wire recv_valid = body_end && body_accept_reg;
  wire recv_err = (body_flit && ej_err) || cut_end;
  assign ej_pop = (in_state_reg == IN_IDLE && ej_valid) || body_flit;

  // Hold the cut until the request is closed
  always @(posedge clk) begin
    if (!rst_int_n) begin
      cut_pending_reg <= 1'b0;
    end else if (cut_end) begin
      cut_pending_reg <= 1'b0;
    end else if (cut_now) begin
      cut_pending_reg <= 1'b1;
    end
  end

  // Intake control
  always @(posedge clk) begin
    if (!rst_int_n) begin
      in_state_reg <= IN_IDLE;
      body_accept_reg <= 1'b0;
      body_index_reg <= {ID_WIDTH{1'b0}};
      body_half_reg <= 1'b0;
      cooldown_reg <= 1'b0;
    end else begin
      cooldown_reg <= accept || offer_take;
      case (in_state_reg)
        IN_IDLE: if (ej_valid && ej_head) in_state_reg <= IN_HDR;
        IN_HDR: begin
          if (accept || refuse) begin
            in_state_reg <= hdr_tail_reg ? IN_IDLE : IN_BODY;
            body_accept_reg <= accept;
            body_index_reg <= alloc_index;
            body_half_reg <= hdr_addr_reg[OFFSET_W-1];
          end
        end
        IN_BODY: begin
          if (body_flit) body_half_reg <= 1'b1;
          if (body_end) in_state_reg <= IN_IDLE;
        end
        default: in_state_reg <= IN_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (hdr_load) begin
      hdr_part_reg <= ej_flit[`YNK_RF_PART];
      hdr_src_x_reg <= ej_src_x;
      hdr_src_y_reg <= ej_src_y;
      hdr_granted_reg <= ej_payload[`YNK_HM_GRANTED];
      hdr_write_reg <= ej_payload[`YNK_HM_OP] == `YNK_OP_WR;
      hdr_tag_reg <= {ej_payload[`YNK_HM_EPOCH], ej_payload[`YNK_HM_GEN], ej_payload[`YNK_HM_TAG]};
      hdr_size_reg <= ej_payload[`YNK_HM_SIZE];
      hdr_len_reg <= ej_payload[`YNK_HM_LEN];
      hdr_attr_reg <= {
        ej_payload[`YNK_HM_REGION],
        ej_payload[`YNK_HM_QOS],
        ej_payload[`YNK_HM_PROT],
        ej_payload[`YNK_HM_CACHE]
      };
      hdr_addr_reg <= ej_addr[ADDR_WIDTH-1:0];
      hdr_strb_reg <= ej_strb[LINE_BYTES-1:0];
      hdr_tail_reg <= ej_tail;
      hdr_err_reg <= ej_err;
    end
  end

  // Partition counts, every change in one place
  wire reclaim_valid;
  wire [3:0] reclaim_part;
  wire [`YNK_TILE_W-1:0] reclaim_tile;
  integer j;
  always @(posedge clk) begin
    if (!rst_int_n) begin
      for (j = 0; j < NUM_PARTS; j = j + 1) begin
        count_reg[j] <= {COUNT_WIDTH{1'b0}};
      end
      claimed_reg <= {SUM_WIDTH{1'b0}};
      free_count_reg <= {(ID_WIDTH + 1) {1'b0}};
    end else begin
      for (j = 0; j < NUM_PARTS; j = j + 1) begin
        count_reg[j] <= count_reg[j] +
            {{(COUNT_WIDTH - 1) {1'b0}}, accept && (hdr_part_reg == j[3:0])} +
            {{(COUNT_WIDTH - 1) {1'b0}}, offer_take && (offer_part == j[3:0])} -
            {{(COUNT_WIDTH - 1) {1'b0}}, use_take && (use_part == j[3:0])} -
            {{(COUNT_WIDTH - 1) {1'b0}}, entry_free_valid && (free_part == j[3:0])} -
            {{(COUNT_WIDTH - 1) {1'b0}}, reclaim_valid && (reclaim_part == j[3:0])};
      end
      claimed_reg <= claimed_next;
      free_count_reg <= free_count_next;
    end
  end

  // Retry and grant messages share one queue, so a tile sees its RETRY before the
  // GRANT that answers it and never ignores that GRANT
  wire msg_valid;
  wire msg_ready;
  wire [MSG_WIDTH-1:0] msg_word;
  wire [$clog2(RETRY_DEPTH+1)-1:0] retry_count;
  wire grant_msg_ready;
  wire [ROUTE_WIDTH-1:0] grant_msg_route;
  wire [MSG_WIDTH-1:0] refuse_word = {
    1'b0, hdr_tag_reg, hdr_part_reg, hdr_src_y_reg, hdr_src_x_reg
  };
  wire [MSG_WIDTH-1:0] grant_word = {1'b1, {TAG_WIDTH{1'b0}}, grant_msg_route};
  assign grant_msg_ready = !refuse && retry_space;

  ynk_fifo #(
      .WIDTH(MSG_WIDTH),
      .DEPTH(RETRY_DEPTH)
  ) u_retry (
      .clk(clk),
      .rst_n(rst_int_n),
      .s_valid(refuse || grant_msg_valid),
      .s_ready(retry_space),
      .s_data(refuse ? refuse_word : grant_word),
      .m_valid(msg_valid),
      .m_ready(msg_ready),
      .m_data(msg_word),
      .count(retry_count)
  );

  // Waiting list and grants

  ynk_xni_grant #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .GRANT_SLOTS(E)
  ) u_grant (
      .clk(clk),
      .rst_n(rst_int_n),
      .cfg_grant_timeout(cfg_grant_timeout),
      .refuse_valid(refuse),
      .refuse_tile(hdr_tile),
      .refuse_part(hdr_part_reg),
      .eligible(eligible),
      .offer_valid(offer_valid),
      .offer_part(offer_part),
      .offer_take(offer_take),
      .msg_valid(grant_msg_valid),
      .msg_ready(grant_msg_ready),
      .msg_route(grant_msg_route),
      .use_load(hdr_load),
      .use_load_tile(ej_tile),
      .use_tile(hdr_tile),
      .use_hit(use_hit),
      .use_part(use_part),
      .use_take(use_take),
      .reclaim_valid(reclaim_valid),
      .reclaim_part(reclaim_part),
      .reclaim_tile(reclaim_tile),
      .slots_used(grants_live),
      .waiting(waiting_parts)
  );

  // Request table and address channels
  wire wq_valid;
  wire wq_ready;
  wire [ID_WIDTH-1:0] wq_index;
  wire [OFFSET_W-1:0] wq_offset;
  wire [2:0] wq_size;
  wire [7:0] wq_len;
  wire rw_valid;
  wire [ID_WIDTH-1:0] rw_index;
  wire rw_half;
  wire [HALF_BYTES-1:0] rw_lanes;
  wire [HALF_BYTES-1:0] rw_keep;
  wire [DATA_WIDTH-1:0] rw_data;
  wire [ID_WIDTH-1:0] read_index;
  wire [OFFSET_W-1:0] read_offset;
  wire [2:0] read_size;
  wire [7:0] read_len;
  wire read_write;
  wire [ROUTE_WIDTH-1:0] read_route;
  wire [13:0] read_tag;
  wire [1:0] read_resp;
  wire read_err;
  wire [ADDR_WIDTH-1:0] read_addr;

  ynk_xni_table #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .XNI_ENTRIES(XNI_ENTRIES),
      .ID_WIDTH(ID_WIDTH),
      .DATA_WIDTH(DATA_WIDTH)
  ) u_table (
      .clk(clk),
      .rst_n(rst_int_n),
      .alloc_valid(accept),
      .alloc_index(alloc_index),
      .alloc_addr(hdr_addr_reg),
      .alloc_size(hdr_size_reg),
      .alloc_len(hdr_len_reg),
      .alloc_write(hdr_write_reg),
      .alloc_attr(hdr_attr_reg),
      .alloc_route({hdr_part_reg, hdr_src_y_reg, hdr_src_x_reg}),
      .alloc_tag(hdr_tag_reg),
      .alloc_complete(hdr_tail_reg),
      .alloc_err(hdr_err_reg),
      .recv_valid(recv_valid),
      .recv_index(body_index_reg),
      .recv_err(recv_err),
      .free_valid(entry_free_valid),
      .free_index(entry_free_index),
      .free_part(free_part),
      .free_mask(free_mask),
      .done_mask(done_mask),
      .busy_mask(busy_mask),
      .read_index(read_index),
      .read_offset(read_offset),
      .read_size(read_size),
      .read_len(read_len),
      .read_write(read_write),
      .read_route(read_route),
      .read_tag(read_tag),
      .read_resp(read_resp),
      .read_err(read_err),
      .read_addr(read_addr),
      .wq_valid(wq_valid),
      .wq_ready(wq_ready),
      .wq_index(wq_index),
      .wq_offset(wq_offset),
      .wq_size(wq_size),
      .wq_len(wq_len),
      .rw_valid(rw_valid),
      .rw_index(rw_index),
      .rw_half(rw_half),
      .rw_lanes(rw_lanes),
      .rw_keep(rw_keep),
      .rw_data(rw_data),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awregion(m_axi_awregion),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arregion(m_axi_arregion),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast)
  );

  // Write data
  wire [HALF_BYTES-1:0] store_strb = body_half_reg ? hdr_strb_reg[HALF_BYTES+:HALF_BYTES] :
      hdr_strb_reg[0+:HALF_BYTES];

  ynk_xni_wdata #(
      .XNI_ENTRIES(XNI_ENTRIES),
      .ID_WIDTH(ID_WIDTH),
      .DATA_WIDTH(DATA_WIDTH)
  ) u_wdata (
      .clk(clk),
      .rst_n(rst_int_n),
      .store_valid(store_valid),
      .store_index(body_index_reg),
      .store_half(body_half_reg),
      .store_data(ej_payload[DATA_WIDTH-1:0]),
      .store_strb(store_strb),
      .wq_valid(wq_valid),
      .wq_ready(wq_ready),
      .wq_index(wq_index),
      .wq_offset(wq_offset),
      .wq_size(wq_size),
      .wq_len(wq_len),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast)
  );

  // Response packets
  ynk_xni_pack #(
      .FLIT_WIDTH(FLIT_WIDTH),
      .DATA_WIDTH(DATA_WIDTH),
      .ADDR_WIDTH(ADDR_WIDTH),
      .XNI_ENTRIES(XNI_ENTRIES),
      .ID_WIDTH(ID_WIDTH)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_int_n),
      .coord_x(coord_x),
      .coord_y(coord_y),
      .rsp_route(cfg_route[`YNK_RX_MRSP]),
      .send_ok(send_ok),
      .stop(cfg_stop[`YNK_CLS_M_RSP]),
      .drop(rsp_drop),
      .rw_valid(rw_valid),
      .rw_index(rw_index),
      .rw_half(rw_half),
      .rw_lanes(rw_lanes),
      .rw_keep(rw_keep),
      .rw_data(rw_data),
      .done_mask(done_mask),
      .read_index(read_index),
      .read_offset(read_offset),
      .read_size(read_size),
      .read_len(read_len),
      .read_write(read_write),
      .read_route(read_route),
      .read_tag(read_tag),
      .read_resp(read_resp),
      .read_err(read_err),
      .read_addr(read_addr),
      .free_valid(entry_free_valid),
      .free_index(entry_free_index),
      .msg_valid(msg_valid),
      .msg_ready(msg_ready),
      .msg_grant(msg_word[MSG_WIDTH-1]),
      .msg_route(msg_word[ROUTE_WIDTH-1:0]),
      .msg_tag(msg_word[ROUTE_WIDTH+:TAG_WIDTH]),
      .busy(pack_busy),
      .send(flit_sent),
      .m_valid(m_rtr_valid),
      .m_flit(m_rtr_flit),
      .m_req(m_rtr_req)
  );


  // Drain status
  reg [VC-1:0] idle_vec;
  always @(*) begin
    idle_vec = {VC{1'b1}};
    idle_vec[`YNK_CLS_M_REQ] = !ej_valid && (in_state_reg == IN_IDLE);
    idle_vec[`YNK_CLS_M_RSP] = !pack_busy;
  end
  assign idle = idle_vec;

  // Events, truncated requests ahead of reclaimed grants
  wire trunc_hdr = accept && hdr_tail_reg && hdr_err_reg;
  wire trunc_body = (recv_valid && body_flit && ej_err) || cut_end;
  wire trunc_evt = trunc_hdr || trunc_body;
  wire [`YNK_TILE_W-1:0] own_tile = tile_number(coord_x, coord_y);

  // Header registers still hold the source tile while the body arrives
  wire [`YNK_EVT_DATA_W-1:0] trunc_data = {6'd0, own_tile, hdr_tile, PORT_M, CLASS_M_REQ};
  wire [`YNK_EVT_DATA_W-1:0] reclaim_data = {6'd0, reclaim_tile, 12'd0};
  always @(posedge clk) begin
    if (!rst_int_n) begin
      evt_valid <= 1'b0;
      evt_code  <= `YNK_EVT_NONE;
      evt_data  <= {`YNK_EVT_DATA_W{1'b0}};
      evt_lost  <= 1'b0;
    end else begin
      evt_valid <= trunc_evt || reclaim_valid;
      evt_lost  <= trunc_evt && reclaim_valid;
      if (trunc_evt) begin
        evt_code <= `YNK_EVT_TRUNCATED;
        evt_data <= trunc_data;
      end else if (reclaim_valid) begin
        evt_code <= `YNK_EVT_GRANT_RECLAIM;
        evt_data <= reclaim_data;
      end
    end
  end

  // Fields the target NI never reads
  wire unused_ok = ^{
    ej_space,
    ej_count,
    retry_count,
    busy_mask,
    CTRL_I[0],
    cfg_route,
    cfg_stop,
    s_rtr_credit,
    ej_flit,
    ej_addr,
    ej_strb
  };

endmodule
