// Gate-level reset check of the reduced router
`timescale 1ns / 1ps
`include "ynk_defs.vh"

module tb_gate_router;

  parameter int FLIT_WIDTH = 8;
  parameter int RESET_CYCLES = 1;
  parameter int IDLE_CYCLES = 200;

  localparam int NM = `YNK_NUM_MESH_PORTS;
  localparam int NV = `YNK_NUM_VC;
  localparam int RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam int LF_W = `YNK_LF_W(FLIT_WIDTH);
  localparam int SB_W = `YNK_SB_W;
  localparam int RX_W = `YNK_RX_W;

  // Clock and reset
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = !clk;

  // Inputs, held at legal idle values from time 0
  reg [RX_W-1:0] cfg_route = {RX_W{1'b0}};
  reg [`YNK_LC_W-1:0] cfg_link = {8'd16, 8'd16, 8'd32, 8'd64, 8'd64, 8'd8};
  reg [NM*RX_W-1:0] nbr_export = {NM * RX_W{1'b0}};
  reg [NM-1:0] link_present = {NM{1'b1}};
  reg [RF_W-1:0] s_flit = {RF_W{1'b0}};

  // Loop each link back into its own port. Every receiver then sees what a
  // neighbour's transmitter drives after reset, a low valid and a payload that
  // stays unknown until the first heartbeat.
  wire [NM*LF_W-1:0] s_link_flit;
  wire [NM*SB_W-1:0] s_link_sb;

  // Outputs
  wire [RX_W-1:0] rt_export;
  wire [NM*LF_W-1:0] m_link_flit;
  wire [NM*SB_W-1:0] m_link_sb;
  wire [NV-1:0] m_l_credit;
  wire m_l_valid;
  wire [RF_W-1:0] m_l_flit;
  wire l_ni_rx_empty;
  wire [NV-1:0] m_mp_credit;
  wire m_mp_valid;
  wire [RF_W-1:0] m_mp_flit;
  wire mp_ni_rx_empty;
  wire [NV-1:0] idle;
  wire evt_valid;
  wire [`YNK_EVT_CODE_W-1:0] evt_code;
  wire [`YNK_EVT_DATA_W-1:0] evt_data;
  wire evt_lost;
  wire [NM-1:0] link_failed;

  assign s_link_flit = m_link_flit;
  assign s_link_sb   = m_link_sb;

  ynk_router u_router (
      .clk              (clk),
      .rst_n            (rst_n),
      .coord_x          (3'd1),
      .coord_y          (3'd1),
      .cfg_route        (cfg_route),
      .cfg_link         (cfg_link),
      .cfg_drain_exclude(1'b0),
      .cfg_drain_prio   ({NV{1'b0}}),
      .rt_export        (rt_export),
      .nbr_export       (nbr_export),
      .link_present     (link_present),
      .m_link_flit      (m_link_flit),
      .s_link_sb        (s_link_sb),
      .s_link_flit      (s_link_flit),
      .m_link_sb        (m_link_sb),
      .s_l_valid        (1'b0),
      .s_l_flit         (s_flit),
      .m_l_credit       (m_l_credit),
      .m_l_valid        (m_l_valid),
      .m_l_flit         (m_l_flit),
      .s_l_credit       ({NV{1'b0}}),
      .l_ni_reset       (1'b0),
      .l_ni_rx_empty    (l_ni_rx_empty),
      .s_mp_valid       (1'b0),
      .s_mp_flit        (s_flit),
      .m_mp_credit      (m_mp_credit),
      .m_mp_valid       (m_mp_valid),
      .m_mp_flit        (m_mp_flit),
      .s_mp_credit      ({NV{1'b0}}),
      .mp_ni_reset      (1'b0),
      .mp_ni_rx_empty   (mp_ni_rx_empty),
      .idle             (idle),
      .evt_valid        (evt_valid),
      .evt_ready        (1'b1),
      .evt_code         (evt_code),
      .evt_data         (evt_data),
      .evt_lost         (evt_lost),
      .link_failed      (link_failed)
  );

  // Gather the control outputs, the valid and heartbeat bits of each link flit included
  reg [NM*2-1:0] link_control;
  integer port;
  always @(*) begin
    for (port = 0; port < NM; port = port + 1) begin
      link_control[2*port]   = m_link_flit[port*LF_W+`YNK_LF_VALID];
      link_control[2*port+1] = m_link_flit[port*LF_W+`YNK_LF_HB];
    end
  end

  wire [NM*2+NM*SB_W+4*NV+RX_W+NM+6-1:0] control = {
    link_control, m_link_sb, m_l_credit, m_mp_credit, idle, rt_export, link_failed,
    m_l_valid, l_ni_rx_empty, m_mp_valid, mp_ni_rx_empty, evt_valid, evt_lost
  };
  wire [2:0] valids = {m_l_valid, m_mp_valid, evt_valid};

  // Count cycles with an unknown control bit, or a valid high in reset
  integer errors = 0;
  integer cycle = 0;
  integer bit_index;
  integer unknown_payload = 0;
  task check_known(input [255:0] phase);
    begin
      if (^control === 1'bx) begin
        errors = errors + 1;
        if (errors <= 5) begin
          for (bit_index = 0; bit_index < $bits(control); bit_index = bit_index + 1)
            if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1)
              $display("gate: %0s cycle %0d control bit %0d is %b", phase, cycle, bit_index,
                       control[bit_index]);
        end
      end
    end
  endtask

  initial begin
    $display("gate: ynk_router netlist from X, %0d reset cycles", RESET_CYCLES);

    // Confirm that the flops start unknown
    #0.5;
    if (^control !== 1'bx) begin
      errors = errors + 1;
      $display("gate: control outputs are known before the first clock edge, not from X");
    end

    // Hold reset, then check the outputs in the last reset cycle
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5;
    check_known("reset");
    if (valids !== 3'b000) begin
      errors = errors + 1;
      $display("gate: a valid output is %b in reset", valids);
    end

    // Release reset and keep checking while the router idles
    rst_n = 1'b1;
    for (cycle = 0; cycle < IDLE_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #0.5;
      check_known("idle");
      if (^s_link_flit === 1'bx) unknown_payload = unknown_payload + 1;
    end
    $display("gate: link inputs carried an unknown payload for %0d cycles", unknown_payload);

    // Expect every looped link to stay up
    if (link_failed !== {NM{1'b0}}) begin
      errors = errors + 1;
      $display("gate: looped links failed, link_failed %b", link_failed);
    end

    if (errors == 0) $display("gate: PASS, every control output known for %0d cycles", IDLE_CYCLES);
    else $display("gate: FAIL, %0d cycles with an unknown control output", errors);
    $finish;
  end

endmodule
