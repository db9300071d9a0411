// Tree-routing output port selection
`include "ynk_defs.vh"

module ynk_tree_route (
    input  wire [                  `YNK_TNUM_W-1:0] dst_num,
    input  wire [                  `YNK_TNUM_W-1:0] own_num,
    input  wire [              `YNK_PORT_WIDTH-1:0] parent,
    input  wire [`YNK_NUM_MESH_PORTS*`YNK_TR_W-1:0] ranges,
    input  wire [          `YNK_NUM_MESH_PORTS-1:0] conn,
    output reg  [              `YNK_PORT_WIDTH-1:0] port,
    output reg                                      port_valid
);

  localparam NUM_MESH = `YNK_NUM_MESH_PORTS;
  localparam TR_W = `YNK_TR_W;

  // Match the number against each child's range
  reg [NUM_MESH-1:0] below;
  always @(*) begin : match
    integer dir;
    for (dir = 0; dir < NUM_MESH; dir = dir + 1) begin
      below[dir] = (dst_num >= ranges[dir*TR_W+:`YNK_TNUM_W]) &&
          (dst_num <= ranges[dir*TR_W+`YNK_TNUM_W+:`YNK_TNUM_W]);
    end
  end

  wire here = dst_num == own_num;
  wire parent_mesh = parent < NUM_MESH;

  // Eject, then descend, then climb
  // A range or parent port with its C bit clear gives no port rather than a
  // detour, because any other port would lead the head away from its subtree.
  always @(*) begin
    port_valid = 1'b1;
    if (here) begin
      port = `YNK_PORT_L;
    end else if (below[`YNK_DIR_N]) begin
      port = `YNK_PORT_N;
      port_valid = conn[`YNK_DIR_N];
    end else if (below[`YNK_DIR_E]) begin
      port = `YNK_PORT_E;
      port_valid = conn[`YNK_DIR_E];
    end else if (below[`YNK_DIR_S]) begin
      port = `YNK_PORT_S;
      port_valid = conn[`YNK_DIR_S];
    end else if (below[`YNK_DIR_W]) begin
      port = `YNK_PORT_W;
      port_valid = conn[`YNK_DIR_W];
    end else if (parent_mesh) begin
      port = parent;
      port_valid = conn[parent[1:0]];
    end else begin
      port = `YNK_PORT_NONE;
      port_valid = 1'b0;
    end
    if (!port_valid) port = `YNK_PORT_NONE;
  end

endmodule
