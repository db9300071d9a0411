// Lookahead route compute and drop checks
`include "ynk_defs.vh"

/* verilator lint_off UNUSEDSIGNAL */  // bundles and head fields are read in part
module ynk_route_compute #(
    parameter NUM_PORTS = 5,
    parameter HAS_M     = 0,
    parameter LA_FIXED  = -1
) (
    input wire [              `YNK_PORT_WIDTH-1:0] in_port,
    input wire [                 `YNK_COORD_W-1:0] coord_x,
    input wire [                 `YNK_COORD_W-1:0] coord_y,
    input wire [                    `YNK_RX_W-1:0] own_export,
    input wire [`YNK_NUM_MESH_PORTS*`YNK_RX_W-1:0] nbr_export,
    input wire [               `YNK_RF_CTRL_W-1:0] head_ctrl,

    // Unicast result
    output wire [`YNK_PORT_WIDTH-1:0] out_port,
    output wire [`YNK_PORT_WIDTH-1:0] la_next,
    output reg                        drop,
    output reg  [`YNK_EVT_CODE_W-1:0] drop_code,
    output reg  [                2:0] drop_reason,

    // Broadcast result
    output wire                       bcast,
    output wire [      NUM_PORTS-1:0] bcast_set,
    output wire                       bcast_trim,
    output wire [`YNK_EVT_CODE_W-1:0] bcast_trim_code
);

  localparam NUM_MESH = `YNK_NUM_MESH_PORTS;
  localparam RX_W = `YNK_RX_W;
  localparam NR_W = `YNK_NR_W;

  // Drop reasons carried in the event detail
  localparam [2:0] REASON_NONE = 3'd0;
  localparam [2:0] REASON_BAD_PORT = 3'd1;
  localparam [2:0] REASON_UTURN = 3'd2;
  localparam [2:0] REASON_CONN = 3'd3;
  localparam [2:0] REASON_PART = 3'd4;
  localparam [2:0] REASON_NEXT_NONE = 3'd5;
  localparam [2:0] REASON_NEXT_UTURN = 3'd6;

  // Unpack head fields
  wire [ `YNK_CLS_WIDTH-1:0] cls = head_ctrl[`YNK_RF_CLS];
  wire [   `YNK_COORD_W-1:0] dst_x = head_ctrl[`YNK_RF_DST_X];
  wire [   `YNK_COORD_W-1:0] dst_y = head_ctrl[`YNK_RF_DST_Y];
  wire                       dst_m = head_ctrl[`YNK_RF_DST_M];
  wire [   `YNK_COORD_W-1:0] src_x = head_ctrl[`YNK_RF_SRC_X];
  wire [   `YNK_COORD_W-1:0] src_y = head_ctrl[`YNK_RF_SRC_Y];
  wire [                3:0] part = head_ctrl[`YNK_RF_PART];
  // A non-negative LA_FIXED evaluates the head as if it named that port
  localparam integer LA_FIXED_INT = (LA_FIXED < 0) ? 0 : LA_FIXED;
  localparam [`YNK_PORT_WIDTH-1:0] LA_FIXED_CODE = LA_FIXED_INT[`YNK_PORT_WIDTH-1:0];
  wire [`YNK_PORT_WIDTH-1:0] la_port = (LA_FIXED < 0) ? head_ctrl[`YNK_RF_LA_PORT] : LA_FIXED_CODE;
  wire [    `YNK_TNUM_W-1:0] dst_num = head_ctrl[`YNK_RF_DST_NUM];

  wire                       memory_net = (cls == `YNK_CLS_M_REQ) || (cls == `YNK_CLS_M_RSP);
  wire                       rsp_net = cls == `YNK_CLS_M_RSP;

  assign bcast = head_ctrl[`YNK_RF_BCAST] && (cls == `YNK_CLS_C_SNP);
  assign out_port = la_port;

  // Pick the own bundle, C already masked by failed links
  wire [        NR_W-1:0] own_mem = rsp_net ? own_export[`YNK_RX_MRSP] : own_export[`YNK_RX_MEM];
  wire [        NR_W-1:0] own_net = memory_net ? own_mem : own_export[`YNK_RX_DOM];
  wire [             3:0] own_conn = own_net[`YNK_NR_C];
  wire [        NR_W-1:0] dom_net = own_export[`YNK_RX_DOM];
  wire [             3:0] dom_conn = dom_net[`YNK_NR_C];
  wire [             3:0] tree = own_export[`YNK_RX_TREE];
  wire                    member = own_export[`YNK_RX_MEMBER];

  // Select the neighbour on the lookahead port
  wire                    la_mesh = la_port < NUM_MESH;
  wire [             1:0] la_dir = la_port[1:0];
  wire [        RX_W-1:0] nbr = nbr_export[la_dir*RX_W+:RX_W];

  // Split the memory network by class before the network select. The class
  // decode runs beside the lookahead-port decode, so only one 2:1 level is added.
  wire [        NR_W-1:0] nbr_mem = rsp_net ? nbr[`YNK_RX_MRSP] : nbr[`YNK_RX_MEM];
  wire [        NR_W-1:0] nbr_net = memory_net ? nbr_mem : nbr[`YNK_RX_DOM];

  reg  [`YNK_COORD_W-1:0] nbr_x;
  reg  [`YNK_COORD_W-1:0] nbr_y;
  always @(*) begin
    nbr_x = coord_x;
    nbr_y = coord_y;
    case (la_port)
      `YNK_PORT_N: nbr_y = coord_y + 1'b1;
      `YNK_PORT_S: nbr_y = coord_y - 1'b1;
      `YNK_PORT_E: nbr_x = coord_x + 1'b1;
      `YNK_PORT_W: nbr_x = coord_x - 1'b1;
      default: ;
    endcase
  end

  // Compute the port at the next router, by LBDR or by tree
  wire [`YNK_PORT_WIDTH-1:0] lbdr_port;
  wire lbdr_valid;
  ynk_lbdr u_lbdr (
      .cur_x     (nbr_x),
      .cur_y     (nbr_y),
      .dst_x     (dst_x),
      .dst_y     (dst_y),
      .dst_m     (dst_m),
      .route     (nbr_net),
      .port      (lbdr_port),
      .port_valid(lbdr_valid)
  );

  wire [`YNK_PORT_WIDTH-1:0] tree_port;
  wire tree_valid;
  ynk_tree_route u_tree (
      .dst_num   (dst_num),
      .own_num   (nbr[`YNK_RX_TNUM]),
      .parent    (nbr[`YNK_RX_TPARENT]),
      .ranges    (nbr[`YNK_RX_TRANGE]),
      .conn      (nbr_net[`YNK_NR_C]),
      .port      (tree_port),
      .port_valid(tree_valid)
  );

  wire next_tree = !memory_net && nbr[`YNK_RX_TMODE];
  wire [`YNK_PORT_WIDTH-1:0] next_port = next_tree ? tree_port : lbdr_port;
  wire next_valid = next_tree ? tree_valid : lbdr_valid;

  assign la_next = la_mesh ? next_port : la_port;

  // Check unicast drops, first failing check wins
  wire [`YNK_PORT_WIDTH-1:0] back_port = {1'b0, la_dir ^ 2'd2};
  wire bad_port = (la_port == `YNK_PORT_NONE) || (la_port == 3'd6) ||
      ((la_port == `YNK_PORT_M) && (HAS_M == 0));
  wire uturn = la_mesh && (la_port == in_port);
  wire conn_clear = la_mesh && !own_conn[la_dir];
  wire part_mismatch = la_mesh && !memory_net && (nbr[`YNK_RX_PART] != part);
  wire next_none = la_mesh && !next_valid;
  wire next_uturn = la_mesh && next_valid && (next_port == back_port);
  wire own_tree = !memory_net && own_export[`YNK_RX_TMODE];
  wire dest_mismatch = own_tree && (la_port == `YNK_PORT_L) &&
      ((dst_x != coord_x) || (dst_y != coord_y));

  always @(*) begin
    drop = 1'b1;
    drop_code = `YNK_EVT_NOPORT_DROP;
    if (bad_port) begin
      drop_reason = REASON_BAD_PORT;
    end else if (uturn) begin
      drop_reason = REASON_UTURN;
    end else if (conn_clear) begin
      drop_code   = `YNK_EVT_CONN_DROP;
      drop_reason = REASON_CONN;
    end else if (part_mismatch) begin
      drop_code   = `YNK_EVT_PART_DROP;
      drop_reason = REASON_PART;
    end else if (next_none) begin
      drop_reason = REASON_NEXT_NONE;
    end else if (next_uturn) begin
      drop_reason = REASON_NEXT_UTURN;
    end else if (dest_mismatch) begin
      drop_code   = `YNK_EVT_DEST_DROP;
      drop_reason = REASON_NONE;
    end else begin
      drop = 1'b0;
      drop_code = `YNK_EVT_NONE;
      drop_reason = REASON_NONE;
    end
  end

  // Build the broadcast set from the own tree bits
  wire [NUM_MESH-1:0] part_equal;
  genvar dir;
  generate
    for (dir = 0; dir < NUM_MESH; dir = dir + 1) begin : g_part
      wire [RX_W-1:0] dir_export = nbr_export[dir*RX_W+:RX_W];
      assign part_equal[dir] = dir_export[`YNK_RX_PART] == part;
    end
  endgenerate

  wire [NUM_MESH-1:0] not_input = ~(4'b0001 << in_port);
  wire [NUM_MESH-1:0] tree_out = tree & not_input;
  wire [NUM_MESH-1:0] mesh_set = tree_out & dom_conn & part_equal;
  wire own_source = (src_x == coord_x) && (src_y == coord_y);
  wire local_copy = member && !own_source;

  generate
    if (NUM_PORTS > `YNK_PORT_M) begin : g_set_m
      assign bcast_set = {1'b0, local_copy, mesh_set};
    end else begin : g_set
      assign bcast_set = {local_copy, mesh_set};
    end
  endgenerate

  // Flag tree edges lost to a failed link or a partition boundary
  wire [NUM_MESH-1:0] trim_conn = tree_out & ~dom_conn;
  wire [NUM_MESH-1:0] trim_part = tree_out & dom_conn & ~part_equal;
  assign bcast_trim = (|trim_conn) || (|trim_part);

  // Report PART_DROP when ports are trimmed for both reasons. A copy that
  // would leave its partition is the graver fault, and a failed link that
  // clears a C bit logs its own LINK_FAIL.
  assign bcast_trim_code = (|trim_part) ? `YNK_EVT_PART_DROP : `YNK_EVT_CONN_DROP;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
