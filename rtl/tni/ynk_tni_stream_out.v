// Coherence stream egress
`include "ynk_defs.vh"

module ynk_tni_stream_out #(
    parameter FLIT_WIDTH = `YNK_FLIT_WIDTH,
    parameter DATA_WIDTH = `YNK_DATA_WIDTH,
    parameter MESH_X     = `YNK_MESH_X,
    parameter MESH_Y     = `YNK_MESH_Y,
    parameter ACK_SPLIT  = 0,
    parameter LOCAL      = 0
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [         `YNK_COORD_W-1:0] coord_x,
    input  wire [         `YNK_COORD_W-1:0] coord_y,
    // Flits from the eject buffer
    input  wire                             s_valid,
    output wire                             s_ready,
    input  wire [`YNK_RF_W(FLIT_WIDTH)-1:0] s_flit,
    input  wire                             s_cut,
    // Header-only messages made in this NI
    input  wire                             s_local_valid,
    output wire                             s_local_ready,
    input  wire [           `YNK_TID_W-1:0] s_local_tid,
    input  wire [          `YNK_TILE_W-1:0] s_local_tdest,
    input  wire [         `YNK_TUSER_W-1:0] s_local_tuser,
    // Tile stream
    output wire                             m_tvalid,
    input  wire                             m_tready,
    output wire [           DATA_WIDTH-1:0] m_tdata,
    output wire [         DATA_WIDTH/8-1:0] m_tkeep,
    output wire                             m_tlast,
    output wire [           `YNK_TID_W-1:0] m_tid,
    output wire [          `YNK_TILE_W-1:0] m_tdest,
    output wire [         `YNK_TUSER_W-1:0] m_tuser,
    // Snoop acks toward the broadcast unit
    output wire                             m_ack_valid,
    output wire [           `YNK_TID_W-1:0] m_ack_tag,
    output wire [          `YNK_TILE_W-1:0] m_ack_src,
    output wire                             evt_valid,
    output wire [      `YNK_EVT_DATA_W-1:0] evt_data
);

  localparam KEEP_W = DATA_WIDTH / 8;
  localparam X_W = $clog2(MESH_X);
  localparam Y_W = $clog2(MESH_Y);
  localparam TILE_IDX_W = X_W + Y_W;

  // Message state
  reg                               in_msg_reg;
  reg                               sink_reg;
  reg                               second_beat_reg;
  reg                               prefer_local_reg;
  reg  [            `YNK_TID_W-1:0] hdr_tid_reg;
  reg  [          `YNK_TUSER_W-1:0] hdr_tuser_reg;
  reg  [           `YNK_TILE_W-1:0] hdr_src_reg;
  reg  [                KEEP_W-1:0] hdr_keep0_reg;
  reg  [                KEEP_W-1:0] hdr_keep1_reg;
  reg  [        `YNK_CLS_WIDTH-1:0] hdr_cls_reg;
  reg                               cut_pending_reg;

  // Output register
  reg                               out_valid_reg;
  reg  [            DATA_WIDTH-1:0] out_data_reg;
  reg  [                KEEP_W-1:0] out_keep_reg;
  reg                               out_last_reg;
  reg  [            `YNK_TID_W-1:0] out_tid_reg;
  reg  [           `YNK_TILE_W-1:0] out_tdest_reg;
  reg  [          `YNK_TUSER_W-1:0] out_tuser_reg;

  wire [            FLIT_WIDTH-1:0] payload;
  wire                              flit_head;
  wire                              flit_tail;
  wire                              flit_err;
  wire                              flit_ack;
  wire [           `YNK_TILE_W-1:0] flit_src;
  wire [            TILE_IDX_W-1:0] src_tile;
  wire [            TILE_IDX_W-1:0] own_tile;
  wire [`YNK_TILE_W+TILE_IDX_W-1:0] src_tile_wide;
  wire [`YNK_TILE_W+TILE_IDX_W-1:0] own_tile_wide;
  wire [          `YNK_COORD_W-1:0] src_x;
  wire [          `YNK_COORD_W-1:0] src_y;
  wire [                      31:0] hdr_keep0;
  wire [                      31:0] hdr_keep1;

  wire                              out_free;
  wire                              pick_local;
  wire                              local_take;
  wire                              hdr_store;
  wire                              flit_to_tile;
  wire                              flit_sunk;
  wire                              flit_take;
  wire                              beat_load;
  wire                              cut_close;
  wire                              cut_beat;

  reg  [            DATA_WIDTH-1:0] beat_data;
  reg  [                KEEP_W-1:0] beat_keep;
  reg                               beat_last;
  reg  [            `YNK_TID_W-1:0] beat_tid;
  reg  [           `YNK_TILE_W-1:0] beat_tdest;
  reg  [          `YNK_TUSER_W-1:0] beat_tuser;

  // Decode the flit at the head of the eject buffer
  assign payload = s_flit[`YNK_RF_CTRL_W+:FLIT_WIDTH];
  assign flit_head = s_flit[`YNK_RF_HEAD];
  assign flit_tail = s_flit[`YNK_RF_TAIL];
  assign flit_err = s_flit[`YNK_RF_ERR];
  assign flit_ack = (ACK_SPLIT != 0) && flit_head && (payload[`YNK_HC_OP] == `YNK_OP_SNOOP_ACK);
  assign src_x = s_flit[`YNK_RF_SRC_X];
  assign src_y = s_flit[`YNK_RF_SRC_Y];
  assign src_tile = {src_y[Y_W-1:0], src_x[X_W-1:0]};
  assign own_tile = {coord_y[Y_W-1:0], coord_x[X_W-1:0]};
  assign src_tile_wide = {{`YNK_TILE_W{1'b0}}, src_tile};
  assign own_tile_wide = {{`YNK_TILE_W{1'b0}}, own_tile};
  assign flit_src = src_tile_wide[`YNK_TILE_W-1:0];

  wire unused_flit_bits = ^{
    s_flit[`YNK_RF_DST_NUM],
    s_flit[`YNK_RF_LA_PORT],
    s_flit[`YNK_RF_BCAST],
    s_flit[`YNK_RF_PART],
    s_flit[`YNK_RF_DST_M],
    s_flit[`YNK_RF_DST_Y],
    s_flit[`YNK_RF_DST_X],
    src_tile_wide[`YNK_TILE_W+TILE_IDX_W-1:`YNK_TILE_W],
    own_tile_wide[`YNK_TILE_W+TILE_IDX_W-1:`YNK_TILE_W],
    coord_x,
    coord_y,
    src_x,
    src_y
  };
  assign hdr_keep0 = payload[`YNK_HC_KEEP0];
  assign hdr_keep1 = payload[`YNK_HC_KEEP1];

  // Close a message cut short by drain exclude ahead of anything else
  assign out_free = !out_valid_reg || m_tready;
  assign cut_beat = cut_pending_reg && in_msg_reg && !sink_reg;
  assign cut_close = cut_pending_reg && (out_free || !cut_beat);

  // Insert local messages between network messages
  assign pick_local = (LOCAL != 0) && s_local_valid && !in_msg_reg && !cut_pending_reg &&
      (prefer_local_reg || !s_valid);
  assign local_take = pick_local && out_free;
  assign s_local_ready = local_take;

  // Sink acks and heads with data, which make no beat
  assign hdr_store = flit_head && !flit_tail && !flit_ack;
  assign flit_sunk = flit_ack || (!flit_head && sink_reg) || hdr_store;
  assign flit_to_tile = !flit_sunk;
  assign flit_take = s_valid && !pick_local && !cut_pending_reg && (flit_sunk || out_free);
  assign s_ready = flit_take;
  assign beat_load = local_take || (flit_take && flit_to_tile) || (cut_close && cut_beat);

  always @(*) begin
    beat_data  = {DATA_WIDTH{1'b0}};
    beat_keep  = {KEEP_W{1'b0}};
    beat_last  = 1'b1;
    beat_tid   = hdr_tid_reg;
    beat_tdest = hdr_src_reg;
    beat_tuser = hdr_tuser_reg;
    if (cut_pending_reg) begin
      beat_tuser[`YNK_TUSER_ERR] = 1'b1;
    end else if (pick_local) begin
      beat_tid   = s_local_tid;
      beat_tdest = s_local_tdest;
      beat_tuser = s_local_tuser;
    end else if (flit_head) begin
      beat_tid   = payload[`YNK_HC_TID];
      beat_tdest = flit_src;
      beat_tuser = payload[`YNK_HC_TUSER];
    end else if (!flit_err) begin
      beat_data = payload[DATA_WIDTH-1:0];
      beat_keep = second_beat_reg ? hdr_keep1_reg : hdr_keep0_reg;
      beat_last = flit_tail;
    end
    if (!pick_local && !cut_pending_reg && flit_err) begin
      beat_tuser[`YNK_TUSER_ERR] = 1'b1;
    end
  end

  // Load the output register
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_last_reg  <= 1'b0;
    end else if (out_free) begin
      out_valid_reg <= beat_load;
      out_last_reg  <= beat_last;
    end
  end

  always @(posedge clk) begin
    if (out_free && beat_load) begin
      out_data_reg  <= beat_data;
      out_keep_reg  <= beat_keep;
      out_tid_reg   <= beat_tid;
      out_tdest_reg <= beat_tdest;
      out_tuser_reg <= beat_tuser;
    end
  end

  // Keep the header of the message under way
  always @(posedge clk) begin
    if (flit_take && hdr_store) begin
      hdr_tid_reg   <= payload[`YNK_HC_TID];
      hdr_tuser_reg <= payload[`YNK_HC_TUSER];
      hdr_src_reg   <= flit_src;
      hdr_keep0_reg <= hdr_keep0[KEEP_W-1:0];
      hdr_keep1_reg <= hdr_keep1[KEEP_W-1:0];
      hdr_cls_reg   <= s_flit[`YNK_RF_CLS];
    end
  end

  // Track message boundaries
  always @(posedge clk) begin
    if (!rst_n) begin
      in_msg_reg       <= 1'b0;
      sink_reg         <= 1'b0;
      second_beat_reg  <= 1'b0;
      prefer_local_reg <= 1'b0;
      cut_pending_reg  <= 1'b0;
    end else begin
      if (s_cut) begin
        cut_pending_reg <= 1'b1;
      end else if (cut_close) begin
        cut_pending_reg <= 1'b0;
      end
      if (cut_close) begin
        in_msg_reg <= 1'b0;
        sink_reg   <= 1'b0;
      end else if (flit_take) begin
        if (flit_tail || flit_err) begin
          in_msg_reg <= 1'b0;
          sink_reg   <= 1'b0;
        end else if (flit_head) begin
          in_msg_reg      <= 1'b1;
          sink_reg        <= flit_ack;
          second_beat_reg <= 1'b0;
        end else begin
          second_beat_reg <= 1'b1;
        end
      end
      if (local_take) begin
        prefer_local_reg <= 1'b0;
      end else if (flit_take && flit_to_tile && beat_last) begin
        prefer_local_reg <= 1'b1;
      end
    end
  end

  // Valid and last are masked in the first reset cycle, before their flops clear
  assign m_tvalid = out_valid_reg && rst_n;
  assign m_tdata = out_data_reg;
  assign m_tkeep = out_keep_reg;
  assign m_tlast = out_last_reg && rst_n;
  assign m_tid = out_tid_reg;
  assign m_tdest = out_tdest_reg;
  assign m_tuser = out_tuser_reg;

  assign m_ack_valid = flit_take && flit_ack;
  assign m_ack_tag = payload[`YNK_HC_TID];
  assign m_ack_src = flit_src;

  // Log truncated packets
  assign evt_valid = (flit_take && flit_err) || (cut_close && in_msg_reg);
  assign evt_data = cut_pending_reg ?
      {6'd0, own_tile_wide[`YNK_TILE_W-1:0], hdr_src_reg, `YNK_PORT_L, hdr_cls_reg} :
      {6'd0, own_tile_wide[`YNK_TILE_W-1:0], flit_src, `YNK_PORT_L, s_flit[`YNK_RF_CLS]};

endmodule
