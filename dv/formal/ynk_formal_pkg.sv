// Proof harness helpers
`include "ynk_defs.vh"

package ynk_formal_pkg;

  // Request bundle that an NI registers beside its flit
  function automatic logic [`YNK_NQ_W-1:0] request_of(input logic [`YNK_RF_CTRL_W-1:0] ctrl);
    request_of = {
      ctrl[`YNK_RF_BCAST],
      ctrl[`YNK_RF_TAIL],
      ctrl[`YNK_RF_HEAD],
      6'd1 << ctrl[`YNK_RF_LA_PORT],
      5'd1 << ctrl[`YNK_RF_CLS]
    };
  endfunction

  // Connectivity bit of a mesh port in the network of a class
  function automatic logic conn_set(input logic [`YNK_RX_W-1:0] route,
                                    input logic [`YNK_CLS_WIDTH-1:0] cls, input int dir);
    logic [`YNK_NR_W-1:0] net;
    net = (cls == `YNK_CLS_M_RSP) ? route[`YNK_RX_MRSP] :
        (cls == `YNK_CLS_M_REQ) ? route[`YNK_RX_MEM] : route[`YNK_RX_DOM];
    conn_set = net[dir];
  endfunction

endpackage
