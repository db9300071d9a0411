// Router and tile configuration node
`include "ynk_defs.vh"

module ynk_cfg_node #(
    parameter MESH_X     = 8,
    parameter MESH_Y     = 8,
    parameter ADDR_WIDTH = 40
) (
    input wire clk,
    input wire rst_n,

    // Position and straps
    input wire [`YNK_COORD_W-1:0] coord_x,
    input wire [`YNK_COORD_W-1:0] coord_y,
    input wire [ `YNK_NODE_W-1:0] node_id,
    input wire                    fuse,
    input wire                    tile_rst_n,

    // Tree word in, read data and status out
    input  wire [  `YNK_CT_W-1:0] s_ct_word,
    output reg                    m_rd_valid,
    output reg  [           31:0] m_rd_data,
    output reg  [`YNK_NUM_VC-1:0] idle_out,
    output wire                   evt_pending,

    // Router side
    output wire [      `YNK_RX_W-1:0] rt_cfg_route,
    output wire [      `YNK_LC_W-1:0] rt_cfg_link,
    output wire                       rt_drain_exclude,
    input  wire [    `YNK_NUM_VC-1:0] rt_idle,
    input  wire [                3:0] rt_link_failed,
    input  wire                       rt_evt_valid,
    output wire                       rt_evt_ready,
    input  wire [`YNK_EVT_CODE_W-1:0] rt_evt_code,
    input  wire [`YNK_EVT_DATA_W-1:0] rt_evt_data,
    input  wire                       rt_evt_lost,

    // Tile NI side
    output wire [                3:0] tni_part,
    output wire [     ADDR_WIDTH-1:0] tni_win_base,
    output wire [     ADDR_WIDTH-1:0] tni_win_limit,
    output wire [         MESH_Y-1:0] tni_ctrl_en,
    output wire [  MESH_X*MESH_Y-1:0] tni_member,
    output wire [               31:0] tni_token,
    output wire [               31:0] tni_timeouts,
    output wire [                3:0] tni_epoch,
    output wire                       tni_transit,
    input  wire [    `YNK_TILE_W-1:0] tni_req_tile,
    output wire [    `YNK_TNUM_W-1:0] tni_req_num,
    input  wire [    `YNK_TILE_W-1:0] tni_rsp_tile,
    output wire [    `YNK_TNUM_W-1:0] tni_rsp_num,
    input  wire [    `YNK_NUM_VC-1:0] tni_idle,
    input  wire                       tni_evt_valid,
    input  wire [`YNK_EVT_CODE_W-1:0] tni_evt_code,
    input  wire [`YNK_EVT_DATA_W-1:0] tni_evt_data,
    input  wire                       tni_evt_lost
);

  localparam TILES = MESH_X * MESH_Y;
  localparam NUM_CTRL = MESH_Y;
  localparam MEMBER_WIDTH = 64;
  localparam PART_WIDTH = 10;
  localparam PART_ID_LSB = 0;
  localparam PART_MEMBER_BIT = 4;
  localparam PART_TREE_LSB = 5;
  localparam PART_TRANSIT_BIT = 9;
  localparam LOST_WIDTH = 16;
  localparam [31:0] LINK_CFG_RESET = 32'h20404008;
  localparam [15:0] ARB_CFG_RESET = 16'h1040;
  localparam [31:0] TIMEOUTS_RESET = {16'd256, 16'd1024};
  localparam integer COORD_MAX_X = MESH_X - 1;
  localparam integer COORD_MAX_Y = MESH_Y - 1;
  localparam TCTRL_WIDTH = 10;
  localparam RANGE_WIDTH = 2 * `YNK_TR_W;
  localparam NUM_W = `YNK_TNUM_W;
  localparam NUM_SLOTS = `YNK_TREE_NUM_REGS * `YNK_TN_PER_REG;

  // Default routing for this position
  wire has_n = coord_y != COORD_MAX_Y[`YNK_COORD_W-1:0];
  wire has_e = coord_x != COORD_MAX_X[`YNK_COORD_W-1:0];
  wire has_s = coord_y != 3'd0;
  wire has_w = coord_x != 3'd0;
  wire [3:0] links_present = {has_w, has_s, has_e, has_n};
  wire [7:0] xy_turns = (8'd1 << `YNK_TURN_EN) | (8'd1 << `YNK_TURN_ES) |
      (8'd1 << `YNK_TURN_WN) | (8'd1 << `YNK_TURN_WS);
  wire [`YNK_NR_W-1:0] xy_route = {`YNK_PORT_NONE, xy_turns, links_present};
  wire row_zero = coord_y == 3'd0;
  wire [3:0] default_tree = {has_w && row_zero, has_s, has_e && row_zero, has_n};
  wire [PART_WIDTH-1:0] default_part = {fuse, default_tree, !fuse, 4'd0};

  // Tree word fields
  wire [1:0] ct_op = s_ct_word[`YNK_CT_OP];
  wire [`YNK_NODE_W-1:0] ct_node = s_ct_word[`YNK_CT_NODE];
  wire [`YNK_REG_INDEX_W-1:0] ct_reg = s_ct_word[`YNK_CT_REG];
  wire [31:0] ct_wdata = s_ct_word[`YNK_CT_WDATA];
  wire [`YNK_REG_INDEX_W-1:0] ct_index = {1'b0, ct_reg[`YNK_REG_ACTIVE_BIT-1:0]};
  wire ct_both = ct_reg[`YNK_REG_ACTIVE_BIT];
  wire hit_own = ct_node == node_id;
  wire hit_any = hit_own || (ct_node == `YNK_NODE_ALL);
  wire wr_hit = (ct_op == `YNK_CTOP_WRITE) && hit_any;
  wire rd_hit = (ct_op == `YNK_CTOP_READ) && hit_own;
  wire commit = ct_op == `YNK_CTOP_COMMIT;

  // Shadow and active copies
  reg [`YNK_NR_W-1:0] mem_shadow_reg, mem_active_reg;
  reg [`YNK_NR_W-1:0] dom_shadow_reg, dom_active_reg;
  reg [`YNK_NR_W-1:0] mrsp_shadow_reg, mrsp_active_reg;
  reg [PART_WIDTH-1:0] part_shadow_reg, part_active_reg;
  reg [ADDR_WIDTH-1:0] base_shadow_reg, base_active_reg;
  reg [ADDR_WIDTH-1:0] limit_shadow_reg, limit_active_reg;
  reg [NUM_CTRL-1:0] ctrl_en_shadow_reg, ctrl_en_active_reg;
  reg [MEMBER_WIDTH-1:0] member_shadow_reg, member_active_reg;
  reg [31:0] token_shadow_reg, token_active_reg;
  reg [31:0] timeouts_shadow_reg, timeouts_active_reg;
  reg [TCTRL_WIDTH-1:0] tctrl_shadow_reg, tctrl_active_reg;
  reg [RANGE_WIDTH-1:0] range_ne_shadow_reg, range_ne_active_reg;
  reg [RANGE_WIDTH-1:0] range_sw_shadow_reg, range_sw_active_reg;

  // Immediate registers and state
  reg drain_exclude_reg;
  reg [31:0] link_cfg_reg;
  reg [15:0] arb_cfg_reg;
  reg [3:0] epoch_reg;
  reg tile_rst_prev_reg;
  reg isolated_prev_reg;
  wire isolated = (links_present != 4'd0) && ((rt_link_failed & links_present) == links_present);
  reg evt_valid_reg;
  reg [`YNK_EVT_CODE_W-1:0] evt_code_reg;
  reg [`YNK_EVT_DATA_W-1:0] evt_data_reg;
  reg [LOST_WIDTH-1:0] evt_lost_reg;

  // Address words, padded to 64 bits
  wire [63:0] base_shadow_wide = {{(64 - ADDR_WIDTH) {1'b0}}, base_shadow_reg};
  wire [63:0] base_active_wide = {{(64 - ADDR_WIDTH) {1'b0}}, base_active_reg};
  wire [63:0] limit_shadow_wide = {{(64 - ADDR_WIDTH) {1'b0}}, limit_shadow_reg};
  wire [63:0] limit_active_wide = {{(64 - ADDR_WIDTH) {1'b0}}, limit_active_reg};
  wire [63:0] base_write_lo = {base_shadow_wide[63:32], ct_wdata};
  wire [63:0] base_write_hi = {ct_wdata, base_shadow_wide[31:0]};
  wire [63:0] limit_write_lo = {limit_shadow_wide[63:32], ct_wdata};
  wire [63:0] limit_write_hi = {ct_wdata, limit_shadow_wide[31:0]};
  wire [63:0] member_write_lo = {member_shadow_reg[63:32], ct_wdata};
  wire [63:0] member_write_hi = {ct_wdata, member_shadow_reg[31:0]};
  wire unused_address_bits = ^{
    base_write_lo[63:ADDR_WIDTH],
    base_write_hi[63:ADDR_WIDTH],
    limit_write_lo[63:ADDR_WIDTH],
    limit_write_hi[63:ADDR_WIDTH]
  };
  wire [63:0] member_valid = (TILES >= 64) ? {64{1'b1}} : ((64'd1 << TILES) - 64'd1);
  wire [RANGE_WIDTH-1:0] range_write = {ct_wdata[`YNK_TRR_SECOND], ct_wdata[`YNK_TRR_FIRST]};

  // Tree number table, one entry per tile, bytes of absent tiles read zero
  wire [`YNK_REG_INDEX_W-1:0] num_offset = ct_index - `YNK_R_TREE_NUM0;
  wire num_hit = (ct_index >= `YNK_R_TREE_NUM0) &&
      (ct_index < `YNK_R_TREE_NUM0 + `YNK_TREE_NUM_REGS);
  wire [3:0] num_word = num_offset[3:0];
  wire unused_num_bits = ^num_offset[`YNK_REG_INDEX_W-1:4];
  wire num_write = wr_hit && num_hit;
  wire [NUM_SLOTS*`YNK_TN_STRIDE-1:0] num_shadow_bytes;
  wire [NUM_SLOTS*`YNK_TN_STRIDE-1:0] num_active_bytes;

  genvar slot;
  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_num
      localparam integer WORD = slot / `YNK_TN_PER_REG;
      localparam integer LANE = (slot % `YNK_TN_PER_REG) * `YNK_TN_STRIDE;

      if (slot < TILES) begin : g_entry
        reg [NUM_W-1:0] shadow_reg;
        reg [NUM_W-1:0] active_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            shadow_reg <= {NUM_W{1'b0}};
            active_reg <= {NUM_W{1'b0}};
          end else begin
            if (commit) active_reg <= shadow_reg;
            if (num_write && (num_word == WORD[3:0])) begin
              shadow_reg <= ct_wdata[LANE+:NUM_W];
              if (ct_both) active_reg <= ct_wdata[LANE+:NUM_W];
            end
          end
        end

        assign num_shadow_bytes[slot*`YNK_TN_STRIDE+:`YNK_TN_STRIDE] = {2'd0, shadow_reg};
        assign num_active_bytes[slot*`YNK_TN_STRIDE+:`YNK_TN_STRIDE] = {2'd0, active_reg};
      end else begin : g_absent
        assign num_shadow_bytes[slot*`YNK_TN_STRIDE+:`YNK_TN_STRIDE] = {`YNK_TN_STRIDE{1'b0}};
        assign num_active_bytes[slot*`YNK_TN_STRIDE+:`YNK_TN_STRIDE] = {`YNK_TN_STRIDE{1'b0}};
      end
    end
  endgenerate

  wire [31:0] num_shadow_word = num_shadow_bytes[num_word*32+:32];
  wire [31:0] num_active_word = num_active_bytes[num_word*32+:32];

  // Look up destination numbers for the tile NI from the active table
  assign tni_req_num = num_active_bytes[tni_req_tile*`YNK_TN_STRIDE+:NUM_W];
  assign tni_rsp_num = num_active_bytes[tni_rsp_tile*`YNK_TN_STRIDE+:NUM_W];

  // Configuration registers
  always @(posedge clk) begin
    if (!rst_n) begin
      mem_shadow_reg <= xy_route;
      mem_active_reg <= xy_route;
      dom_shadow_reg <= xy_route;
      dom_active_reg <= xy_route;
      mrsp_shadow_reg <= xy_route;
      mrsp_active_reg <= xy_route;
      part_shadow_reg <= default_part;
      part_active_reg <= default_part;
      base_shadow_reg <= {ADDR_WIDTH{1'b0}};
      base_active_reg <= {ADDR_WIDTH{1'b0}};
      limit_shadow_reg <= {ADDR_WIDTH{1'b1}};
      limit_active_reg <= {ADDR_WIDTH{1'b1}};
      ctrl_en_shadow_reg <= {NUM_CTRL{1'b1}};
      ctrl_en_active_reg <= {NUM_CTRL{1'b1}};
      member_shadow_reg <= member_valid;
      member_active_reg <= member_valid;
      token_shadow_reg <= 32'd0;
      token_active_reg <= 32'd0;
      timeouts_shadow_reg <= TIMEOUTS_RESET;
      timeouts_active_reg <= TIMEOUTS_RESET;
      tctrl_shadow_reg <= {TCTRL_WIDTH{1'b0}};
      tctrl_active_reg <= {TCTRL_WIDTH{1'b0}};
      range_ne_shadow_reg <= {RANGE_WIDTH{1'b0}};
      range_ne_active_reg <= {RANGE_WIDTH{1'b0}};
      range_sw_shadow_reg <= {RANGE_WIDTH{1'b0}};
      range_sw_active_reg <= {RANGE_WIDTH{1'b0}};
      drain_exclude_reg <= 1'b0;
      link_cfg_reg <= LINK_CFG_RESET;
      arb_cfg_reg <= ARB_CFG_RESET;
    end else begin
      // Copy shadow to active on commit
      if (commit) begin
        mem_active_reg <= mem_shadow_reg;
        dom_active_reg <= dom_shadow_reg;
        mrsp_active_reg <= mrsp_shadow_reg;
        part_active_reg <= part_shadow_reg;
        base_active_reg <= base_shadow_reg;
        limit_active_reg <= limit_shadow_reg;
        ctrl_en_active_reg <= ctrl_en_shadow_reg;
        member_active_reg <= member_shadow_reg;
        token_active_reg <= token_shadow_reg;
        timeouts_active_reg <= timeouts_shadow_reg;
        tctrl_active_reg <= tctrl_shadow_reg;
        range_ne_active_reg <= range_ne_shadow_reg;
        range_sw_active_reg <= range_sw_shadow_reg;
      end

      // Write one register, both copies when the active bit is set
      if (wr_hit) begin
        case (ct_index)
          `YNK_R_MEM_ROUTE: begin
            mem_shadow_reg <= ct_wdata[`YNK_NR_W-1:0];
            if (ct_both) mem_active_reg <= ct_wdata[`YNK_NR_W-1:0];
          end
          `YNK_R_DOM_ROUTE: begin
            dom_shadow_reg <= ct_wdata[`YNK_NR_W-1:0];
            if (ct_both) dom_active_reg <= ct_wdata[`YNK_NR_W-1:0];
          end
          `YNK_R_MRSP_ROUTE: begin
            mrsp_shadow_reg <= ct_wdata[`YNK_NR_W-1:0];
            if (ct_both) mrsp_active_reg <= ct_wdata[`YNK_NR_W-1:0];
          end
          `YNK_R_PART: begin
            part_shadow_reg <= ct_wdata[PART_WIDTH-1:0];
            if (ct_both) part_active_reg <= ct_wdata[PART_WIDTH-1:0];
          end
          `YNK_R_NODE_CTRL: drain_exclude_reg <= ct_wdata[0];
          `YNK_R_WIN_BASE_LO: begin
            base_shadow_reg <= base_write_lo[ADDR_WIDTH-1:0];
            if (ct_both) base_active_reg <= base_write_lo[ADDR_WIDTH-1:0];
          end
          `YNK_R_WIN_BASE_HI: begin
            base_shadow_reg <= base_write_hi[ADDR_WIDTH-1:0];
            if (ct_both) base_active_reg <= base_write_hi[ADDR_WIDTH-1:0];
          end
          `YNK_R_WIN_LIMIT_LO: begin
            limit_shadow_reg <= limit_write_lo[ADDR_WIDTH-1:0];
            if (ct_both) limit_active_reg <= limit_write_lo[ADDR_WIDTH-1:0];
          end
          `YNK_R_WIN_LIMIT_HI: begin
            limit_shadow_reg <= limit_write_hi[ADDR_WIDTH-1:0];
            if (ct_both) limit_active_reg <= limit_write_hi[ADDR_WIDTH-1:0];
          end
          `YNK_R_CTRL_EN: begin
            ctrl_en_shadow_reg <= ct_wdata[NUM_CTRL-1:0];
            if (ct_both) ctrl_en_active_reg <= ct_wdata[NUM_CTRL-1:0];
          end
          `YNK_R_MEMBER_LO: begin
            member_shadow_reg <= member_write_lo & member_valid;
            if (ct_both) member_active_reg <= member_write_lo & member_valid;
          end
          `YNK_R_MEMBER_HI: begin
            member_shadow_reg <= member_write_hi & member_valid;
            if (ct_both) member_active_reg <= member_write_hi & member_valid;
          end
          `YNK_R_TOKEN: begin
            token_shadow_reg <= ct_wdata;
            if (ct_both) token_active_reg <= ct_wdata;
          end
          `YNK_R_LINK_CFG: link_cfg_reg <= ct_wdata;
          `YNK_R_ARB_CFG: arb_cfg_reg <= ct_wdata[15:0];
          `YNK_R_TIMEOUTS: begin
            timeouts_shadow_reg <= ct_wdata;
            if (ct_both) timeouts_active_reg <= ct_wdata;
          end
          `YNK_R_TREE_CTRL: begin
            tctrl_shadow_reg <= ct_wdata[TCTRL_WIDTH-1:0];
            if (ct_both) tctrl_active_reg <= ct_wdata[TCTRL_WIDTH-1:0];
          end
          `YNK_R_TREE_RANGE_NE: begin
            range_ne_shadow_reg <= range_write;
            if (ct_both) range_ne_active_reg <= range_write;
          end
          `YNK_R_TREE_RANGE_SW: begin
            range_sw_shadow_reg <= range_write;
            if (ct_both) range_sw_active_reg <= range_write;
          end
          default: ;
        endcase
      end

      // Exclude a router once every link it has is failed
      if (isolated && !isolated_prev_reg) drain_exclude_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) isolated_prev_reg <= 1'b0;
    else isolated_prev_reg <= isolated;
  end

  // Advance the reset epoch on each tile NI reset. The detector is reset to an NI in reset,
  // because the tile sets its NI reset register only one cycle into rst_n, and a one-cycle
  // rst_n would otherwise count as a tile NI reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= 4'd0;
      tile_rst_prev_reg <= 1'b0;
    end else begin
      tile_rst_prev_reg <= tile_rst_n;
      if (tile_rst_prev_reg && !tile_rst_n) epoch_reg <= epoch_reg + 4'd1;
    end
  end

  // Capture events, router first
  wire rd_event = rd_hit && (ct_index == `YNK_R_EVENT) && !ct_both;
  wire rd_lost = rd_hit && (ct_index == `YNK_R_EVENT_LOST) && !ct_both;
  wire evt_slot_free = !evt_valid_reg || rd_event;
  wire evt_take_rt = rt_evt_valid && evt_slot_free;
  assign rt_evt_ready = evt_slot_free;
  wire evt_take_tni = tni_evt_valid && evt_slot_free && !rt_evt_valid;
  // Router events wait for the slot, tile NI events are counted when they miss it
  wire tni_dropped = tni_evt_valid && !evt_take_tni;
  wire [2:0] lost_add = {2'd0, tni_dropped} + {2'd0, tni_evt_lost} + {2'd0, rt_evt_lost};
  wire [LOST_WIDTH:0] lost_sum = (rd_lost ? {(LOST_WIDTH + 1) {1'b0}} : {1'b0, evt_lost_reg}) +
      {{(LOST_WIDTH - 2) {1'b0}}, lost_add};

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_valid_reg <= 1'b0;
      evt_code_reg  <= `YNK_EVT_NONE;
      evt_data_reg  <= {`YNK_EVT_DATA_W{1'b0}};
      evt_lost_reg  <= {LOST_WIDTH{1'b0}};
    end else begin
      if (evt_take_rt) begin
        evt_valid_reg <= 1'b1;
        evt_code_reg  <= rt_evt_code;
        evt_data_reg  <= rt_evt_data;
      end else if (evt_take_tni) begin
        evt_valid_reg <= 1'b1;
        evt_code_reg  <= tni_evt_code;
        evt_data_reg  <= tni_evt_data;
      end else if (rd_event) begin
        evt_valid_reg <= 1'b0;
        evt_code_reg  <= `YNK_EVT_NONE;
        evt_data_reg  <= {`YNK_EVT_DATA_W{1'b0}};
      end

      // Saturate the lost count
      evt_lost_reg <= lost_sum[LOST_WIDTH] ? {LOST_WIDTH{1'b1}} : lost_sum[LOST_WIDTH-1:0];
    end
  end

  // Status word
  wire [`YNK_NUM_VC-1:0] idle_both = rt_idle & tni_idle;
  wire [31:0] status_word = {
    17'd0, epoch_reg, idle_both, fuse, !tile_rst_n || fuse, rt_link_failed
  };
  wire [31:0] event_word = {3'd0, evt_data_reg, evt_code_reg, evt_valid_reg};

  // Read mux
  wire [RANGE_WIDTH-1:0] range_ne_pick = ct_both ? range_ne_active_reg : range_ne_shadow_reg;
  wire [RANGE_WIDTH-1:0] range_sw_pick = ct_both ? range_sw_active_reg : range_sw_shadow_reg;
  wire [31:0] range_ne_word = {
    4'd0, range_ne_pick[RANGE_WIDTH-1:`YNK_TR_W], 4'd0, range_ne_pick[`YNK_TR_W-1:0]
  };
  wire [31:0] range_sw_word = {
    4'd0, range_sw_pick[RANGE_WIDTH-1:`YNK_TR_W], 4'd0, range_sw_pick[`YNK_TR_W-1:0]
  };

  reg [31:0] rd_word;
  always @(*) begin
    rd_word = 32'd0;
    case (ct_index)
      `YNK_R_MEM_ROUTE: rd_word[`YNK_NR_W-1:0] = ct_both ? mem_active_reg : mem_shadow_reg;
      `YNK_R_DOM_ROUTE: rd_word[`YNK_NR_W-1:0] = ct_both ? dom_active_reg : dom_shadow_reg;
      `YNK_R_PART: rd_word[PART_WIDTH-1:0] = ct_both ? part_active_reg : part_shadow_reg;
      `YNK_R_NODE_CTRL: rd_word[0] = drain_exclude_reg;
      `YNK_R_WIN_BASE_LO: rd_word = ct_both ? base_active_wide[31:0] : base_shadow_wide[31:0];
      `YNK_R_WIN_BASE_HI: rd_word = ct_both ? base_active_wide[63:32] : base_shadow_wide[63:32];
      `YNK_R_WIN_LIMIT_LO: rd_word = ct_both ? limit_active_wide[31:0] : limit_shadow_wide[31:0];
      `YNK_R_WIN_LIMIT_HI: rd_word = ct_both ? limit_active_wide[63:32] : limit_shadow_wide[63:32];
      `YNK_R_CTRL_EN: rd_word[NUM_CTRL-1:0] = ct_both ? ctrl_en_active_reg : ctrl_en_shadow_reg;
      `YNK_R_MEMBER_LO: rd_word = ct_both ? member_active_reg[31:0] : member_shadow_reg[31:0];
      `YNK_R_MEMBER_HI: rd_word = ct_both ? member_active_reg[63:32] : member_shadow_reg[63:32];
      `YNK_R_TOKEN: rd_word = ct_both ? token_active_reg : token_shadow_reg;
      `YNK_R_LINK_CFG: rd_word = link_cfg_reg;
      `YNK_R_ARB_CFG: rd_word[15:0] = arb_cfg_reg;
      `YNK_R_TIMEOUTS: rd_word = ct_both ? timeouts_active_reg : timeouts_shadow_reg;
      `YNK_R_STATUS: rd_word = status_word;
      `YNK_R_EVENT: rd_word = event_word;
      `YNK_R_EVENT_LOST: rd_word[LOST_WIDTH-1:0] = evt_lost_reg;
      `YNK_R_MRSP_ROUTE: rd_word[`YNK_NR_W-1:0] = ct_both ? mrsp_active_reg : mrsp_shadow_reg;
      `YNK_R_TREE_CTRL: rd_word[TCTRL_WIDTH-1:0] = ct_both ? tctrl_active_reg : tctrl_shadow_reg;
      `YNK_R_TREE_RANGE_NE: rd_word = range_ne_word;
      `YNK_R_TREE_RANGE_SW: rd_word = range_sw_word;
      default: rd_word = num_hit ? (ct_both ? num_active_word : num_shadow_word) : 32'd0;
    endcase
  end

  // Answer reads and own writes once
  always @(posedge clk) begin
    if (!rst_n) begin
      m_rd_valid <= 1'b0;
      m_rd_data  <= 32'd0;
      idle_out   <= {`YNK_NUM_VC{1'b0}};
    end else begin
      m_rd_valid <= rd_hit || wr_hit;
      m_rd_data  <= rd_hit ? rd_word : 32'd0;
      idle_out   <= idle_both | {`YNK_NUM_VC{drain_exclude_reg}};
    end
  end

  // Exported configuration
  wire member_out = part_active_reg[PART_MEMBER_BIT] && !part_active_reg[PART_TRANSIT_BIT] && !fuse;
  assign rt_cfg_route = {
    range_sw_active_reg,
    range_ne_active_reg,
    tctrl_active_reg[`YNK_TC_NUM],
    tctrl_active_reg[`YNK_TC_PARENT],
    tctrl_active_reg[`YNK_TC_MODE],
    mrsp_active_reg,
    part_active_reg[PART_TREE_LSB+:4],
    member_out,
    part_active_reg[PART_ID_LSB+:4],
    dom_active_reg,
    mem_active_reg
  };
  assign rt_cfg_link = {arb_cfg_reg, link_cfg_reg};
  assign rt_drain_exclude = drain_exclude_reg;
  assign evt_pending = evt_valid_reg;
  assign tni_part = part_active_reg[PART_ID_LSB+:4];
  assign tni_win_base = base_active_reg;
  assign tni_win_limit = limit_active_reg;
  assign tni_ctrl_en = ctrl_en_active_reg;
  assign tni_member = member_active_reg[TILES-1:0];
  assign tni_token = token_active_reg;
  assign tni_timeouts = timeouts_active_reg;
  assign tni_epoch = epoch_reg;
  assign tni_transit = part_active_reg[PART_TRANSIT_BIT];

endmodule
