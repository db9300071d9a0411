// Input unit macro of one router port
`include "ynk_defs.vh"

// The four mesh inputs share one macro and L and M share another, and a macro
// is found by module name, so YNK_PNR_INPUT names this module after the kind.
module `YNK_PNR_INPUT #(
    parameter FLIT_WIDTH = `YNK_FLIT_WIDTH,
    parameter VC_DEPTH   = `YNK_VC_DEPTH,
    parameter NUM_PORTS  = 6,
    parameter HAS_M      = 1,
    parameter LT_PICK    = 1
) (
    input wire clk,
    input wire rst_n,
    input wire [`YNK_PORT_WIDTH-1:0] in_port,

    // Configuration
    input wire [                 `YNK_COORD_W-1:0] coord_x,
    input wire [                 `YNK_COORD_W-1:0] coord_y,
    input wire [                    `YNK_RX_W-1:0] cfg_route,
    input wire [`YNK_NUM_MESH_PORTS*`YNK_RX_W-1:0] nbr_export,
    input wire [                  `YNK_NUM_VC-1:0] cfg_drain_prio,
    input wire [          `YNK_NUM_MESH_PORTS-1:0] link_present,
    input wire [          `YNK_NUM_MESH_PORTS-1:0] link_failed,
    input wire                                     tile_ni_reset,
    input wire [                 `YNK_STAMP_W-1:0] net_tick,

    // Link traversal
    input wire                      lt_valid,
    input wire [`YNK_RF_CTRL_W-1:0] lt_ctrl,

    // Allocation stage
    input wire                             s_valid,
    input wire [`YNK_RF_W(FLIT_WIDTH)-1:0] s_flit,
    input wire [            `YNK_NQ_W-1:0] s_req,
    input wire                             s_accept,
    input wire                             close,

    // Output state
    input wire [          `YNK_NUM_VC-1:0] vc_aged,
    input wire [          `YNK_NUM_VC-1:0] vc_starve,
    input wire [NUM_PORTS*`YNK_NUM_VC-1:0] out_credit_ok,
    input wire [NUM_PORTS*`YNK_NUM_VC-1:0] out_pkt_ok,
    input wire [NUM_PORTS*`YNK_NUM_VC-1:0] out_vc_free,
    input wire [            NUM_PORTS-1:0] out_tx_ok,

    // Allocator request
    output wire [       NUM_PORTS-1:0] req_out,
    output wire [  `YNK_CLS_WIDTH-1:0] req_cls,
    output wire                        req_spec,
    output wire                        req_acq,
    output wire [       NUM_PORTS-1:0] acq_set,
    output wire                        req_head,
    output wire                        req_tail,
    output wire                        cancel,
    output wire [     `YNK_NUM_VC-1:0] vc_busy,
    output wire [      `YNK_AGE_W-1:0] req_age,
    output wire [      `YNK_AGE_W-1:0] req_crsp_age,
    output wire [`YNK_SNOOP_AGE_W-1:0] req_snoop_age,

    // Allocator grant
    input wire [NUM_PORTS-1:0] gnt_out,
    input wire                 acq_win,

    // Switch traversal
    output wire [`YNK_RF_W(FLIT_WIDTH)-1:0] st_flit,

    // Credit return and status
    output wire                       credit_valid,
    output wire [ `YNK_CLS_WIDTH-1:0] credit_vc,
    output wire                       rx_empty,
    output wire [    `YNK_NUM_VC-1:0] cls_busy,
    output wire                       evt_valid,
    output wire [`YNK_EVT_CODE_W-1:0] evt_code,
    output wire [`YNK_EVT_DATA_W-1:0] evt_data
);

  ynk_input_unit #(
      .FLIT_WIDTH(FLIT_WIDTH),
      .VC_DEPTH  (VC_DEPTH),
      .NUM_PORTS (NUM_PORTS),
      .HAS_M     (HAS_M),
      .LT_PICK   (LT_PICK)
  ) u_input (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_port       (in_port),
      .coord_x       (coord_x),
      .coord_y       (coord_y),
      .cfg_route     (cfg_route),
      .nbr_export    (nbr_export),
      .cfg_drain_prio(cfg_drain_prio),
      .link_present  (link_present),
      .link_failed   (link_failed),
      .tile_ni_reset (tile_ni_reset),
      .net_tick      (net_tick),
      .lt_valid      (lt_valid),
      .lt_ctrl       (lt_ctrl),
      .s_valid       (s_valid),
      .s_flit        (s_flit),
      .s_req         (s_req),
      .s_accept      (s_accept),
      .close         (close),
      .vc_aged       (vc_aged),
      .vc_starve     (vc_starve),
      .out_credit_ok (out_credit_ok),
      .out_pkt_ok    (out_pkt_ok),
      .out_vc_free   (out_vc_free),
      .out_tx_ok     (out_tx_ok),
      .req_out       (req_out),
      .req_cls       (req_cls),
      .req_spec      (req_spec),
      .req_acq       (req_acq),
      .acq_set       (acq_set),
      .req_head      (req_head),
      .req_tail      (req_tail),
      .cancel        (cancel),
      .vc_busy       (vc_busy),
      .req_age       (req_age),
      .req_crsp_age  (req_crsp_age),
      .req_snoop_age (req_snoop_age),
      .gnt_out       (gnt_out),
      .acq_win       (acq_win),
      .st_flit       (st_flit),
      .credit_valid  (credit_valid),
      .credit_vc     (credit_vc),
      .rx_empty      (rx_empty),
      .cls_busy      (cls_busy),
      .evt_valid     (evt_valid),
      .evt_code      (evt_code),
      .evt_data      (evt_data)
  );

endmodule
