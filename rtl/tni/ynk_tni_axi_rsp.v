// Memory response intake
`include "ynk_defs.vh"

module ynk_tni_axi_rsp #(
    parameter FLIT_WIDTH  = `YNK_FLIT_WIDTH,
    parameter MESH_X      = `YNK_MESH_X,
    parameter MESH_Y      = `YNK_MESH_Y,
    parameter TNI_ENTRIES = `YNK_TNI_ENTRIES,
    parameter ENTRY_W     = 6,
    parameter CTRL_W      = `YNK_COORD_W,
    parameter HALF_W      = 256,
    parameter RF_W        = `YNK_RF_W(FLIT_WIDTH)
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    input wire [`YNK_COORD_W-1:0] coord_x,
    input wire [`YNK_COORD_W-1:0] coord_y,
    input wire [             3:0] cfg_epoch,

    // M_RSP flits
    input  wire            s_mrsp_valid,
    output wire            s_mrsp_ready,
    input  wire [RF_W-1:0] s_mrsp_flit,
    input  wire            s_mrsp_cut,

    // Entry lookup by tag
    output wire [ENTRY_W-1:0] lookup_entry,
    output wire [        3:0] lookup_gen,
    input  wire               lookup_sent,
    input  wire [        1:0] lookup_halves,

    // Entry updates
    output reg                act_valid,
    output reg  [        1:0] act_kind,
    output wire [ENTRY_W-1:0] act_entry,
    output reg  [        1:0] act_resp,
    output reg                act_resp_we,
    output wire [ CTRL_W-1:0] act_ctrl,

    // Read data into the entry RAM
    output wire               ram_wr_en,
    output wire [ENTRY_W-1:0] ram_wr_entry,
    output wire               ram_wr_high,
    output wire [ HALF_W-1:0] ram_wr_data,

    // Dropped response
    output reg                        stale_valid,
    output wire [`YNK_EVT_DATA_W-1:0] stale_data,
    output wire                       trunc_valid,

    output wire idle
);

  localparam [1:0] ACT_RECV = 2'd0;
  localparam [1:0] ACT_DONE = 2'd1;
  localparam [1:0] ACT_RETRY = 2'd2;
  localparam [1:0] ACT_GRANT = 2'd3;
  localparam integer HALF_CTRL_INT = MESH_Y / 2;
  localparam [CTRL_W-1:0] HALF_CTRL = HALF_CTRL_INT[CTRL_W-1:0];

  // Input register. Responses are held back only while a cut packet is closed.
  reg             in_valid_reg;
  reg  [RF_W-1:0] in_flit_reg;
  reg             cut_pending_reg;
  wire            in_take = s_mrsp_valid && init_done && !cut_pending_reg;

  assign s_mrsp_ready = init_done && !cut_pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= in_take;
    end
  end

  always @(posedge clk) begin
    if (in_take) begin
      in_flit_reg <= s_mrsp_flit;
    end
  end

  // Fields of the registered flit
  /* verilator lint_off UNUSEDSIGNAL */  // route fields that only routers read
  wire [`YNK_RF_CTRL_W-1:0] ctrl = in_flit_reg[`YNK_RF_CTRL_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FLIT_WIDTH-1:0] payload = in_flit_reg[`YNK_RF_CTRL_W+:FLIT_WIDTH];
  wire is_head = ctrl[`YNK_RF_HEAD];
  wire is_tail = ctrl[`YNK_RF_TAIL];
  wire is_trunc = ctrl[`YNK_RF_ERR];
  wire [`YNK_COORD_W-1:0] src_x = ctrl[`YNK_RF_SRC_X];
  wire [`YNK_COORD_W-1:0] src_y = ctrl[`YNK_RF_SRC_Y];
  wire [3:0] op = payload[`YNK_HM_OP];
  wire [3:0] epoch = payload[`YNK_HM_EPOCH];
  wire [1:0] resp = payload[`YNK_HM_RESP];
  wire head_valid = in_valid_reg && is_head;
  wire [5:0] tag = payload[`YNK_HM_TAG];
  wire tag_in_range = {26'd0, tag} < TNI_ENTRIES;
  wire tag_ok = tag_in_range && lookup_sent && (epoch == cfg_epoch);
  reg [ENTRY_W-1:0] tag_entry;
  integer bit_index;

  always @(*) begin
    for (bit_index = 0; bit_index < ENTRY_W; bit_index = bit_index + 1) begin
      tag_entry[bit_index] = tag[bit_index];
    end
  end

  assign lookup_entry = tag_entry;
  assign lookup_gen   = payload[`YNK_HM_GEN];

  // Packet context for the data flits
  reg                context_active_reg;
  reg                context_ok_reg;
  reg  [ENTRY_W-1:0] context_entry_reg;
  reg  [        1:0] context_halves_reg;
  reg                context_second_reg;

  wire               data_valid = in_valid_reg && !is_head;
  wire               data_ok = data_valid && context_ok_reg;

  // Close a packet cut short by drain exclude once its last flit has been taken in
  wire               cut_close = cut_pending_reg && !in_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cut_pending_reg <= 1'b0;
    end else if (s_mrsp_cut) begin
      cut_pending_reg <= 1'b1;
    end else if (cut_close) begin
      cut_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      context_active_reg <= 1'b0;
      context_ok_reg     <= 1'b0;
      context_second_reg <= 1'b0;
    end else if (cut_close) begin
      context_active_reg <= 1'b0;
      context_ok_reg     <= 1'b0;
    end else if (head_valid) begin
      context_active_reg <= !is_tail;
      context_ok_reg     <= !is_tail && tag_ok && (op == `YNK_OP_RDATA);
      context_second_reg <= 1'b0;
    end else if (data_valid) begin
      context_active_reg <= !is_tail;
      context_ok_reg     <= context_ok_reg && !is_tail;
      context_second_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (head_valid) begin
      context_entry_reg  <= lookup_entry;
      context_halves_reg <= lookup_halves;
    end
  end

  // Write each data flit into its half
  assign ram_wr_en = data_ok;
  assign ram_wr_entry = context_entry_reg;
  assign ram_wr_high = (context_halves_reg == 2'b11) ? context_second_reg : context_halves_reg[1];
  assign ram_wr_data = payload[HALF_W-1:0];

  // Updates for the table
  reg [ENTRY_W-1:0] act_entry_pick;

  always @(*) begin
    act_valid = 1'b0;
    act_kind = ACT_DONE;
    act_resp = resp;
    act_resp_we = 1'b0;
    act_entry_pick = lookup_entry;
    stale_valid = 1'b0;
    if (head_valid) begin
      case (op)
        `YNK_OP_RDATA, `YNK_OP_WACK: begin
          act_valid = tag_ok;
          act_kind = (is_tail || (op == `YNK_OP_WACK)) ? ACT_DONE : ACT_RECV;
          act_resp_we = 1'b1;
          if (is_trunc) begin
            act_resp = `YNK_RESP_SLVERR;
          end
          stale_valid = !tag_ok;
        end
        `YNK_OP_RETRY: begin
          act_valid = tag_ok;
          act_kind = ACT_RETRY;
          stale_valid = !tag_ok;
        end
        `YNK_OP_GRANT: begin
          act_valid = 1'b1;
          act_kind  = ACT_GRANT;
        end
        default: begin
          stale_valid = 1'b1;
        end
      endcase
    end else if (data_ok && is_tail) begin
      act_valid = 1'b1;
      act_kind = ACT_DONE;
      act_entry_pick = context_entry_reg;
      if (is_trunc) begin
        act_resp = `YNK_RESP_SLVERR;
        act_resp_we = 1'b1;
      end
    end else if (cut_close && context_ok_reg) begin
      act_valid = 1'b1;
      act_kind = ACT_DONE;
      act_entry_pick = context_entry_reg;
      act_resp = `YNK_RESP_SLVERR;
      act_resp_we = 1'b1;
    end
  end

  // Log a packet that ends in an error tail or is closed here after a cut
  assign trunc_valid = (in_valid_reg && is_tail && is_trunc) || (cut_close && context_active_reg);

  assign act_entry = act_entry_pick;

  // Controller that sent a grant, from its coordinates
  assign act_ctrl = (src_x != {`YNK_COORD_W{1'b0}}) ? HALF_CTRL + (src_y >> 1) : (src_y >> 1);

  // Event record of a dropped response
  wire [`YNK_TILE_W-1:0] src_tile = src_y * MESH_X[`YNK_TILE_W-1:0] + {3'd0, src_x};
  wire [`YNK_TILE_W-1:0] own_tile = coord_y * MESH_X[`YNK_TILE_W-1:0] + {3'd0, coord_x};
  reg [`YNK_EVT_DATA_W-1:0] stale_record;
  wire [ENTRY_W+5:0] context_entry_wide = {6'd0, context_entry_reg};
  wire unused_entry_high = ^context_entry_wide[ENTRY_W+5:6];

  always @(*) begin
    stale_record = {`YNK_EVT_DATA_W{1'b0}};
    stale_record[`YNK_ED_CLS] = `YNK_CLS_M_RSP;
    stale_record[`YNK_ED_PORT] = `YNK_PORT_L;
    stale_record[`YNK_ED_SRC] = src_tile;
    stale_record[`YNK_ED_DST] = own_tile;
    stale_record[`YNK_ED_DETAIL] = head_valid ? tag : context_entry_wide[5:0];
  end

  assign stale_data = stale_record;

  assign idle = !in_valid_reg && !context_active_reg && !cut_pending_reg;

endmodule
