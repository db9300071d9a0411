// Gate-level reset test of the target NI
`timescale 1ns / 1ps
`include "ynk_defs.vh"

module tb_gate_target_ni;

  parameter int FLIT_WIDTH = 192;
  parameter int DATA_WIDTH = 64;
  parameter int ADDR_WIDTH = 40;
  parameter int XNI_ENTRIES = 8;
  parameter int VC_DEPTH = 2;
  parameter int RESET_CYCLES = 1;
  parameter int IDLE_CYCLES = 300;
  parameter int WAIT_CYCLES = 500;

  localparam int MESH_X = 2;
  localparam int MESH_Y = 2;
  localparam int VC = `YNK_NUM_VC;
  localparam int RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam int PL = `YNK_RF_CTRL_W;
  localparam int XID_W = $clog2(XNI_ENTRIES);
  localparam int STRB_W = DATA_WIDTH / 8;
  localparam int SIZE = $clog2(STRB_W);
  localparam int LINE_BYTES = 2 * STRB_W;
  localparam int WORDS = 64;
  localparam int INIT_CYCLES = `YNK_INIT_CYCLES;

  // Controller 0 sits at the M port of router (0, 1), and the requests come from tile 0
  localparam int OWN_X = 0;
  localparam int OWN_Y = 1;
  localparam [ADDR_WIDTH-1:0] LINE_ADDR = 40'h10_0080;
  localparam [5:0] WRITE_TAG = 6'd1;
  localparam [5:0] READ_TAG = 6'd2;

  typedef logic [RF_W-1:0] flit_t;

  // Clock and reset
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg init_done = 1'b0;
  always #1 clk = !clk;

  // Router side
  reg s_rtr_valid = 1'b0;
  flit_t s_rtr_flit = 'x;
  reg [VC-1:0] s_rtr_credit = '0;
  wire m_rtr_valid;
  wire [RF_W-1:0] m_rtr_flit;
  wire [VC-1:0] m_rtr_credit;
  wire ni_reset;

  // Controller AXI slave
  wire awvalid;
  reg awready = 1'b0;
  wire [XID_W-1:0] awid;
  wire [ADDR_WIDTH-1:0] awaddr;
  wire [7:0] awlen;
  wire wvalid;
  reg wready = 1'b0;
  wire [DATA_WIDTH-1:0] wdata;
  wire [STRB_W-1:0] wstrb;
  wire wlast;
  reg bvalid = 1'b0;
  wire bready;
  reg [XID_W-1:0] bid = 'x;
  wire arvalid;
  reg arready = 1'b0;
  wire [XID_W-1:0] arid;
  wire [ADDR_WIDTH-1:0] araddr;
  wire [7:0] arlen;
  reg rvalid = 1'b0;
  wire rready;
  reg [XID_W-1:0] rid = 'x;
  reg [DATA_WIDTH-1:0] rdata = 'x;
  reg rlast = 1'b0;
  wire [VC-1:0] idle;
  wire evt_valid;
  wire evt_lost;

  // Reset configuration of the fabric for this controller
  function automatic [14:0] xy_route(input int x, input int y);
    xy_route = {
      3'd7, 8'b1100_1100, x > 0 ? 1'b1 : 1'b0, y > 0 ? 1'b1 : 1'b0,
      x < MESH_X - 1 ? 1'b1 : 1'b0, y < MESH_Y - 1 ? 1'b1 : 1'b0
    };
  endfunction

  reg [`YNK_RX_W-1:0] cfg_route;
  initial begin
    cfg_route = '0;
    cfg_route[`YNK_RX_MEM] = xy_route(OWN_X, OWN_Y);
    cfg_route[`YNK_RX_DOM] = xy_route(OWN_X, OWN_Y);
    cfg_route[`YNK_RX_MRSP] = xy_route(OWN_X, OWN_Y);
    cfg_route[`YNK_RX_MEMBER] = 1'b1;
  end

  ynk_target_ni u_xni (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl_rst_n       (1'b1),
      .coord_x          (3'(OWN_X)),
      .coord_y          (3'(OWN_Y)),
      .init_done        (init_done),
      .cfg_route        (cfg_route),
      .cfg_quota        ({16{16'(XNI_ENTRIES)}}),
      .cfg_grant_timeout(16'd256),
      .cfg_stop         ({VC{1'b0}}),
      .drain_exclude    (1'b0),
      .m_rtr_valid      (m_rtr_valid),
      .m_rtr_flit       (m_rtr_flit),
      .m_rtr_req        (),
      .s_rtr_credit     (s_rtr_credit),
      .s_rtr_valid      (s_rtr_valid),
      .s_rtr_flit       (s_rtr_flit),
      .m_rtr_credit     (m_rtr_credit),
      .ni_reset         (ni_reset),
      .rtr_rx_empty     (1'b1),
      .m_axi_awvalid    (awvalid),
      .m_axi_awready    (awready),
      .m_axi_awid       (awid),
      .m_axi_awaddr     (awaddr),
      .m_axi_awlen      (awlen),
      .m_axi_awsize     (),
      .m_axi_awburst    (),
      .m_axi_awlock     (),
      .m_axi_awcache    (),
      .m_axi_awprot     (),
      .m_axi_awqos      (),
      .m_axi_awregion   (),
      .m_axi_wvalid     (wvalid),
      .m_axi_wready     (wready),
      .m_axi_wdata      (wdata),
      .m_axi_wstrb      (wstrb),
      .m_axi_wlast      (wlast),
      .m_axi_bvalid     (bvalid),
      .m_axi_bready     (bready),
      .m_axi_bid        (bid),
      .m_axi_bresp      (2'b00),
      .m_axi_arvalid    (arvalid),
      .m_axi_arready    (arready),
      .m_axi_arid       (arid),
      .m_axi_araddr     (araddr),
      .m_axi_arlen      (arlen),
      .m_axi_arsize     (),
      .m_axi_arburst    (),
      .m_axi_arlock     (),
      .m_axi_arcache    (),
      .m_axi_arprot     (),
      .m_axi_arqos      (),
      .m_axi_arregion   (),
      .m_axi_rvalid     (rvalid),
      .m_axi_rready     (rready),
      .m_axi_rid        (rid),
      .m_axi_rdata      (rdata),
      .m_axi_rresp      (2'b00),
      .m_axi_rlast      (rlast),
      .idle             (idle),
      .evt_valid        (evt_valid),
      .evt_code         (),
      .evt_data         (),
      .evt_lost         (evt_lost)
  );

  // Gather the control outputs, with the framing bits of a response flit while it is valid
  wire [2:0] flit_framing = m_rtr_valid === 1'b1 ?
      {m_rtr_flit[`YNK_RF_HEAD], m_rtr_flit[`YNK_RF_TAIL], m_rtr_flit[`YNK_RF_ERR]} : 3'b000;
  wire [10+VC*2+3-1:0] control = {
    m_rtr_valid,
    m_rtr_credit,
    ni_reset,
    awvalid,
    wvalid,
    wlast,
    bready,
    arvalid,
    rready,
    evt_valid,
    evt_lost,
    idle,
    flit_framing
  };

  `include "ynk_gate_check.svh"

  // Raise init_done as the fabric does after its member broadcast
  initial begin
    @(negedge clk);
    wait (rst_n === 1'b1);
    repeat (INIT_CYCLES) @(negedge clk);
    init_done = 1'b1;
  end

  // Count the router's request credits, take response flits and return each
  // response credit one cycle later
  integer tx_credit = VC_DEPTH;
  flit_t rx_flits[$];
  reg credit_due = 1'b0;
  always @(negedge clk) begin
    s_rtr_credit = '0;
    s_rtr_credit[`YNK_CLS_M_RSP] = credit_due;
    credit_due = 1'b0;
    #0.5;
    if (rst_n && m_rtr_credit[`YNK_CLS_M_REQ] === 1'b1) tx_credit = tx_credit + 1;
    if (rst_n && m_rtr_valid === 1'b1) begin
      rx_flits.push_back(m_rtr_flit);
      credit_due = 1'b1;
    end
  end

  // Send one flit on a credit and return at the falling edge after it
  task automatic send_flit(input flit_t flit);
    integer waited;
    waited = 0;
    while (tx_credit == 0 && waited < WAIT_CYCLES) begin
      @(negedge clk);
      waited = waited + 1;
    end
    if (waited >= WAIT_CYCLES) fail("no M_REQ credit");
    s_rtr_valid = 1'b1;
    s_rtr_flit  = flit;
    tx_credit   = tx_credit - 1;
    @(negedge clk);
    s_rtr_valid = 1'b0;
    s_rtr_flit  = 'x;
  endtask

  // Routing fields of a request flit from tile 0
  function automatic flit_t request_flit(input bit head, input bit tail);
    flit_t flit;
    flit = '0;
    flit[`YNK_RF_CLS] = `YNK_CLS_M_REQ;
    flit[`YNK_RF_HEAD] = head;
    flit[`YNK_RF_TAIL] = tail;
    flit[`YNK_RF_DST_X] = 3'(OWN_X);
    flit[`YNK_RF_DST_Y] = 3'(OWN_Y);
    flit[`YNK_RF_DST_M] = 1'b1;
    flit[`YNK_RF_LA_PORT] = `YNK_PORT_M;
    request_flit = flit;
  endfunction

  // Header of a one-line INCR burst of full-width beats
  function automatic flit_t header(input bit write, input [5:0] tag);
    flit_t flit;
    reg [FLIT_WIDTH-1:0] payload;
    payload = '0;
    payload[`YNK_HM_OP] = write ? `YNK_OP_WR : `YNK_OP_RD;
    payload[`YNK_HM_WRITE] = write;
    payload[`YNK_HM_TAG] = tag;
    payload[`YNK_HM_SIZE] = 3'(SIZE);
    payload[`YNK_HM_BURST] = `YNK_BURST_INCR;
    payload[`YNK_HM_LEN] = 8'd1;
    payload[`YNK_HM_ADDR] = 64'(LINE_ADDR);
    payload[`YNK_HM_STRB] = write ? 64'({LINE_BYTES{1'b1}}) : 64'd0;
    flit = request_flit(1'b1, !write);
    flit[PL+:FLIT_WIDTH] = payload;
    header = flit;
  endfunction

  function automatic [DATA_WIDTH-1:0] pattern(input [15:0] beat);
    pattern = {DATA_WIDTH / 16{16'ha5c3 ^ beat[15:0]}} ^ {DATA_WIDTH / 32{beat[7:0], 24'h5a0f1e}};
  endfunction

  // Wait for a response packet and check its header
  task automatic expect_response(input [3:0] op, input [5:0] tag, input int flits);
    flit_t head;
    flit_t tail;
    reg [FLIT_WIDTH-1:0] payload;
    integer waited;
    waited = 0;
    while (rx_flits.size() < flits && waited < WAIT_CYCLES) begin
      @(negedge clk);
      waited = waited + 1;
    end
    if (rx_flits.size() < flits) begin
      fail($sformatf("%0d of %0d response flits", rx_flits.size(), flits));
      return;
    end
    head = rx_flits[0];
    tail = rx_flits[flits-1];
    payload = head[PL+:FLIT_WIDTH];
    if (head[`YNK_RF_CLS] !== `YNK_CLS_M_RSP || head[`YNK_RF_HEAD] !== 1'b1 ||
        head[`YNK_RF_DST_X] !== 3'd0 || head[`YNK_RF_DST_Y] !== 3'd0 ||
        payload[`YNK_HM_OP] !== op || payload[`YNK_HM_TAG] !== tag ||
        payload[`YNK_HM_RESP] !== `YNK_RESP_OKAY)
      fail($sformatf("response header %h", payload[63:0]));
    if (tail[`YNK_RF_TAIL] !== 1'b1) fail("response without its tail");
  endtask

  // Controller memory, one word per beat
  reg [DATA_WIDTH-1:0] memory[0:WORDS-1];
  initial for (int word = 0; word < WORDS; word++) memory[word] = '0;

  // Serve writes, one burst at a time
  initial begin : writes
    reg [ADDR_WIDTH-1:0] addr;
    reg [XID_W-1:0] id;
    forever begin
      // Accept an address
      @(negedge clk);
      awready = 1'b1;
      do begin
        #0.5;
        if (awvalid === 1'b1) break;
        @(negedge clk);
      end while (1);
      addr = awaddr;
      id = awid;
      $display("gate: controller write at %h, id %0d, %0d beats", addr, id, awlen + 1);
      @(negedge clk);
      awready = 1'b0;

      // Store the data beats
      wready = 1'b1;
      do begin
        #0.5;
        if (wvalid === 1'b1) begin
          for (int lane = 0; lane < STRB_W; lane++)
            if (wstrb[lane]) memory[addr[SIZE+:6]][lane*8+:8] = wdata[lane*8+:8];
          addr = addr + STRB_W;
          if (wlast === 1'b1) break;
        end
        @(negedge clk);
      end while (1);
      @(negedge clk);
      wready = 1'b0;

      // Respond
      bvalid = 1'b1;
      bid = id;
      do begin
        #0.5;
        if (bready === 1'b1) break;
        @(negedge clk);
      end while (1);
      @(negedge clk);
      bvalid = 1'b0;
      bid = 'x;
    end
  end

  // Serve reads, one burst at a time
  initial begin : reads
    reg [ADDR_WIDTH-1:0] addr;
    reg [XID_W-1:0] id;
    integer beats;
    forever begin
      // Accept an address
      @(negedge clk);
      arready = 1'b1;
      do begin
        #0.5;
        if (arvalid === 1'b1) break;
        @(negedge clk);
      end while (1);
      addr = araddr;
      id = arid;
      beats = arlen + 1;
      $display("gate: controller read at %h, id %0d, %0d beats", addr, id, beats);
      @(negedge clk);
      arready = 1'b0;

      // Return the data beats
      for (int beat = 0; beat < beats; beat++) begin
        rvalid = 1'b1;
        rid = id;
        rdata = memory[addr[SIZE+:6]];
        rlast = beat == beats - 1;
        do begin
          #0.5;
          if (rready === 1'b1) break;
          @(negedge clk);
        end while (1);
        @(negedge clk);
        addr = addr + STRB_W;
      end
      rvalid = 1'b0;
      rlast = 1'b0;
      rid = 'x;
      rdata = 'x;
    end
  end

  initial begin
    flit_t flit;
    $display("gate: ynk_target_ni netlist from X, %0d reset cycles", RESET_CYCLES);

    // Confirm that the flops start unknown
    #0.5;
    if (^control !== 1'bx) fail("control outputs are known before the first clock edge");

    // Hold reset, then check the outputs in the last reset cycle
    hold_reset();
    if ({m_rtr_valid, awvalid, wvalid, arvalid} !== '0) fail("a valid output is high in reset");
    release_reset();

    // Idle
    $display("gate: idle for %0d cycles", IDLE_CYCLES);
    repeat (IDLE_CYCLES) @(negedge clk);

    // Write one line from the router side
    $display("gate: write of one line at %h from tile 0", LINE_ADDR);
    send_flit(header(1'b1, WRITE_TAG));
    for (int half = 0; half < 2; half++) begin
      flit = request_flit(1'b0, half == 1);
      flit[PL+:DATA_WIDTH] = pattern(half);
      send_flit(flit);
    end
    expect_response(`YNK_OP_WACK, WRITE_TAG, 1);
    if (rx_flits.size() != 1) fail($sformatf("WACK of %0d flits", rx_flits.size()));
    rx_flits.delete();
    for (int half = 0; half < 2; half++)
      if (memory[LINE_ADDR[SIZE+:6]+half] !== pattern(half))
        fail($sformatf("memory word %0d is %h", half, memory[LINE_ADDR[SIZE+:6]+half]));
    $display("gate: write acknowledged by cycle %0d", cycle);

    // Read the line back
    $display("gate: read of the line");
    send_flit(header(1'b0, READ_TAG));
    expect_response(`YNK_OP_RDATA, READ_TAG, 3);
    if (rx_flits.size() == 3) begin
      for (int half = 0; half < 2; half++) begin
        flit = rx_flits[1+half];
        if (flit[PL+:DATA_WIDTH] !== pattern(half))
          fail($sformatf("read half %0d is %h, expected %h", half, flit[PL+:DATA_WIDTH],
                         pattern(half)));
      end
    end
    rx_flits.delete();
    $display("gate: read data returned by cycle %0d", cycle);

    // Idle, then report
    repeat (IDLE_CYCLES) @(negedge clk);
    #0.5;
    if ({m_rtr_valid, awvalid, wvalid, arvalid} !== '0) fail("a valid output is high after the test");
    finish_test();
  end

endmodule
