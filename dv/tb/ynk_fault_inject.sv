// Fault injection for the top-level testbench
`include "ynk_defs.vh"

// Instance paths of the design, the only place the testbench names them
`define YNK_FAULT_MESH ynk_tb_top.dut
`define YNK_FAULT_LINK(y, x, d) `YNK_FAULT_MESH.u_links.g_row[y].g_col[x].g_dir[d].g_link
`define YNK_FAULT_TILE(y, x) ynk_tb_top.dut.g_row[y].g_col[x].u_tile
`define YNK_FAULT_XNI(k) ynk_tb_top.dut.g_ctrl[k].u_target_ni

package ynk_fault_pkg;
  // Link faults, per router and output direction: the flit channel from the router and the
  // sideband channel that carries the neighbour's words back to it
  bit flit_kill[64][4];
  bit flit_corrupt[64][4];
  bit sb_freeze[64][4];
  bit sb_garble[64][4];
  int corrupt_spacing = 12;
  int corrupted[64][4];
  longint corrupt_cycle[64][4];

  // Router faults: the L and M outputs toward its NIs fall silent
  bit port_kill[64];

  // Target NI cut: once armed, the M output stops in the first cycle in which the target NI
  // holds part of a request packet, and the cycle is recorded
  bit xni_cut_arm[8];
  longint xni_cut_at[8] = '{default: -1};
  bit xni_open[8];

  // Partition of every router for the link watch, and what the watch saw
  bit part_watch;
  int part_map[64];
  longint part_heads;
  int part_escapes;

  // Interrupt pin and the cycle it last rose
  bit irq_level;
  longint irq_rise_cycle = -1;
  longint cycle;

  // Memory response heads between an M input and an L output, keyed by source and destination
  // router as {src_y, src_x, dst_y, dst_x}, three bits each. A stream of one key is delivered
  // in order, so each ejection takes the oldest injection of its key.
  bit rsp_watch;
  longint rsp_injected[int][$];
  longint rsp_latency[int][$];
  longint rsp_ejected_at[int][$];
  int rsp_unmatched;

  // Domain heads handed to tile NIs, as the cycle, the node ID {y, x} of the router and the
  // head's partition and source node
  bit eject_watch;
  longint eject_cycle[$];
  int eject_node[$];
  int eject_part[$];
  int eject_source[$];

  // Snoop heads leaving routers on mesh ports 0 to 3 and the L port (4), and snoop acks
  // handed to the snooper's NI, each at its first sight. Routers and tiles are node IDs
  // {y, x} and tags are 12 bits, so a tag seen again after 256 snoops of its source is
  // taken for the first one. The keys are built by snoop_key and ack_key.
  bit snoop_watch;
  longint snoop_out[int];
  bit ack_watch;
  longint ack_seen[int];

  function automatic int snoop_key(int router, int port, int source, int tag);
    return ((router * 8 + port) * 64 + source) * 4096 + tag;
  endfunction

  function automatic int ack_key(int snooper, int member, int tag);
    return (snooper * 64 + member) * 4096 + tag;
  endfunction

  function automatic void snoop_left(int router, int port, int source, int tag, longint at);
    int key = snoop_key(router, port, source, tag);
    if (!snoop_out.exists(key)) snoop_out[key] = at;
  endfunction

  function automatic int rsp_key(int src_x, int src_y, int dst_x, int dst_y);
    return (((src_y * 8 + src_x) * 8 + dst_y) * 8) + dst_x;
  endfunction

  function automatic void rsp_in(int key, longint at);
    rsp_injected[key].push_back(at);
  endfunction

  function automatic void rsp_out(int key, longint at);
    if (!rsp_injected.exists(key) || rsp_injected[key].size() == 0) begin
      rsp_unmatched++;
      return;
    end
    rsp_latency[key].push_back(at - rsp_injected[key].pop_front());
    rsp_ejected_at[key].push_back(at);
  endfunction

  function automatic void rsp_clear();
    rsp_injected.delete();
    rsp_latency.delete();
    rsp_ejected_at.delete();
    rsp_unmatched = 0;
  endfunction
endpackage

