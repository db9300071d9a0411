// Router cover points
`include "ynk_defs.vh"

module ynk_cover_router #(
    parameter int FLIT_WIDTH = `YNK_FLIT_WIDTH,
    parameter int NUM_PORTS  = 5
) (
    input logic clk,
    input logic rst_n,
    input logic [`YNK_NUM_MESH_PORTS-1:0] link_present,
    input logic [NUM_PORTS-1:0] in_valid,
    input logic [NUM_PORTS-1:0] in_accept,
    input logic [NUM_PORTS*`YNK_RF_W(FLIT_WIDTH)-1:0] in_flit,
    input logic [NUM_PORTS-1:0] st_valid,
    input logic [NUM_PORTS-1:0] st_sink,
    input logic [NUM_PORTS*`YNK_RF_W(FLIT_WIDTH)-1:0] xbar_flit,
    input logic [NUM_PORTS-1:0] req_acq
);

  localparam int RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam int NUM_VC = `YNK_NUM_VC;
  localparam int PORT_L = 4;
  localparam int PORT_M = 5;

  // Every class entering and leaving every connected port, one point per
  // port and class, so that the runs add up
  genvar port;
  genvar cls;
  generate
    for (port = 0; port < NUM_PORTS; port++) begin : g_port
      wire used = (port >= `YNK_NUM_MESH_PORTS) || link_present[port];
      wire [RF_W-1:0] flit_in = in_flit[port*RF_W+:RF_W];
      wire [RF_W-1:0] flit_out = xbar_flit[port*RF_W+:RF_W];
      wire enter = in_valid[port] && in_accept[port];
      wire leave = st_valid[port] && !st_sink[port];
      for (cls = 0; cls < NUM_VC; cls++) begin : g_cls
        localparam bit IN_OK = (port == PORT_L) ? (cls != `YNK_CLS_M_RSP) :
            (port == PORT_M) ? (cls == `YNK_CLS_M_RSP) : 1'b1;
        localparam bit OUT_OK = (port == PORT_L) ? (cls != `YNK_CLS_M_REQ) :
            (port == PORT_M) ? (cls == `YNK_CLS_M_REQ) : 1'b1;
        wire enter_cls = enter && (int'(flit_in[`YNK_RF_CLS]) == cls);
        wire leave_cls = leave && (int'(flit_out[`YNK_RF_CLS]) == cls);
        if (NUM_PORTS == 6 && IN_OK) begin : g_in6
          c_router6_class_in :
          cover property (@(posedge clk) disable iff (!rst_n || !used) enter_cls);
        end
        if (NUM_PORTS == 6 && OUT_OK) begin : g_out6
          c_router6_class_out :
          cover property (@(posedge clk) disable iff (!rst_n || !used) leave_cls);
        end
        if (NUM_PORTS == 5 && IN_OK) begin : g_in5
          c_router5_class_in :
          cover property (@(posedge clk) disable iff (!rst_n || !used) enter_cls);
        end
        if (NUM_PORTS == 5 && OUT_OK) begin : g_out5
          c_router5_class_out :
          cover property (@(posedge clk) disable iff (!rst_n || !used) leave_cls);
        end
      end
    end
  endgenerate

  // Two broadcasts asking to acquire in one cycle
  c_router_two_bcast_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(req_acq) >= 2);

endmodule

