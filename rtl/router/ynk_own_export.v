// Own routing bundle
`include "ynk_defs.vh"

module ynk_own_export (
    input  wire [          `YNK_RX_W-1:0] cfg_route,
    input  wire [`YNK_NUM_MESH_PORTS-1:0] link_up,
    input  wire                           tile_ni_reset,
    output reg  [          `YNK_RX_W-1:0] own_export
);

  localparam NR_W = `YNK_NR_W;

  // Clear the C bits of links that are down, and the member bit while the tile NI is in reset
  wire [NR_W-1:0] mem_route = cfg_route[`YNK_RX_MEM];
  wire [NR_W-1:0] dom_route = cfg_route[`YNK_RX_DOM];
  wire [NR_W-1:0] mrsp_route = cfg_route[`YNK_RX_MRSP];

  always @(*) begin
    own_export = cfg_route;
    own_export[`YNK_RX_MEM] = {mem_route[NR_W-1:4], mem_route[`YNK_NR_C] & link_up};
    own_export[`YNK_RX_DOM] = {dom_route[NR_W-1:4], dom_route[`YNK_NR_C] & link_up};
    own_export[`YNK_RX_MRSP] = {mrsp_route[NR_W-1:4], mrsp_route[`YNK_NR_C] & link_up};
    own_export[`YNK_RX_MEMBER] = cfg_route[`YNK_RX_MEMBER] && !tile_ni_reset;
  end

endmodule
