// Link transmitter macro of the router
`include "ynk_defs.vh"

// The four transmitters of a router are alike, so one macro serves them all.
// It takes a name of its own because the router run gives that name to the
// transmitters it leaves as black boxes.
module ynk_link_tx_macro #(
    parameter FLIT_WIDTH  = `YNK_FLIT_WIDTH,
    parameter RETRY_DEPTH = `YNK_RETRY_DEPTH
) (
    input wire clk,
    input wire rst_n,
    input wire link_present,
    input wire [`YNK_LC_W-1:0] cfg_link,
    input wire fail_in,

    // ST-stage flit
    input  wire                             s_valid,
    input  wire [`YNK_RF_W(FLIT_WIDTH)-1:0] s_flit,
    output wire [           `YNK_SEQ_W-1:0] tx_free,

    // Link wires
    output wire [`YNK_LF_W(FLIT_WIDTH)-1:0] m_link,
    input  wire [            `YNK_SB_W-1:0] s_sb,

    // Output unit and drain
    output wire [`YNK_NUM_VC*`YNK_SB_CREDIT_CW-1:0] credit_ret,
    output wire [                  `YNK_NUM_VC-1:0] idle,
    output wire                                     link_failed,
    output wire                                     nbr_dead
);

  ynk_link_tx #(
      .FLIT_WIDTH (FLIT_WIDTH),
      .RETRY_DEPTH(RETRY_DEPTH)
  ) u_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_present(link_present),
      .cfg_link    (cfg_link),
      .fail_in     (fail_in),
      .s_valid     (s_valid),
      .s_flit      (s_flit),
      .tx_free     (tx_free),
      .m_link      (m_link),
      .s_sb        (s_sb),
      .credit_ret  (credit_ret),
      .idle        (idle),
      .link_failed (link_failed),
      .nbr_dead    (nbr_dead)
  );

endmodule
