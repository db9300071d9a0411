// Gate-level reset check of the tile NI
`timescale 1ns / 1ps
`include "ynk_defs.vh"

module tb_gate_tile_ni;

  parameter int FLIT_WIDTH = 192;
  parameter int DATA_WIDTH = 64;
  parameter int ADDR_WIDTH = 40;
  parameter int VC_DEPTH = 2;
  parameter int RESET_CYCLES = 1;
  parameter int INIT_CYCLES = `YNK_INIT_CYCLES;
  parameter int RESPONSE_DELAY = 6;
  parameter int WAIT_CYCLES = 2000;
  parameter int IDLE_CYCLES = 50;

  localparam int MESH_X = 2;
  localparam int MESH_Y = 2;
  localparam int TILES = MESH_X * MESH_Y;
  localparam int NUM_VC = `YNK_NUM_VC;
  localparam int RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam int ID_W = `YNK_AXI_ID_WIDTH;
  localparam int STRB_W = DATA_WIDTH / 8;
  localparam int SIZE = $clog2(STRB_W);
  localparam int BEATS = 64 / STRB_W;
  localparam int PACKET_BYTES = 2 * STRB_W;
  localparam int TID_W = `YNK_TID_W;
  localparam int TILE_W = `YNK_TILE_W;
  localparam int TUSER_W = `YNK_TUSER_W;

  // One line of controller 0, read and written by tile 0 at (0,0)
  localparam [ADDR_WIDTH-1:0] LINE_ADDR = 40'h10_0080;
  localparam [ID_W-1:0] WRITE_ID = 1;
  localparam [ID_W-1:0] READ_ID = 0;

  // Clock and reset
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = !clk;

  // The tile registers its NI reset, which so lasts one cycle past rst_n
  reg tile_rst_n = 1'b1;
  reg ni_reset_reg;
  always @(posedge clk) ni_reset_reg <= !rst_n || !tile_rst_n;

  // Count tile NI resets in the epoch as the node does
  reg ni_running_reg;
  reg [3:0] epoch_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      ni_running_reg <= 1'b0;
      epoch_reg <= 4'd0;
    end else begin
      ni_running_reg <= !ni_reset_reg;
      if (ni_running_reg && ni_reset_reg) epoch_reg <= epoch_reg + 4'd1;
    end
  end

  // Configuration node and router outputs, unknown until the first reset edge
  reg started = 1'b0;
  always @(posedge clk) if (!rst_n) started <= 1'b1;

  reg [`YNK_NET_TIME_W-1:0] net_time_reg;
  always @(posedge clk) net_time_reg <= rst_n ? net_time_reg + 1'b1 : '0;

  integer init_count = 0;
  reg init_done_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      init_count <= 0;
      init_done_reg <= 1'b0;
    end else if (!init_done_reg) begin
      init_count <= init_count + 1;
      if (init_count == INIT_CYCLES - 1) init_done_reg <= 1'b1;
    end
  end

  // Reset routing of a corner tile with links north and east
  localparam [7:0] XY_TURNS = (8'd1 << `YNK_TURN_EN) | (8'd1 << `YNK_TURN_ES) |
      (8'd1 << `YNK_TURN_WN) | (8'd1 << `YNK_TURN_WS);
  localparam [`YNK_NR_W-1:0] XY_ROUTE = {`YNK_PORT_NONE, XY_TURNS, 4'b0011};
  wire [`YNK_RX_W-1:0] reset_route = {
    48'd0, 10'd0, XY_ROUTE, 4'b0011, !ni_reset_reg, 4'd0, XY_ROUTE, XY_ROUTE
  };

  // Tile AXI slave port, with unknown payloads while idle
  reg s_axi_awvalid = 1'b0;
  reg [ADDR_WIDTH-1:0] s_axi_awaddr = 'x;
  reg [ID_W-1:0] s_axi_awid = 'x;
  reg [7:0] s_axi_awlen = 'x;
  reg [2:0] s_axi_awsize = 'x;
  reg [1:0] s_axi_awburst = 'x;
  reg s_axi_wvalid = 1'b0;
  reg [DATA_WIDTH-1:0] s_axi_wdata = 'x;
  reg [STRB_W-1:0] s_axi_wstrb = 'x;
  reg s_axi_wlast = 1'bx;
  reg s_axi_bready = 1'b0;
  reg s_axi_arvalid = 1'b0;
  reg [ADDR_WIDTH-1:0] s_axi_araddr = 'x;
  reg [ID_W-1:0] s_axi_arid = 'x;
  reg [7:0] s_axi_arlen = 'x;
  reg [2:0] s_axi_arsize = 'x;
  reg [1:0] s_axi_arburst = 'x;
  reg s_axi_rready = 1'b0;
  wire s_axi_awready;
  wire s_axi_wready;
  wire s_axi_bvalid;
  wire [ID_W-1:0] s_axi_bid;
  wire [1:0] s_axi_bresp;
  wire s_axi_arready;
  wire s_axi_rvalid;
  wire [ID_W-1:0] s_axi_rid;
  wire [DATA_WIDTH-1:0] s_axi_rdata;
  wire [1:0] s_axi_rresp;
  wire s_axi_rlast;

  // Coherence streams, idle with unknown payloads
  wire s_creq_tready;
  wire s_csnp_tready;
  wire s_crsp_tready;
  wire m_creq_tvalid;
  wire m_csnp_tvalid;
  wire m_crsp_tvalid;
  wire m_creq_tlast;
  wire m_csnp_tlast;
  wire m_crsp_tlast;

  // Router L port
  wire m_rtr_valid;
  wire [RF_W-1:0] m_rtr_flit;
  wire [`YNK_NQ_W-1:0] m_rtr_req;
  reg [NUM_VC-1:0] s_rtr_credit;
  reg s_rtr_valid;
  reg [RF_W-1:0] s_rtr_flit;
  wire [NUM_VC-1:0] m_rtr_credit;
  wire ni_reset;

  // Status
  wire [TILE_W-1:0] tree_req_tile;
  wire [TILE_W-1:0] tree_rsp_tile;
  wire [NUM_VC-1:0] idle;
  wire evt_valid;
  wire evt_lost;

  ynk_tile_ni u_ni (
      .clk           (clk),
      .rst_n         (rst_n),
      .tile_rst_n    (!ni_reset_reg),
      .fuse          (1'b0),
      .coord_x       (3'd0),
      .coord_y       (3'd0),
      .init_done     (init_done_reg),
      .drain_exclude (started ? 1'b0 : 1'bx),
      .net_tick      (net_time_reg[`YNK_NET_TIME_W-1:`YNK_TICK_SHIFT]),
      .cfg_route     (started ? reset_route : {`YNK_RX_W{1'bx}}),
      .cfg_part      (started ? 4'd0 : 4'bx),
      .cfg_win_base  (started ? {ADDR_WIDTH{1'b0}} : {ADDR_WIDTH{1'bx}}),
      .cfg_win_limit (started ? {ADDR_WIDTH{1'b1}} : {ADDR_WIDTH{1'bx}}),
      .cfg_ctrl_en   (started ? {MESH_Y{1'b1}} : {MESH_Y{1'bx}}),
      .cfg_member    (started ? {TILES{1'b1}} : {TILES{1'bx}}),
      .cfg_token     (started ? 32'd0 : 32'bx),
      .cfg_timeouts  (started ? {16'd256, 16'd1024} : 32'bx),
      .cfg_epoch     (epoch_reg),
      .cfg_stop      (started ? {NUM_VC{1'b0}} : {NUM_VC{1'bx}}),
      .tree_req_tile (tree_req_tile),
      .tree_req_num  (started ? 6'd0 : 6'bx),
      .tree_rsp_tile (tree_rsp_tile),
      .tree_rsp_num  (started ? 6'd0 : 6'bx),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_awid    (s_axi_awid),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (s_axi_awsize),
      .s_axi_awburst (s_axi_awburst),
      .s_axi_awlock  (1'b0),
      .s_axi_awcache (4'd0),
      .s_axi_awprot  (3'd0),
      .s_axi_awqos   (4'd0),
      .s_axi_awregion(4'd0),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wlast   (s_axi_wlast),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_arid    (s_axi_arid),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   (s_axi_arlen),
      .s_axi_arsize  (s_axi_arsize),
      .s_axi_arburst (s_axi_arburst),
      .s_axi_arlock  (1'b0),
      .s_axi_arcache (4'd0),
      .s_axi_arprot  (3'd0),
      .s_axi_arqos   (4'd0),
      .s_axi_arregion(4'd0),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_creq_tvalid (1'b0),
      .s_creq_tready (s_creq_tready),
      .s_creq_tdata  ({DATA_WIDTH{1'bx}}),
      .s_creq_tkeep  ({STRB_W{1'bx}}),
      .s_creq_tlast  (1'bx),
      .s_creq_tid    ({TID_W{1'bx}}),
      .s_creq_tdest  ({TILE_W{1'bx}}),
      .s_creq_tuser  ({TUSER_W{1'bx}}),
      .s_csnp_tvalid (1'b0),
      .s_csnp_tready (s_csnp_tready),
      .s_csnp_tdata  ({DATA_WIDTH{1'bx}}),
      .s_csnp_tkeep  ({STRB_W{1'bx}}),
      .s_csnp_tlast  (1'bx),
      .s_csnp_tid    ({TID_W{1'bx}}),
      .s_csnp_tdest  ({TILE_W{1'bx}}),
      .s_csnp_tuser  ({TUSER_W{1'bx}}),
      .s_crsp_tvalid (1'b0),
      .s_crsp_tready (s_crsp_tready),
      .s_crsp_tdata  ({DATA_WIDTH{1'bx}}),
      .s_crsp_tkeep  ({STRB_W{1'bx}}),
      .s_crsp_tlast  (1'bx),
      .s_crsp_tid    ({TID_W{1'bx}}),
      .s_crsp_tdest  ({TILE_W{1'bx}}),
      .s_crsp_tuser  ({TUSER_W{1'bx}}),
      .m_creq_tvalid (m_creq_tvalid),
      .m_creq_tready (1'b1),
      .m_creq_tdata  (),
      .m_creq_tkeep  (),
      .m_creq_tlast  (m_creq_tlast),
      .m_creq_tid    (),
      .m_creq_tdest  (),
      .m_creq_tuser  (),
      .m_csnp_tvalid (m_csnp_tvalid),
      .m_csnp_tready (1'b1),
      .m_csnp_tdata  (),
      .m_csnp_tkeep  (),
      .m_csnp_tlast  (m_csnp_tlast),
      .m_csnp_tid    (),
      .m_csnp_tdest  (),
      .m_csnp_tuser  (),
      .m_crsp_tvalid (m_crsp_tvalid),
      .m_crsp_tready (1'b1),
      .m_crsp_tdata  (),
      .m_crsp_tkeep  (),
      .m_crsp_tlast  (m_crsp_tlast),
      .m_crsp_tid    (),
      .m_crsp_tdest  (),
      .m_crsp_tuser  (),
      .m_rtr_valid   (m_rtr_valid),
      .m_rtr_flit    (m_rtr_flit),
      .m_rtr_req     (m_rtr_req),
      .s_rtr_credit  (s_rtr_credit),
      .s_rtr_valid   (s_rtr_valid),
      .s_rtr_flit    (s_rtr_flit),
      .m_rtr_credit  (m_rtr_credit),
      .ni_reset      (ni_reset),
      .rtr_rx_empty  (started ? 1'b1 : 1'bx),
      .idle          (idle),
      .evt_valid     (evt_valid),
      .evt_code      (),
      .evt_data      (),
      .evt_lost      (evt_lost)
  );

  // Gather the control outputs, each single bit with its name for the report
  localparam int CONTROLS = 19;
  wire [CONTROLS-1:0] named_control = {
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    s_axi_rlast & s_axi_rvalid,
    s_creq_tready,
    s_csnp_tready,
    s_crsp_tready,
    m_creq_tvalid,
    m_csnp_tvalid,
    m_crsp_tvalid,
    m_creq_tlast & m_creq_tvalid,
    m_csnp_tlast & m_csnp_tvalid,
    m_crsp_tlast & m_crsp_tvalid,
    m_rtr_valid,
    ni_reset,
    evt_valid,
    evt_lost
  };
  wire [2*NUM_VC+`YNK_NQ_W-1:0] control_buses = {m_rtr_credit, idle, m_rtr_req};
  wire [CONTROLS+2*NUM_VC+`YNK_NQ_W-1:0] control = {named_control, control_buses};
  wire [5:0] valids = {
    s_axi_bvalid, s_axi_rvalid, m_creq_tvalid, m_csnp_tvalid, m_crsp_tvalid, m_rtr_valid
  };

  function automatic string control_name(input int index);
    string names[CONTROLS];
    names = '{
        "s_axi_awready",
        "s_axi_wready",
        "s_axi_bvalid",
        "s_axi_arready",
        "s_axi_rvalid",
        "s_axi_rlast",
        "s_creq_tready",
        "s_csnp_tready",
        "s_crsp_tready",
        "m_creq_tvalid",
        "m_csnp_tvalid",
        "m_crsp_tvalid",
        "m_creq_tlast",
        "m_csnp_tlast",
        "m_crsp_tlast",
        "m_rtr_valid",
        "ni_reset",
        "evt_valid",
        "evt_lost"
    };
    control_name = names[CONTROLS-1-index];
  endfunction

  // Shared checks, with the named report below
  `define YNK_GATE_NAMED_CONTROL
  `include "ynk_gate_check.svh"

  // Report the unknown bits of one check
  task automatic show_unknown();
    for (int index = 0; index < CONTROLS; index++)
      if (named_control[index] !== 1'b0 && named_control[index] !== 1'b1)
        $display("gate: cycle %0d %0s is %b", cycle, control_name(index), named_control[index]);
    if (^control_buses === 1'bx)
      $display(
          "gate: cycle %0d m_rtr_credit %b idle %b m_rtr_req %b",
          cycle,
          m_rtr_credit,
          idle,
          m_rtr_req
      );
  endtask

  // Controller memory, one byte per address in a 4 KB page
  localparam int PAGE_BYTES = 4096;
  reg [7:0] memory[0:PAGE_BYTES-1];
  initial for (int index = 0; index < PAGE_BYTES; index++) memory[index] = 8'h00;

  // Router flits of the M_RSP VC waiting to be ejected
  reg [RF_W-1:0] response_flits[$];
  integer response_due[$];
  integer rsp_credit = VC_DEPTH;
  integer edge_count = 0;
  reg [RF_W-1:0] request_flits[$];

  // Answer one M_REQ packet as the controller would
  task automatic answer_packet();
    reg [RF_W-1:0] head;
    reg [FLIT_WIDTH-1:0] payload;
    reg [RF_W-1:0] flit;
    reg [FLIT_WIDTH-1:0] answer;
    reg [ADDR_WIDTH-1:0] addr;
    reg [ADDR_WIDTH-1:0] base;
    reg [2*DATA_WIDTH-1:0] line;
    reg [63:0] strb;
    reg write;
    integer due;
    head = request_flits[0];
    payload = head[`YNK_RF_CTRL_W+:FLIT_WIDTH];
    write = payload[`YNK_HM_WRITE];
    addr = payload[`YNK_HM_ADDR];
    base = addr & ~(PACKET_BYTES - 1);
    strb = payload[`YNK_HM_STRB];
    $display("gate: controller %0s at %h, tag %0d, %0d flits", write ? "write" : "read", addr,
             payload[`YNK_HM_TAG], request_flits.size());

    // Store the write data of both halves under the strobes
    if (write) begin
      line = '0;
      for (int half = 0; half < 2 && half + 1 < request_flits.size(); half++) begin
        flit = request_flits[half+1];
        line[half*DATA_WIDTH+:DATA_WIDTH] = flit[`YNK_RF_CTRL_W+:DATA_WIDTH];
      end
      for (int lane = 0; lane < PACKET_BYTES; lane++)
      if (strb[lane]) memory[(base+lane)%PAGE_BYTES] = line[lane*8+:8];
    end

    // Build the response head
    flit = '0;
    flit[`YNK_RF_CLS] = `YNK_CLS_M_RSP;
    flit[`YNK_RF_HEAD] = 1'b1;
    flit[`YNK_RF_SRC_X] = head[`YNK_RF_DST_X];
    flit[`YNK_RF_SRC_Y] = head[`YNK_RF_DST_Y];
    flit[`YNK_RF_LA_PORT] = `YNK_PORT_L;
    answer = '0;
    answer[`YNK_HM_OP] = write ? `YNK_OP_WACK : `YNK_OP_RDATA;
    answer[`YNK_HM_WRITE] = write;
    answer[`YNK_HM_TAG] = payload[`YNK_HM_TAG];
    answer[`YNK_HM_GEN] = payload[`YNK_HM_GEN];
    answer[`YNK_HM_EPOCH] = payload[`YNK_HM_EPOCH];
    answer[`YNK_HM_RESP] = `YNK_RESP_OKAY;
    flit[`YNK_RF_CTRL_W+:FLIT_WIDTH] = answer;
    flit[`YNK_RF_TAIL] = write;
    due = edge_count + RESPONSE_DELAY;
    response_flits.push_back(flit);
    response_due.push_back(due);

    // Append both halves of read data
    if (!write) begin
      for (int lane = 0; lane < PACKET_BYTES; lane++) begin
        line[lane*8+:8] = memory[(base+lane)%PAGE_BYTES];
      end
      flit[`YNK_RF_HEAD] = 1'b0;
      for (int half = 0; half < 2; half++) begin
        flit[`YNK_RF_CTRL_W+:FLIT_WIDTH] = '0;
        flit[`YNK_RF_CTRL_W+:DATA_WIDTH] = line[half*DATA_WIDTH+:DATA_WIDTH];
        flit[`YNK_RF_TAIL] = half == 1;
        response_flits.push_back(flit);
        response_due.push_back(due);
      end
    end
    request_flits.delete();
  endtask

  // Act as the router: take injected flits, return their credits, eject responses. The flit
  // bus of an idle router is left unknown, as its output register has no reset.
  always @(negedge clk) begin
    if (!started) begin
      s_rtr_valid  <= 1'bx;
      s_rtr_credit <= {NUM_VC{1'bx}};
      s_rtr_flit   <= {RF_W{1'bx}};
    end else if (!rst_n || ni_reset_reg) begin
      s_rtr_valid  <= 1'b0;
      s_rtr_credit <= '0;
      s_rtr_flit   <= {RF_W{1'bx}};
      rsp_credit = VC_DEPTH;
      request_flits.delete();
      response_flits.delete();
      response_due.delete();
    end else begin
      edge_count = edge_count + 1;

      // Take an injected flit and free its buffer slot
      s_rtr_credit <= '0;
      if (m_rtr_valid === 1'b1) begin
        if (m_rtr_flit[`YNK_RF_CLS] !== `YNK_CLS_M_REQ)
          fail($sformatf("flit of class %0d injected", m_rtr_flit[`YNK_RF_CLS]));
        else begin
          s_rtr_credit[`YNK_CLS_M_REQ] <= 1'b1;
          request_flits.push_back(m_rtr_flit);
          if (m_rtr_flit[`YNK_RF_TAIL] === 1'b1) answer_packet();
        end
      end

      // Eject one response flit per cycle while the NI has room
      if (m_rtr_credit[`YNK_CLS_M_RSP] === 1'b1) rsp_credit = rsp_credit + 1;
      if (response_flits.size() > 0 && rsp_credit > 0 && response_due[0] <= edge_count) begin
        s_rtr_valid <= 1'b1;
        s_rtr_flit  <= response_flits.pop_front();
        void'(response_due.pop_front());
        rsp_credit = rsp_credit - 1;
      end else begin
        s_rtr_valid <= 1'b0;
        s_rtr_flit  <= {RF_W{1'bx}};
      end
    end
  end

  // Wait for the other side of a handshake, sampled before the edge that takes it, and
  // return at the next falling edge
  reg [ID_W-1:0] got_id;
  reg [1:0] got_resp;
  reg [DATA_WIDTH-1:0] got_data;
  reg got_last;
  task automatic wait_handshake(input string name);
    integer waited;
    reg ready;
    waited = 0;
    do begin
      #0.5;
      if (name == "AW") ready = s_axi_awready;
      else if (name == "W") ready = s_axi_wready;
      else if (name == "B") ready = s_axi_bvalid;
      else if (name == "AR") ready = s_axi_arready;
      else ready = s_axi_rvalid;
      if (ready === 1'b1) begin
        got_id   = (name == "B") ? s_axi_bid : s_axi_rid;
        got_resp = (name == "B") ? s_axi_bresp : s_axi_rresp;
        got_data = s_axi_rdata;
        got_last = s_axi_rlast;
        break;
      end
      @(negedge clk);
      waited = waited + 1;
    end while (waited < WAIT_CYCLES);
    if (waited >= WAIT_CYCLES) fail($sformatf("no %0s handshake in %0d cycles", name, WAIT_CYCLES));
    @(negedge clk);
  endtask

  function automatic [DATA_WIDTH-1:0] pattern(input [7:0] seed, input [7:0] beat);
    pattern = {DATA_WIDTH / 16{16'ha5c3 ^ {seed, beat}}} ^ {DATA_WIDTH / 32{beat, 24'h5a0f1e}};
  endfunction

  // Send the address and the first beats of a line write
  task automatic start_write(input [7:0] seed, input integer beats);
    s_axi_awvalid = 1'b1;
    s_axi_awaddr = LINE_ADDR;
    s_axi_awid = WRITE_ID;
    s_axi_awlen = BEATS - 1;
    s_axi_awsize = SIZE;
    s_axi_awburst = `YNK_BURST_INCR;
    wait_handshake("AW");
    s_axi_awvalid = 1'b0;
    {s_axi_awaddr, s_axi_awid, s_axi_awlen, s_axi_awsize, s_axi_awburst} = 'x;
    for (int beat = 0; beat < beats; beat++) begin
      s_axi_wvalid = 1'b1;
      s_axi_wdata  = pattern(seed, beat);
      s_axi_wstrb  = '1;
      s_axi_wlast  = beat == BEATS - 1;
      wait_handshake("W");
    end
    s_axi_wvalid = 1'b0;
    {s_axi_wdata, s_axi_wstrb, s_axi_wlast} = 'x;
  endtask

  // Write the whole line and take the response
  task automatic write_line(input [7:0] seed);
    $display("gate: cycle %0d, write of %0d beats at %h", cycle, BEATS, LINE_ADDR);
    start_write(seed, BEATS);
    s_axi_bready = 1'b1;
    wait_handshake("B");
    s_axi_bready = 1'b0;
    if (got_id !== WRITE_ID || got_resp !== `YNK_RESP_OKAY)
      fail($sformatf("B id %h resp %b", got_id, got_resp));
    $display("gate: cycle %0d, write response", cycle);
  endtask

  // Read the line back and compare every beat
  task automatic read_line(input [7:0] seed);
    reg [DATA_WIDTH-1:0] expected;
    s_axi_arvalid = 1'b1;
    s_axi_araddr = LINE_ADDR;
    s_axi_arid = READ_ID;
    s_axi_arlen = BEATS - 1;
    s_axi_arsize = SIZE;
    s_axi_arburst = `YNK_BURST_INCR;
    wait_handshake("AR");
    s_axi_arvalid = 1'b0;
    {s_axi_araddr, s_axi_arid, s_axi_arlen, s_axi_arsize, s_axi_arburst} = 'x;
    for (int beat = 0; beat < BEATS; beat++) begin
      expected = pattern(seed, beat);
      s_axi_rready = 1'b1;
      wait_handshake("R");
      if (got_data !== expected || got_id !== READ_ID || got_resp !== `YNK_RESP_OKAY)
        fail($sformatf(
             "R beat %0d data %h id %h resp %b, expected data %h",
             beat,
             got_data,
             got_id,
             got_resp,
             expected
             ));
      if (got_last !== (beat == BEATS - 1)) fail($sformatf("R beat %0d last %b", beat, got_last));
    end
    s_axi_rready = 1'b0;
    $display("gate: cycle %0d, read of %0d beats done", cycle, BEATS);
  endtask

  initial begin
    $display("gate: ynk_tile_ni netlist from X, %0d reset cycles", RESET_CYCLES);

    // Confirm that the flops start unknown
    #0.5;
    if (^named_control !== 1'bx) fail("control outputs are known before the first clock edge");

    // Hold reset, then check the outputs in the last reset cycle
    hold_reset();
    if (valids !== '0) fail($sformatf("a valid output is %b in reset", valids));
    release_reset();

    // Write and read one line from the first cycle out of reset
    write_line(0);
    read_line(0);

    // Reset the tile NI alone in the middle of a write
    $display("gate: cycle %0d, tile NI reset in a write", cycle);
    start_write(1, 2);
    tile_rst_n = 1'b0;
    @(negedge clk);
    tile_rst_n = 1'b1;
    wait (ni_reset_reg === 1'b0);
    @(negedge clk);

    // Write and read again from the first cycle after the tile NI reset
    write_line(2);
    read_line(2);

    // Idle, then report
    repeat (IDLE_CYCLES) @(negedge clk);
    #0.5;
    if (valids !== '0) fail($sformatf("a valid output is %b after the test", valids));
    finish_test();
  end

endmodule
