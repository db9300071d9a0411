// Mesh links
`include "ynk_defs.vh"

module ynk_mesh_links #(
    parameter MESH_X     = `YNK_MESH_X,
    parameter MESH_Y     = `YNK_MESH_Y,
    parameter FLIT_WIDTH = `YNK_FLIT_WIDTH
) (
    input wire clk,

    // Router link buses, router i direction d at [(i*NUM_DIRS+d)*W +: W]
    /* verilator lint_off UNUSEDSIGNAL */  // outputs that face the die edge are open
    input  wire [MESH_X*MESH_Y*`YNK_NUM_MESH_PORTS*`YNK_LF_W(FLIT_WIDTH)-1:0] s_link_flit,
    input  wire [            MESH_X*MESH_Y*`YNK_NUM_MESH_PORTS*`YNK_SB_W-1:0] s_link_sb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [MESH_X*MESH_Y*`YNK_NUM_MESH_PORTS*`YNK_LF_W(FLIT_WIDTH)-1:0] m_link_flit,
    output wire [            MESH_X*MESH_Y*`YNK_NUM_MESH_PORTS*`YNK_SB_W-1:0] m_link_sb,

    // Exported routing bundles, router i at [i*W +: W]
    input  wire [                    MESH_X*MESH_Y*`YNK_RX_W-1:0] rt_export,
    output wire [MESH_X*MESH_Y*`YNK_NUM_MESH_PORTS*`YNK_RX_W-1:0] nbr_export
);

  localparam NUM_DIRS = `YNK_NUM_MESH_PORTS;
  localparam LF_W = `YNK_LF_W(FLIT_WIDTH);
  localparam SB_W = `YNK_SB_W;
  localparam RX_W = `YNK_RX_W;

  genvar x;
  genvar y;
  genvar dir;
  generate
    for (y = 0; y < MESH_Y; y = y + 1) begin : g_row
      for (x = 0; x < MESH_X; x = x + 1) begin : g_col
        localparam TILE = y * MESH_X + x;

        // Neighbours by port code
        localparam [NUM_DIRS-1:0] PRESENT = {x > 0, y > 0, x < MESH_X - 1, y < MESH_Y - 1};
        localparam NBR_N = (y + 1) * MESH_X + x;
        localparam NBR_E = y * MESH_X + x + 1;
        localparam NBR_S = (y - 1) * MESH_X + x;
        localparam NBR_W = y * MESH_X + x - 1;

        // Build each link from its transmitting end
        for (dir = 0; dir < NUM_DIRS; dir = dir + 1) begin : g_dir
          localparam NBR = (dir == `YNK_DIR_N) ? NBR_N :
              (dir == `YNK_DIR_E) ? NBR_E : (dir == `YNK_DIR_S) ? NBR_S : NBR_W;
          localparam OPPOSITE = (dir + 2) % NUM_DIRS;
          localparam OUT = TILE * NUM_DIRS + dir;
          localparam BACK = NBR * NUM_DIRS + OPPOSITE;

          if (PRESENT[dir]) begin : g_link
            ynk_channel #(
                .WIDTH(LF_W)
            ) u_flit_channel (
                .clk   (clk),
                .s_data(s_link_flit[OUT*LF_W+:LF_W]),
                .m_data(m_link_flit[BACK*LF_W+:LF_W])
            );

            ynk_channel #(
                .WIDTH(SB_W)
            ) u_sb_channel (
                .clk   (clk),
                .s_data(s_link_sb[BACK*SB_W+:SB_W]),
                .m_data(m_link_sb[OUT*SB_W+:SB_W])
            );

            assign nbr_export[OUT*RX_W+:RX_W] = rt_export[NBR*RX_W+:RX_W];
          end else begin : g_edge
            assign m_link_flit[OUT*LF_W+:LF_W] = {LF_W{1'b0}};
            assign m_link_sb[OUT*SB_W+:SB_W]   = {SB_W{1'b0}};
            assign nbr_export[OUT*RX_W+:RX_W]  = {RX_W{1'b0}};
          end
        end
      end
    end
  endgenerate

endmodule