module ynk_cover_input #(
    parameter int NUM_PORTS = 5,
    parameter int LT_PICK   = 1
) (
    input logic clk,
    input logic rst_n,
    input logic close,
    input logic [`YNK_NUM_VC-1:0] open_reg,
    input logic snoop_head,
    input logic [NUM_PORTS-1:0] snoop_set,
    input logic [NUM_PORTS*`YNK_NUM_VC-1:0] out_pkt_ok,
    input logic [NUM_PORTS*`YNK_NUM_VC-1:0] out_vc_free
);

  // Snoop VC state of every output
  logic [NUM_PORTS-1:0] snoop_credit;
  logic [NUM_PORTS-1:0] snoop_free;
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      snoop_credit[port] = out_pkt_ok[port*`YNK_NUM_VC+`YNK_CLS_C_SNP];
      snoop_free[port]   = out_vc_free[port*`YNK_NUM_VC+`YNK_CLS_C_SNP];
    end
  end

  // Broadcast head waiting for whole-packet credits on part of its set
  c_bcast_held_for_credit :
  cover property (@(posedge clk) disable iff (!rst_n)
      snoop_head && (snoop_set != '0) && ((snoop_set & ~snoop_free) == '0) &&
      ((snoop_set & ~snoop_credit) != '0));

  // Partial packets cut by a failed link or an NI reset
  generate
    if (LT_PICK != 0) begin : g_link
      c_link_fail_open_c_req :
      cover property (@(posedge clk) disable iff (!rst_n) close && open_reg[`YNK_CLS_C_REQ]);
      c_link_fail_open_c_snp :
      cover property (@(posedge clk) disable iff (!rst_n) close && open_reg[`YNK_CLS_C_SNP]);
      c_link_fail_open_c_rsp :
      cover property (@(posedge clk) disable iff (!rst_n) close && open_reg[`YNK_CLS_C_RSP]);
      c_link_fail_open_m_req :
      cover property (@(posedge clk) disable iff (!rst_n) close && open_reg[`YNK_CLS_M_REQ]);
      c_link_fail_open_m_rsp :
      cover property (@(posedge clk) disable iff (!rst_n) close && open_reg[`YNK_CLS_M_RSP]);
    end else begin : g_ni
      c_ni_reset_open_from_ni :
      cover property (@(posedge clk) disable iff (!rst_n) close && (open_reg != '0));
    end
  endgenerate

endmodule

module ynk_cover_output #(
    parameter int OUT_PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic reload,
    input logic [`YNK_NUM_VC-1:0] owner_valid_reg
);

  // NI reset while a packet toward the NI is under way
  generate
    if (OUT_PORT >= `YNK_NUM_MESH_PORTS) begin : g_ni
      c_ni_reset_open_to_ni :
      cover property (@(posedge clk) disable iff (!rst_n) reload && (owner_valid_reg != '0));
    end
  endgenerate

endmodule

bind ynk_router ynk_cover_router #(
    .FLIT_WIDTH(FLIT_WIDTH),
    .NUM_PORTS (NP)
) u_cover_router (
    .clk         (clk),
    .rst_n       (rst_n),
    .link_present(link_present),
    .in_valid    (in_valid),
    .in_accept   (in_accept),
    .in_flit     (in_flit),
    .st_valid    (st_valid),
    .st_sink     (st_sink),
    .xbar_flit   (xbar_flit),
    .req_acq     (req_acq)
);

bind ynk_input_unit ynk_cover_input #(
    .NUM_PORTS(NUM_PORTS),
    .LT_PICK  (LT_PICK)
) u_cover_input (
    .clk        (clk),
    .rst_n      (rst_n),
    .close      (close),
    .open_reg   (open_reg),
    .snoop_head (has_flit[`YNK_CLS_C_SNP] && (mode_reg[`YNK_CLS_C_SNP*MODE_W+:MODE_W] == MODE_IDLE) &&
                 head_ctrl[`YNK_CLS_C_SNP][`YNK_RF_HEAD] && head_ctrl[`YNK_CLS_C_SNP][`YNK_RF_BCAST]),
    .snoop_set  (snoop_set),
    .out_pkt_ok (out_pkt_ok),
    .out_vc_free(out_vc_free)
);

bind ynk_output_unit ynk_cover_output #(
    .OUT_PORT(OUT_PORT)
) u_cover_output (
    .clk            (clk),
    .rst_n          (rst_n),
    .reload         (reload),
    .owner_valid_reg(owner_valid_reg)
);