// Router port probe for the latency and partition checks
module ynk_port_probe #(
    parameter int FLIT_WIDTH = `YNK_FLIT_WIDTH,
    parameter int HAS_M = 0
) (
    input logic clk,
    input logic [`YNK_COORD_W-1:0] coord_x,
    input logic [`YNK_COORD_W-1:0] coord_y,
    input logic s_mp_valid,
    input logic [`YNK_RF_W(FLIT_WIDTH)-1:0] s_mp_flit,
    input logic m_l_valid,
    input logic [`YNK_RF_W(FLIT_WIDTH)-1:0] m_l_flit,
    input logic l_ni_reset
);
  wire l_head = m_l_valid && !l_ni_reset && m_l_flit[`YNK_RF_HEAD];
  wire [`YNK_CLS_WIDTH-1:0] l_cls = m_l_flit[`YNK_RF_CLS];
  wire [`YNK_HC_W-1:0] l_header = m_l_flit[`YNK_RF_CTRL_W+:`YNK_HC_W];
  wire [5:0] l_node = {coord_y, coord_x};
  wire [5:0] l_source = {m_l_flit[`YNK_RF_SRC_Y], m_l_flit[`YNK_RF_SRC_X]};

  // Time each memory response head from its M input to its L output
  always @(posedge clk) begin
    if (ynk_fault_pkg::rsp_watch) begin
      if (HAS_M != 0 && s_mp_valid && s_mp_flit[`YNK_RF_HEAD] &&
          s_mp_flit[`YNK_RF_CLS] == `YNK_CLS_M_RSP) begin
        ynk_fault_pkg::rsp_in(ynk_fault_pkg::rsp_key(int'(coord_x), int'(coord_y),
                                                     int'(s_mp_flit[`YNK_RF_DST_X]),
                                                     int'(s_mp_flit[`YNK_RF_DST_Y])),
                              ynk_fault_pkg::cycle);
      end
      if (l_head && l_cls == `YNK_CLS_M_RSP) begin
        ynk_fault_pkg::rsp_out(ynk_fault_pkg::rsp_key(int'(m_l_flit[`YNK_RF_SRC_X]),
                                                      int'(m_l_flit[`YNK_RF_SRC_Y]),
                                                      int'(coord_x), int'(coord_y)),
                               ynk_fault_pkg::cycle);
      end
    end
  end

  // Note snoop copies and snoop acks handed to the tile NI
  always @(posedge clk) begin
    if (ynk_fault_pkg::snoop_watch && l_head && l_cls == `YNK_CLS_C_SNP)
      ynk_fault_pkg::snoop_left(int'(l_node), 4, int'(l_source),
                                int'(l_header[`YNK_HC_SNP_TAG] & 16'hfff), ynk_fault_pkg::cycle);
    if (ynk_fault_pkg::ack_watch && l_head && l_cls == `YNK_CLS_C_RSP &&
        l_header[`YNK_HC_OP] == `YNK_OP_SNOOP_ACK)
      ynk_fault_pkg::ack_seen[ynk_fault_pkg::ack_key(
          int'(l_node), int'(l_source), int'(l_header[`YNK_HC_TID] & 16'hfff)
      )] = ynk_fault_pkg::cycle;
  end

  // Note every domain head that a tile NI takes
  always @(posedge clk) begin
    if (ynk_fault_pkg::eject_watch && l_head && l_cls <= `YNK_CLS_C_RSP) begin
      ynk_fault_pkg::eject_cycle.push_back(ynk_fault_pkg::cycle);
      ynk_fault_pkg::eject_node.push_back(int'(coord_y) * 8 + int'(coord_x));
      ynk_fault_pkg::eject_part.push_back(int'(m_l_flit[`YNK_RF_PART]));
      ynk_fault_pkg::eject_source.push_back(int'(m_l_flit[`YNK_RF_SRC_Y]) * 8 +
                                            int'(m_l_flit[`YNK_RF_SRC_X]));
    end
  end
endmodule

module ynk_fault_inject #(
    parameter int MESH_X = 8,
    parameter int MESH_Y = 8
) (
    input logic clk,
    input logic irq
);
  localparam int LinkW = `YNK_LF_W(`YNK_FLIT_WIDTH);
  localparam int SbW = `YNK_SB_W;
  localparam int Ctrls = MESH_Y;
  localparam int RouteW = `YNK_RF_W(`YNK_FLIT_WIDTH);

  // Track the interrupt pin
  always @(posedge clk) begin
    ynk_fault_pkg::cycle <= ynk_fault_pkg::cycle + 1;
    if (irq && !ynk_fault_pkg::irq_level) ynk_fault_pkg::irq_rise_cycle <= ynk_fault_pkg::cycle;
    ynk_fault_pkg::irq_level <= irq;
  end

  genvar y, x, d;
  generate
    for (y = 0; y < MESH_Y; y++) begin : g_row
      for (x = 0; x < MESH_X; x++) begin : g_col
        localparam int Tile = y * MESH_X + x;

        // Silence the router's L and M outputs, its NIs then see neither flits nor credits.
        // The L port is forced on the tile's nets, because the router and the tile NI can be
        // hierarchical blocks that the testbench cannot reach into.
        always @(negedge clk) begin
          if (ynk_fault_pkg::port_kill[Tile]) begin
            force `YNK_FAULT_TILE(y, x).l_out_valid = 1'b0;
            force `YNK_FAULT_TILE(y, x).l_in_credit = '0;
          end
        end

        for (d = 0; d < 4; d++) begin : g_dir
          if ((d == `YNK_DIR_N && y < MESH_Y - 1) || (d == `YNK_DIR_E && x < MESH_X - 1) ||
              (d == `YNK_DIR_S && y > 0) || (d == `YNK_DIR_W && x > 0)) begin : g_link
            logic kill;
            logic corrupt;
            logic freeze;
            logic garble;
            logic [SbW-1:0] held;
            int gap;
            wire [LinkW-1:0] flit = `YNK_FAULT_LINK(y, x, d).u_flit_channel.s_data;
            wire [SbW-1:0] side = `YNK_FAULT_LINK(y, x, d).u_sb_channel.s_data;
            localparam int Next = (d == `YNK_DIR_N) ? Tile + MESH_X :
                (d == `YNK_DIR_E) ? Tile + 1 : (d == `YNK_DIR_S) ? Tile - MESH_X : Tile - 1;
            wire [`YNK_RF_CTRL_W-1:0] route = flit[`YNK_LF_RF_LSB+:`YNK_RF_CTRL_W];
            wire [`YNK_CLS_WIDTH-1:0] route_cls = route[`YNK_RF_CLS];
            wire [3:0] route_part = route[`YNK_RF_PART];
            wire [2:0] route_src_x = route[`YNK_RF_SRC_X];
            wire [2:0] route_src_y = route[`YNK_RF_SRC_Y];
            wire [`YNK_HC_W-1:0] header = flit[`YNK_LF_RF_LSB+`YNK_RF_CTRL_W+:`YNK_HC_W];

            // Damage a data flit that is not a head, then let a few pass so the replay closes
            // the episode and the next damage opens a new one
            wire hit = corrupt && flit[`YNK_LF_VALID] &&
                !flit[`YNK_LF_RF_LSB+`YNK_RF_HEAD] && gap == 0;
            wire [LinkW-1:0] flit_out = kill ? '0 : hit ? flit ^ (LinkW'(1) << 6) : flit;
            wire [SbW-1:0] side_out = freeze ? held :
                garble ? side ^ (SbW'(1) << (SbW - 1)) : side;

            always @(negedge clk) begin
              kill <= ynk_fault_pkg::flit_kill[Tile][d];
              corrupt <= ynk_fault_pkg::flit_corrupt[Tile][d];
              freeze <= ynk_fault_pkg::sb_freeze[Tile][d];
              garble <= ynk_fault_pkg::sb_garble[Tile][d];
            end

            // Check every domain head against the partitions of both ends and of its source
            always @(posedge clk) begin
              if (ynk_fault_pkg::part_watch && flit[`YNK_LF_VALID] && !flit[`YNK_LF_HB] &&
                  route[`YNK_RF_HEAD] && route_cls <= `YNK_CLS_C_RSP) begin
                int source;
                source = int'(route_src_y) * MESH_X + int'(route_src_x);
                ynk_fault_pkg::part_heads++;
                if (int'(route_part) != ynk_fault_pkg::part_map[Tile] ||
                    int'(route_part) != ynk_fault_pkg::part_map[Next] ||
                    source >= MESH_X * MESH_Y ||
                    int'(route_part) != ynk_fault_pkg::part_map[source]) begin
                  ynk_fault_pkg::part_escapes++;
                  if (ynk_fault_pkg::part_escapes <= 10)
                    $display("[%0d] escape: class %0d head of partition %0d from tile %0d crossed from router %0d (partition %0d) to %0d (partition %0d)",
                             ynk_fault_pkg::cycle, route_cls, route_part, source, Tile,
                             ynk_fault_pkg::part_map[Tile], Next, ynk_fault_pkg::part_map[Next]);
                end
              end
            end

            // Note the first crossing of every snoop head, replays aside
            always @(posedge clk) begin
              if (ynk_fault_pkg::snoop_watch && flit[`YNK_LF_VALID] && !flit[`YNK_LF_HB] &&
                  route[`YNK_RF_HEAD] && route_cls == `YNK_CLS_C_SNP)
                ynk_fault_pkg::snoop_left(y * 8 + x, d, int'({route_src_y, route_src_x}),
                                          int'(header[`YNK_HC_SNP_TAG] & 16'hfff),
                                          ynk_fault_pkg::cycle);
            end

            always @(posedge clk) begin
              if (!freeze) held <= side;
              if (hit) begin
                gap <= ynk_fault_pkg::corrupt_spacing;
                ynk_fault_pkg::corrupted[Tile][d]++;
                ynk_fault_pkg::corrupt_cycle[Tile][d] = ynk_fault_pkg::cycle;
              end else if (flit[`YNK_LF_VALID] && gap != 0) begin
                gap <= gap - 1;
              end
            end

            initial begin
              kill = 0;
              corrupt = 0;
              freeze = 0;
              garble = 0;
              gap = 0;
              force `YNK_FAULT_LINK(y, x, d).u_flit_channel.m_data = flit_out;
              force `YNK_FAULT_LINK(y, x, d).u_sb_channel.m_data = side_out;
            end
          end
        end
      end
    end

    // Target NIs behind a dead router see nothing either
    for (y = 0; y < Ctrls; y++) begin : g_ctrl
      localparam int Tile = (y < Ctrls / 2) ? (2 * y + 1) * MESH_X : (2 * (y - Ctrls / 2) + 1) *
          MESH_X + MESH_X - 1;
      wire xni_valid = `YNK_FAULT_XNI(y).s_rtr_valid;
      wire [RouteW-1:0] xni_flit = `YNK_FAULT_XNI(y).s_rtr_flit;

      // Follow the request packet the target NI is taking
      always @(posedge clk) begin
        if (xni_valid && xni_flit[`YNK_RF_CLS] == `YNK_CLS_M_REQ)
          ynk_fault_pkg::xni_open[y] <= !xni_flit[`YNK_RF_TAIL];
      end

      always @(negedge clk) begin
        if (ynk_fault_pkg::xni_cut_arm[y] && ynk_fault_pkg::xni_open[y]) begin
          ynk_fault_pkg::xni_cut_arm[y] = 0;
          ynk_fault_pkg::xni_cut_at[y] = ynk_fault_pkg::cycle;
          force `YNK_FAULT_XNI(y).s_rtr_valid = 1'b0;
          force `YNK_FAULT_XNI(y).s_rtr_credit = '0;
        end
        if (ynk_fault_pkg::port_kill[Tile]) begin
          force `YNK_FAULT_XNI(y).s_rtr_valid = 1'b0;
          force `YNK_FAULT_XNI(y).s_rtr_credit = '0;
        end
      end
    end
  endgenerate
endmodule

bind ynk_tb_top ynk_fault_inject #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y)
) u_fault_inject (
    .clk(clk),
    .irq(irq)
);

bind ynk_router ynk_port_probe #(
    .FLIT_WIDTH(FLIT_WIDTH),
    .HAS_M(HAS_M)
) u_port_probe (
    .clk(clk),
    .coord_x(coord_x),
    .coord_y(coord_y),
    .s_mp_valid(s_mp_valid),
    .s_mp_flit(s_mp_flit),
    .m_l_valid(m_l_valid),
    .m_l_flit(m_l_flit),
    .l_ni_reset(l_ni_reset)
);
