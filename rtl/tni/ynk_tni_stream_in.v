// Coherence stream ingress
`include "ynk_defs.vh"

module ynk_tni_stream_in #(
    parameter                      FLIT_WIDTH = `YNK_FLIT_WIDTH,
    parameter                      DATA_WIDTH = `YNK_DATA_WIDTH,
    parameter                      MESH_X     = `YNK_MESH_X,
    parameter                      MESH_Y     = `YNK_MESH_Y,
    parameter [`YNK_CLS_WIDTH-1:0] CLS        = `YNK_CLS_C_REQ,
    parameter                      SNOOP      = 0
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             enable,
    input  wire [         `YNK_COORD_W-1:0] coord_x,
    input  wire [         `YNK_COORD_W-1:0] coord_y,
    input  wire [            `YNK_NR_W-1:0] cfg_dom_route,
    input  wire                             cfg_tmode,
    input  wire [      `YNK_PORT_WIDTH-1:0] cfg_tparent,
    input  wire [          `YNK_TNUM_W-1:0] cfg_tnum,
    input  wire [          4*`YNK_TR_W-1:0] cfg_trange,
    input  wire [                      3:0] cfg_part,
    input  wire [        MESH_X*MESH_Y-1:0] cfg_member,
    input  wire                             cfg_stop,
    input  wire [         `YNK_STAMP_W-1:0] net_tick,
    // Destination number from the node's active table
    output wire [          `YNK_TILE_W-1:0] tree_tile,
    input  wire [          `YNK_TNUM_W-1:0] tree_num,
    // Tile stream
    input  wire                             s_tvalid,
    output wire                             s_tready,
    input  wire [           DATA_WIDTH-1:0] s_tdata,
    input  wire [         DATA_WIDTH/8-1:0] s_tkeep,
    input  wire                             s_tlast,
    input  wire [           `YNK_TID_W-1:0] s_tid,
    input  wire [          `YNK_TILE_W-1:0] s_tdest,
    input  wire [         `YNK_TUSER_W-1:0] s_tuser,
    // Packet flits toward injection
    output wire                             m_valid,
    input  wire                             m_ready,
    output reg  [`YNK_RF_W(FLIT_WIDTH)-1:0] m_flit,
    // Rejected message
    output wire                             m_rej_valid,
    input  wire                             m_rej_ready,
    output wire [           `YNK_TID_W-1:0] m_rej_tid,
    output wire [          `YNK_TILE_W-1:0] m_rej_tdest,
    // Snoop tag from the broadcast unit
    input  wire                             s_tag_valid,
    input  wire [          `YNK_STAG_W-1:0] s_tag,
    input  wire                             s_tag_none,
    output wire                             m_tag_take,
    output wire [           `YNK_TID_W-1:0] m_tag_tid,
    output wire                             busy,
    output wire                             evt_valid,
    output wire [      `YNK_EVT_DATA_W-1:0] evt_data
);

  localparam KEEP_W = DATA_WIDTH / 8;
  localparam X_W = $clog2(MESH_X);
  localparam Y_W = $clog2(MESH_Y);
  localparam TILE_IDX_W = X_W + Y_W;
  localparam BEAT_W = 2;
  localparam [BEAT_W-1:0] BEATS_TWO = 2'd2;
  localparam [BEAT_W-1:0] BEATS_MANY = 2'd3;

  // Message slots, two so that one fills while the other injects
  reg  [                       1:0] full_reg;
  reg  [                       1:0] bad_len_reg;
  reg  [                BEAT_W-1:0] beats_reg      [0:1];
  reg  [            `YNK_TID_W-1:0] tid_reg        [0:1];
  reg  [           `YNK_TILE_W-1:0] tdest_reg      [0:1];
  reg  [          `YNK_TUSER_W-1:0] tuser_reg      [0:1];
  reg  [                KEEP_W-1:0] keep0_reg      [0:1];
  reg  [                KEEP_W-1:0] keep1_reg      [0:1];
  reg  [            DATA_WIDTH-1:0] data0_reg      [0:1];
  reg  [            DATA_WIDTH-1:0] data1_reg      [0:1];

  // Fill side
  reg                               wr_reg;
  reg  [                BEAT_W-1:0] beat_count_reg;
  reg                               hdr_only_reg;
  wire                              beat_accept;
  wire                              first_beat;
  wire                              msg_hdr_only;
  wire [                BEAT_W-1:0] msg_beats;

  // Drain side
  reg                               rd_reg;
  reg  [                BEAT_W-1:0] flit_index_reg;
  wire                              head_full;
  wire [                BEAT_W-1:0] head_beats;
  wire [           `YNK_TILE_W-1:0] head_tdest;
  wire [            TILE_IDX_W-1:0] head_tile;
  wire                              head_bad_len;
  wire                              head_bad_dest;
  wire                              head_bad;
  wire                              at_header;
  wire                              hold;
  wire                              flit_take;
  wire                              last_flit;
  wire                              reject_take;
  wire                              skip_take;
  wire                              pop;

  // Route of the head message
  wire [          `YNK_COORD_W-1:0] dst_x;
  wire [          `YNK_COORD_W-1:0] dst_y;
  wire [       `YNK_PORT_WIDTH-1:0] la_port;
  reg  [                       1:0] dest_ok_reg;
  reg  [       `YNK_PORT_WIDTH-1:0] la_port_reg    [0:1];
  wire [            TILE_IDX_W-1:0] own_tile;
  wire [`YNK_TILE_W+TILE_IDX_W-1:0] own_tile_wide;
  wire [      `YNK_COORD_W+X_W-1:0] head_x_wide;
  wire [      `YNK_COORD_W+Y_W-1:0] head_y_wide;
  wire [             32+KEEP_W-1:0] keep0_wide;
  wire [             32+KEEP_W-1:0] keep1_wide;
  reg  [            FLIT_WIDTH-1:0] payload;

  assign own_tile = {coord_y[Y_W-1:0], coord_x[X_W-1:0]};
  assign own_tile_wide = {{`YNK_TILE_W{1'b0}}, own_tile};

  // Accept beats while the fill slot is free
  assign s_tready = enable && !full_reg[wr_reg];
  assign beat_accept = s_tvalid && s_tready;
  assign first_beat = beat_count_reg == {BEAT_W{1'b0}};
  assign msg_hdr_only = first_beat ? (s_tkeep == {KEEP_W{1'b0}}) : hdr_only_reg;
  assign msg_beats = (beat_count_reg == BEATS_MANY) ? BEATS_MANY : beat_count_reg + 1'b1;

  always @(posedge clk) begin
    if (beat_accept && first_beat) begin
      tid_reg[wr_reg]   <= s_tid;
      tdest_reg[wr_reg] <= s_tdest;
      tuser_reg[wr_reg] <= s_tuser;
      keep0_reg[wr_reg] <= s_tkeep;
      keep1_reg[wr_reg] <= {KEEP_W{1'b0}};
      data0_reg[wr_reg] <= s_tdata;
    end
    if (beat_accept && (beat_count_reg == 2'd1)) begin
      keep1_reg[wr_reg] <= s_tkeep;
      data1_reg[wr_reg] <= s_tdata;
    end
    if (beat_accept && s_tlast) begin
      beats_reg[wr_reg] <= msg_hdr_only ? {BEAT_W{1'b0}} : msg_beats;
    end
  end

  // Count beats and close the message on TLAST
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_reg         <= 1'b0;
      beat_count_reg <= {BEAT_W{1'b0}};
      hdr_only_reg   <= 1'b0;
      bad_len_reg    <= 2'b00;
    end else if (beat_accept) begin
      if (first_beat) begin
        hdr_only_reg <= s_tkeep == {KEEP_W{1'b0}};
      end
      if (s_tlast) begin
        beat_count_reg <= {BEAT_W{1'b0}};
        wr_reg <= ~wr_reg;
        bad_len_reg[wr_reg] <= (msg_beats == BEATS_MANY) || (msg_hdr_only && (msg_beats == BEATS_TWO));
      end else if (beat_count_reg != BEATS_MANY) begin
        beat_count_reg <= beat_count_reg + 1'b1;
      end
    end
  end

  // Route both slots every cycle, a new message from its first beat
  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_route
      localparam SLOT_ID = slot;

      wire                        load;
      wire [     `YNK_TILE_W-1:0] tdest;
      wire [   2*`YNK_TILE_W-1:0] tdest_wide;
      wire [      TILE_IDX_W-1:0] tile;
      wire [`YNK_COORD_W+X_W-1:0] x_wide;
      wire [`YNK_COORD_W+Y_W-1:0] y_wide;
      wire [ `YNK_PORT_WIDTH-1:0] port;
      wire                        port_valid;
      wire                        dest_ok;

      // Take TDEST from the bus while the slot waits for its first beat. The
      // handshake is left out to keep the tile's TVALID off this path.
      assign load = first_beat && (wr_reg == SLOT_ID[0]) && !full_reg[slot];
      assign tdest = load ? s_tdest : tdest_reg[slot];
      assign tdest_wide = {{`YNK_TILE_W{1'b0}}, tdest};
      assign tile = tdest[TILE_IDX_W-1:0];
      assign x_wide = {{`YNK_COORD_W{1'b0}}, tile[X_W-1:0]};
      assign y_wide = {{`YNK_COORD_W{1'b0}}, tile[TILE_IDX_W-1:X_W]};

      ynk_lbdr u_lbdr (
          .cur_x     (coord_x),
          .cur_y     (coord_y),
          .dst_x     (x_wide[`YNK_COORD_W-1:0]),
          .dst_y     (y_wide[`YNK_COORD_W-1:0]),
          .dst_m     (1'b0),
          .route     (cfg_dom_route),
          .port      (port),
          .port_valid(port_valid)
      );

      // Destination in range, a member, not this tile, and routable
      // Under tree routing the port is known only at injection, so a member
      // that the tree cannot reach is dropped by the router instead.
      assign dest_ok = ((tdest_wide >> TILE_IDX_W) == {(2 * `YNK_TILE_W) {1'b0}}) &&
          cfg_member[tile] && (tile != own_tile) && (port_valid || cfg_tmode);

      always @(posedge clk) begin
        if (!rst_n) begin
          dest_ok_reg[slot] <= 1'b0;
          la_port_reg[slot] <= `YNK_PORT_NONE;
        end else begin
          dest_ok_reg[slot] <= dest_ok;
          la_port_reg[slot] <= port;
        end
      end

      wire unused_coord_bits = ^{x_wide[`YNK_COORD_W+X_W-1:`YNK_COORD_W],
                                 y_wide[`YNK_COORD_W+Y_W-1:`YNK_COORD_W]};
    end
  endgenerate

  // Check the head message
  assign head_full = full_reg[rd_reg];
  assign head_beats = beats_reg[rd_reg];
  assign head_tdest = tdest_reg[rd_reg];
  assign head_tile = head_tdest[TILE_IDX_W-1:0];
  assign head_bad_len = bad_len_reg[rd_reg];
  assign head_bad_dest = (SNOOP == 0) && !dest_ok_reg[rd_reg];

  // Decide at the head only. The destination check follows the routing bits every
  // cycle, and a link that fails after the head has left must not cut the message.
  assign head_bad = at_header && (head_bad_len || head_bad_dest);

  assign head_x_wide = {{`YNK_COORD_W{1'b0}}, head_tile[X_W-1:0]};
  assign head_y_wide = {{`YNK_COORD_W{1'b0}}, head_tile[TILE_IDX_W-1:X_W]};
  assign dst_x = (SNOOP != 0) ? coord_x : head_x_wide[`YNK_COORD_W-1:0];
  assign dst_y = (SNOOP != 0) ? coord_y : head_y_wide[`YNK_COORD_W-1:0];

  // Look the destination number up as the head enters the output register.
  // A number taken earlier could predate a commit and eject at the wrong tile.
  wire                       tree_on = (SNOOP == 0) && cfg_tmode;
  wire [`YNK_PORT_WIDTH-1:0] tree_port;
  wire                       tree_valid;

  assign tree_tile = head_tdest;

  ynk_tree_route u_tree (
      .dst_num   (tree_num),
      .own_num   (cfg_tnum),
      .parent    (cfg_tparent),
      .ranges    (cfg_trange),
      .conn      (cfg_dom_route[`YNK_NR_C]),
      .port      (tree_port),
      .port_valid(tree_valid)
  );

  assign la_port = tree_on ? tree_port : la_port_reg[rd_reg];

  // Stop and snoop tags act only at message boundaries
  assign at_header = flit_index_reg == {BEAT_W{1'b0}};
  assign hold = at_header && (cfg_stop || ((SNOOP != 0) && !head_bad && !s_tag_valid));

  assign m_valid = head_full && !head_bad && !hold && !((SNOOP != 0) && at_header && s_tag_none);
  assign flit_take = m_valid && m_ready;
  assign last_flit = flit_index_reg == head_beats;

  assign m_rej_valid = head_full && head_bad && !hold;
  assign reject_take = m_rej_valid && m_rej_ready;
  assign m_rej_tid = tid_reg[rd_reg];
  assign m_rej_tdest = head_tdest;

  // A snoop with no other member completes without entering the network
  assign skip_take = (SNOOP != 0) && head_full && !head_bad && !hold && at_header && s_tag_none;
  assign m_tag_take = (SNOOP != 0) && ((flit_take && at_header) || skip_take);
  assign m_tag_tid = tid_reg[rd_reg];

  assign pop = (flit_take && last_flit) || reject_take || skip_take;

  // Advance through the head message
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_reg         <= 1'b0;
      flit_index_reg <= {BEAT_W{1'b0}};
      full_reg       <= 2'b00;
    end else begin
      if (pop) begin
        rd_reg         <= ~rd_reg;
        flit_index_reg <= {BEAT_W{1'b0}};
      end else if (flit_take) begin
        flit_index_reg <= flit_index_reg + 1'b1;
      end
      if (beat_accept && s_tlast) begin
        full_reg[wr_reg] <= 1'b1;
      end
      if (pop) begin
        full_reg[rd_reg] <= 1'b0;
      end
    end
  end

  // Build the flit
  assign keep0_wide = {32'd0, keep0_reg[rd_reg]};
  assign keep1_wide = {32'd0, keep1_reg[rd_reg]};

  wire unused_pad = ^{
    tree_valid,
    own_tile_wide[`YNK_TILE_W+TILE_IDX_W-1:`YNK_TILE_W],
    head_x_wide[`YNK_COORD_W+X_W-1:`YNK_COORD_W],
    head_y_wide[`YNK_COORD_W+Y_W-1:`YNK_COORD_W],
    keep0_wide[32+KEEP_W-1:32],
    keep1_wide[32+KEEP_W-1:32]
  };

  // Place the injection stamp
  wire [FLIT_WIDTH-1:0] stamp_field;
  generate
    if (FLIT_WIDTH >= `YNK_STAMP_LSB + `YNK_STAMP_W) begin : g_stamp
      assign stamp_field = {{(FLIT_WIDTH - `YNK_STAMP_W) {1'b0}}, net_tick} << `YNK_STAMP_LSB;
    end else begin : g_no_stamp
      wire unused_tick = ^net_tick;
      assign stamp_field = {FLIT_WIDTH{1'b0}};
    end
  endgenerate

  always @(*) begin
    payload = {FLIT_WIDTH{1'b0}};
    if (at_header) begin
      payload = stamp_field;
      if (SNOOP != 0) begin
        payload[`YNK_HC_OP] = `YNK_OP_SNOOP;
        payload[`YNK_HC_TID] = {{(`YNK_TID_W - `YNK_STAG_W) {1'b0}}, s_tag};
        payload[`YNK_HC_SNP_TAG] = {{(`YNK_TID_W - `YNK_STAG_W) {1'b0}}, s_tag};
      end else begin
        payload[`YNK_HC_OP] = ((CLS == `YNK_CLS_C_RSP) && tuser_reg[rd_reg][`YNK_TUSER_ACK]) ?
            `YNK_OP_SNOOP_ACK : `YNK_OP_MSG;
        payload[`YNK_HC_TID] = tid_reg[rd_reg];
      end
      payload[`YNK_HC_BEATS] = head_beats;
      payload[`YNK_HC_TUSER] = tuser_reg[rd_reg];
      payload[`YNK_HC_TDEST] = head_tdest;
      payload[`YNK_HC_KEEP0] = keep0_wide[31:0];
      payload[`YNK_HC_KEEP1] = keep1_wide[31:0];
    end else if (flit_index_reg == 2'd1) begin
      payload[DATA_WIDTH-1:0] = data0_reg[rd_reg];
    end else begin
      payload[DATA_WIDTH-1:0] = data1_reg[rd_reg];
    end
  end

  always @(*) begin
    m_flit = {payload, {`YNK_RF_CTRL_W{1'b0}}};
    m_flit[`YNK_RF_CLS] = CLS;
    m_flit[`YNK_RF_HEAD] = at_header;
    m_flit[`YNK_RF_TAIL] = last_flit;
    m_flit[`YNK_RF_DST_X] = dst_x;
    m_flit[`YNK_RF_DST_Y] = dst_y;
    m_flit[`YNK_RF_SRC_X] = coord_x;
    m_flit[`YNK_RF_SRC_Y] = coord_y;
    m_flit[`YNK_RF_PART] = cfg_part;
    m_flit[`YNK_RF_BCAST] = SNOOP != 0;
    m_flit[`YNK_RF_LA_PORT] = (SNOOP != 0) ? `YNK_PORT_NONE : la_port;
    m_flit[`YNK_RF_DST_NUM] = tree_on ? tree_num : {`YNK_TNUM_W{1'b0}};
  end

  assign busy = |full_reg;

  // Log rejected messages
  assign evt_valid = reject_take;
  assign evt_data = {
    4'd0, !head_bad_len, head_bad_len, head_tdest, own_tile_wide[`YNK_TILE_W-1:0], `YNK_PORT_L, CLS
  };

endmodule
