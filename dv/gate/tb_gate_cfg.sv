// Gate-level reset test of the configuration fabric
`timescale 1ns / 1ps
`include "ynk_defs.vh"

module tb_gate_cfg;

  parameter int RESET_CYCLES = 1;
  parameter int IDLE_CYCLES = 300;
  parameter int WAIT_CYCLES = 200;
  parameter int ADDR_WIDTH = 40;

  localparam int MESH_X = 2;
  localparam int MESH_Y = 2;
  localparam int TILES = MESH_X * MESH_Y;
  localparam int VC = `YNK_NUM_VC;
  localparam int CODE_W = `YNK_EVT_CODE_W;
  localparam int DATA_W = `YNK_EVT_DATA_W;
  localparam [19:0] NODE_SPACE = 20'h10000;

  // Clock and reset
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [TILES-1:0] tile_rst_n = '0;
  always #1 clk = !clk;

  // APB
  reg psel = 1'b0;
  reg penable = 1'b0;
  reg pwrite = 1'b0;
  reg [`YNK_APB_ADDR_W-1:0] paddr = '0;
  reg [31:0] pwdata = '0;
  reg [3:0] pstrb = '0;
  wire pready;
  wire [31:0] prdata;
  wire pslverr;
  wire irq;
  wire init_done;

  // Router and NI status. Event code and data are unknown whenever the event
  // valid is low, as unreset payload flops of a netlist are.
  reg [TILES-1:0] rt_evt_valid = '0;
  reg [TILES*CODE_W-1:0] rt_evt_code = 'x;
  reg [TILES*DATA_W-1:0] rt_evt_data = 'x;
  reg [TILES-1:0] tni_evt_valid = '0;
  reg [TILES*CODE_W-1:0] tni_evt_code = 'x;
  reg [TILES*DATA_W-1:0] tni_evt_data = 'x;
  reg [MESH_Y-1:0] xni_evt_valid = '0;
  reg [MESH_Y*CODE_W-1:0] xni_evt_code = 'x;
  reg [MESH_Y*DATA_W-1:0] xni_evt_data = 'x;
  wire [TILES-1:0] rt_evt_ready;
  wire [TILES-1:0] rt_drain_exclude;
  wire [VC-1:0] rt_drain_prio;
  wire [VC-1:0] tni_stop;
  wire [TILES-1:0] tni_transit;
  wire [MESH_Y-1:0] xni_drain_exclude;
  wire [VC-1:0] xni_stop;

  ynk_cfg_fabric u_fabric (
      .clk              (clk),
      .rst_n            (rst_n),
      .fuse             ({TILES{1'b0}}),
      .tile_rst_n       (tile_rst_n),
      .s_apb_psel       (psel),
      .s_apb_penable    (penable),
      .s_apb_pwrite     (pwrite),
      .s_apb_paddr      (paddr),
      .s_apb_pwdata     (pwdata),
      .s_apb_pstrb      (pstrb),
      .s_apb_pprot      (3'd0),
      .s_apb_pready     (pready),
      .s_apb_prdata     (prdata),
      .s_apb_pslverr    (pslverr),
      .irq              (irq),
      .init_done        (init_done),
      .rt_cfg_route     (),
      .rt_cfg_link      (),
      .rt_drain_exclude (rt_drain_exclude),
      .rt_drain_prio    (rt_drain_prio),
      .rt_idle          ({TILES * VC{1'b1}}),
      .rt_link_failed   ({TILES * 4{1'b0}}),
      .rt_evt_valid     (rt_evt_valid),
      .rt_evt_ready     (rt_evt_ready),
      .rt_evt_code      (rt_evt_code),
      .rt_evt_data      (rt_evt_data),
      .rt_evt_lost      ({TILES{1'b0}}),
      .tni_part         (),
      .tni_win_base     (),
      .tni_win_limit    (),
      .tni_ctrl_en      (),
      .tni_member       (),
      .tni_token        (),
      .tni_timeouts     (),
      .tni_epoch        (),
      .tni_transit      (tni_transit),
      .tni_req_tile     ({TILES * `YNK_TILE_W{1'b0}}),
      .tni_req_num      (),
      .tni_rsp_tile     ({TILES * `YNK_TILE_W{1'b0}}),
      .tni_rsp_num      (),
      .tni_stop         (tni_stop),
      .tni_idle         ({TILES * VC{1'b1}}),
      .tni_evt_valid    (tni_evt_valid),
      .tni_evt_code     (tni_evt_code),
      .tni_evt_data     (tni_evt_data),
      .tni_evt_lost     ({TILES{1'b0}}),
      .xni_reset        ({MESH_Y{1'b0}}),
      .xni_quota        (),
      .xni_grant_timeout(),
      .xni_drain_exclude(xni_drain_exclude),
      .xni_stop         (xni_stop),
      .xni_idle         ({MESH_Y * VC{1'b1}}),
      .xni_evt_valid    (xni_evt_valid),
      .xni_evt_code     (xni_evt_code),
      .xni_evt_data     (xni_evt_data),
      .xni_evt_lost     ({MESH_Y{1'b0}})
  );

  // Gather the control outputs
  wire [4+TILES*3+MESH_Y+VC*3-1:0] control = {
    pready,
    pslverr,
    irq,
    init_done,
    rt_evt_ready,
    rt_drain_exclude,
    tni_transit,
    xni_drain_exclude,
    rt_drain_prio,
    tni_stop,
    xni_stop
  };

  `include "ynk_gate_check.svh"

  // Run one APB transfer and return at the falling edge after it completes
  reg [31:0] read_data;
  reg read_error;
  task automatic apb(input bit write, input [`YNK_APB_ADDR_W-1:0] address, input [31:0] data);
    integer waited;
    psel = 1'b1;
    pwrite = write;
    paddr = address;
    pwdata = write ? data : 32'hx;
    pstrb = write ? 4'hf : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waited = 0;
    do begin
      #0.5;
      if (pready === 1'b1) break;
      @(negedge clk);
      waited = waited + 1;
    end while (waited < WAIT_CYCLES);
    if (waited >= WAIT_CYCLES) fail($sformatf("no PREADY for %h in %0d cycles", address, waited));
    read_data  = prdata;
    read_error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 'x;
    pwdata = 'x;
  endtask

  // Node register address
  function automatic [`YNK_APB_ADDR_W-1:0] node_address(input [6:0] node, input [6:0] index);
    node_address = NODE_SPACE | {4'd0, node, index, 2'b00};
  endfunction

  initial begin
    $display("gate: ynk_cfg_fabric 2x2 netlist from X, %0d reset cycles", RESET_CYCLES);

    // Confirm that the flops start unknown
    #0.5;
    if (^control !== 1'bx) fail("control outputs are known before the first clock edge");

    // Hold reset, then check the outputs in the last reset cycle. The tiles
    // release their NI resets one cycle after rst_n.
    hold_reset();
    release_reset();
    @(negedge clk);
    tile_rst_n = '1;

    // Idle through the member broadcast
    $display("gate: idle for %0d cycles", IDLE_CYCLES);
    repeat (IDLE_CYCLES) @(negedge clk);
    if (init_done !== 1'b1) fail("init_done is not set");
    if (irq !== 1'b0) fail($sformatf("irq is %b after an idle start", irq));

    // Global write and read back
    $display("gate: APB write and read of DRAIN_TIMEOUT");
    apb(1'b1, `YNK_G_DRAIN_TIMEOUT, 32'd777);
    if (read_error !== 1'b0) fail("PSLVERR on the DRAIN_TIMEOUT write");
    apb(1'b0, `YNK_G_DRAIN_TIMEOUT, 32'd0);
    if (read_error !== 1'b0 || read_data !== 32'd777)
      fail($sformatf("DRAIN_TIMEOUT read %h, error %b", read_data, read_error));

    // Node write and read back through the trees
    $display("gate: APB write and read of the TOKEN register of node 3");
    apb(1'b1, node_address(7'd3, `YNK_R_TOKEN), 32'h1234_5678);
    if (read_error !== 1'b0) fail("PSLVERR on the node write");
    apb(1'b0, node_address(7'd3, `YNK_R_TOKEN), 32'd0);
    if (read_error !== 1'b0 || read_data !== 32'h1234_5678)
      fail($sformatf("node TOKEN read %h, error %b", read_data, read_error));

    // Raise one router event and expect it in the log and on irq
    $display("gate: one partition drop event from router 1");
    rt_evt_valid[1] = 1'b1;
    rt_evt_code[1*CODE_W+:CODE_W] = `YNK_EVT_PART_DROP;
    rt_evt_data[1*DATA_W+:DATA_W] = 24'd0;
    do @(negedge clk); while (rt_evt_ready[1] !== 1'b1);
    rt_evt_valid[1] = 1'b0;
    rt_evt_code[1*CODE_W+:CODE_W] = 'x;
    rt_evt_data[1*DATA_W+:DATA_W] = 'x;
    repeat (WAIT_CYCLES) @(negedge clk);
    if (irq !== 1'b1) fail($sformatf("irq is %b after a logged event", irq));
    apb(1'b0, `YNK_G_LOG_COUNT, 32'd0);
    if (read_error !== 1'b0 || read_data !== 32'd1)
      fail($sformatf("LOG_COUNT read %h, error %b", read_data, read_error));

    // Idle, then report
    repeat (IDLE_CYCLES) @(negedge clk);
    finish_test();
  end

endmodule
