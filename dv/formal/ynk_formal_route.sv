// Route of a head at the proof router
`include "ynk_defs.vh"

module ynk_formal_route #(
    parameter int IN_PORT = 4
) (
    input logic [                    `YNK_RX_W-1:0] own_export,
    input logic [`YNK_NUM_MESH_PORTS*`YNK_RX_W-1:0] nbr_export,
    input logic [               `YNK_RF_CTRL_W-1:0] head_ctrl,

    output logic [`YNK_PORT_WIDTH-1:0] out_port,
    output logic                       drop,
    output logic                       bcast,
    output logic [                4:0] bcast_set
);

  localparam logic [`YNK_PORT_WIDTH-1:0] PORT_CODE = IN_PORT;

  ynk_route_compute #(
      .NUM_PORTS(5),
      .HAS_M    (0),
      .LA_FIXED (-1)
  ) u_route (
      .in_port        (PORT_CODE),
      .coord_x        (3'd0),
      .coord_y        (3'd0),
      .own_export     (own_export),
      .nbr_export     (nbr_export),
      .head_ctrl      (head_ctrl),
      .out_port       (out_port),
      .la_next        (),
      .drop           (drop),
      .drop_code      (),
      .drop_reason    (),
      .bcast          (bcast),
      .bcast_set      (bcast_set),
      .bcast_trim     (),
      .bcast_trim_code()
  );

endmodule
