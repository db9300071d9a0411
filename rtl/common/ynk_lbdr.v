// LBDR output port selection
`include "ynk_defs.vh"

module ynk_lbdr (
    input  wire [   `YNK_COORD_W-1:0] cur_x,
    input  wire [   `YNK_COORD_W-1:0] cur_y,
    input  wire [   `YNK_COORD_W-1:0] dst_x,
    input  wire [   `YNK_COORD_W-1:0] dst_y,
    input  wire                       dst_m,
    input  wire [      `YNK_NR_W-1:0] route,
    output reg  [`YNK_PORT_WIDTH-1:0] port,
    output reg                        port_valid
);

  wire [3:0] conn = route[`YNK_NR_C];
  wire [7:0] turn = route[`YNK_NR_R];
  wire [`YNK_PORT_WIDTH-1:0] deroute = route[`YNK_NR_DRT];

  // Destination quadrant
  wire go_n = dst_y > cur_y;
  wire go_s = dst_y < cur_y;
  wire go_e = dst_x > cur_x;
  wire go_w = dst_x < cur_x;
  wire here = !go_n && !go_s && !go_e && !go_w;

  // Permitted minimal ports
  wire ok_n = conn[`YNK_DIR_N] &&
      ((go_n && !go_e && !go_w) || (go_n && go_e && turn[`YNK_TURN_NE]) ||
       (go_n && go_w && turn[`YNK_TURN_NW]));
  wire ok_e = conn[`YNK_DIR_E] &&
      ((go_e && !go_n && !go_s) || (go_e && go_n && turn[`YNK_TURN_EN]) ||
       (go_e && go_s && turn[`YNK_TURN_ES]));
  wire ok_s = conn[`YNK_DIR_S] &&
      ((go_s && !go_e && !go_w) || (go_s && go_e && turn[`YNK_TURN_SE]) ||
       (go_s && go_w && turn[`YNK_TURN_SW]));
  wire ok_w = conn[`YNK_DIR_W] &&
      ((go_w && !go_n && !go_s) || (go_w && go_n && turn[`YNK_TURN_WN]) ||
       (go_w && go_s && turn[`YNK_TURN_WS]));

  // Deroute only through a connected mesh port
  wire deroute_ok = (deroute < `YNK_NUM_MESH_PORTS) && conn[deroute[1:0]];

  // Pick X first, then Y, then the deroute
  always @(*) begin
    port_valid = 1'b1;
    if (here) begin
      port = dst_m ? `YNK_PORT_M : `YNK_PORT_L;
    end else if (ok_e) begin
      port = `YNK_PORT_E;
    end else if (ok_w) begin
      port = `YNK_PORT_W;
    end else if (ok_n) begin
      port = `YNK_PORT_N;
    end else if (ok_s) begin
      port = `YNK_PORT_S;
    end else if (deroute_ok) begin
      port = deroute;
    end else begin
      port = `YNK_PORT_NONE;
      port_valid = 1'b0;
    end
  end

endmodule
