// Configuration fabric unit testbench
`include "ynk_defs.vh"

module tb_cfg;

  localparam int MESH_X = 8;
  localparam int MESH_Y = 8;
  localparam int ADDR_WIDTH = 40;
  localparam int XNI_ENTRIES = 64;
  localparam int T = MESH_X * MESH_Y;
  localparam int K = MESH_Y;
  localparam int VC = `YNK_NUM_VC;
  localparam logic [T-1:0] FUSES = (64'd1 << 9) | (64'd1 << 45);

  // Clock and reset
  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Stimulus
  logic [T-1:0] fuse = FUSES;
  logic [T-1:0] tile_rst_n = '1;
  logic psel = 0;
  logic penable = 0;
  logic pwrite = 0;
  logic [19:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  wire pready, pslverr, irq, init_done;
  wire [31:0] prdata;
  logic [T*VC-1:0] rt_idle = '1;
  logic [T*4-1:0] rt_link_failed = '0;
  logic [T-1:0] rt_evt_valid = '0;
  wire [T-1:0] rt_evt_ready;
  logic [T*4-1:0] rt_evt_code = '0;
  logic [T*24-1:0] rt_evt_data = '0;
  logic [T-1:0] rt_evt_lost = '0;
  logic [T*VC-1:0] tni_idle = '1;
  logic [T-1:0] tni_evt_valid = '0;
  logic [T*4-1:0] tni_evt_code = '0;
  logic [T*24-1:0] tni_evt_data = '0;
  logic [T-1:0] tni_evt_lost = '0;
  logic [K*VC-1:0] xni_idle = '1;
  logic [K-1:0] xni_evt_valid = '0;
  logic [K*4-1:0] xni_evt_code = '0;
  logic [K*24-1:0] xni_evt_data = '0;
  logic [K-1:0] xni_evt_lost = '0;

  // Model the NI reset register of each tile, set by rst_n, its pin, its fuse and the
  // transit-only bit, for the tests that select it
  bit ni_reset_model = 1'b0;
  logic [T-1:0] tile_pin_n = '1;
  logic [T-1:0] ni_model_n = '0;
  wire [T-1:0] tni_transit;
  always @(posedge clk) ni_model_n <= rst_n ? tile_pin_n & ~fuse & ~tni_transit : '0;
  wire [T-1:0] node_rst_n = ni_reset_model ? ni_model_n : tile_rst_n;

  // Observed outputs
  wire [T*`YNK_RX_W-1:0] rt_cfg_route;
  wire [T*`YNK_LC_W-1:0] rt_cfg_link;
  wire [T-1:0] rt_drain_exclude;
  wire [VC-1:0] rt_drain_prio;
  wire [T*4-1:0] tni_part;
  wire [T*ADDR_WIDTH-1:0] tni_win_base, tni_win_limit;
  wire [T*K-1:0] tni_ctrl_en;
  wire [T*T-1:0] tni_member;
  logic [5:0] tni_req_tile = '0;
  logic [5:0] tni_rsp_tile = '0;
  wire [5:0] tni_req_num, tni_rsp_num;
  wire [T*32-1:0] tni_token, tni_timeouts;
  wire [T*4-1:0] tni_epoch;
  wire [VC-1:0] tni_stop, xni_stop;
  wire [K*256-1:0] xni_quota;
  wire [K*16-1:0] xni_grant_timeout;
  wire [K-1:0] xni_drain_exclude;

  wire [T*6-1:0] tni_req_num_all, tni_rsp_num_all;
  localparam int LOOKUP_NODE = 27;
  assign tni_req_num = tni_req_num_all[LOOKUP_NODE*6+:6];
  assign tni_rsp_num = tni_rsp_num_all[LOOKUP_NODE*6+:6];

  ynk_cfg_fabric #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .ADDR_WIDTH(ADDR_WIDTH),
      .XNI_ENTRIES(XNI_ENTRIES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fuse(fuse),
      .tile_rst_n(node_rst_n),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_paddr(paddr),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pprot(3'd0),
      .s_apb_pready(pready),
      .s_apb_prdata(prdata),
      .s_apb_pslverr(pslverr),
      .irq(irq),
      .init_done(init_done),
      .rt_cfg_route(rt_cfg_route),
      .rt_cfg_link(rt_cfg_link),
      .rt_drain_exclude(rt_drain_exclude),
      .rt_drain_prio(rt_drain_prio),
      .rt_idle(rt_idle),
      .rt_link_failed(rt_link_failed),
      .rt_evt_valid(rt_evt_valid),
      .rt_evt_ready(rt_evt_ready),
      .rt_evt_code(rt_evt_code),
      .rt_evt_data(rt_evt_data),
      .rt_evt_lost(rt_evt_lost),
      .tni_part(tni_part),
      .tni_win_base(tni_win_base),
      .tni_win_limit(tni_win_limit),
      .tni_ctrl_en(tni_ctrl_en),
      .tni_member(tni_member),
      .tni_token(tni_token),
      .tni_timeouts(tni_timeouts),
      .tni_epoch(tni_epoch),
      .tni_transit(tni_transit),
      .tni_req_tile({T{tni_req_tile}}),
      .tni_req_num(tni_req_num_all),
      .tni_rsp_tile({T{tni_rsp_tile}}),
      .tni_rsp_num(tni_rsp_num_all),
      .tni_stop(tni_stop),
      .tni_idle(tni_idle),
      .tni_evt_valid(tni_evt_valid),
      .tni_evt_code(tni_evt_code),
      .tni_evt_data(tni_evt_data),
      .tni_evt_lost(tni_evt_lost),
      .xni_quota(xni_quota),
      .xni_grant_timeout(xni_grant_timeout),
      .xni_drain_exclude(xni_drain_exclude),
      .xni_stop(xni_stop),
      .xni_idle(xni_idle),
      .xni_evt_valid(xni_evt_valid),
      .xni_evt_code(xni_evt_code),
      .xni_evt_data(xni_evt_data),
      .xni_evt_lost(xni_evt_lost)
  );

  // Results
  `include "ynk_unit_results.svh"
  int errors = 0;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("  error: %s", what);
    end
  endfunction

  task automatic finish_test(string name);
    count_test(name, errors);
    errors = 0;
  endtask

  // APB master, driven at the falling edge
  task automatic apb(input bit wr, input logic [19:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = wr;
    paddr = addr;
    pwdata = wdata;
    pstrb = strb;
    @(negedge clk);
    penable = 1'b1;
    do @(negedge clk); while (!pready);
    rdata = prdata;
    err = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [19:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, wdata, 4'hf, rdata, err);
    check(!err, $sformatf("write %05h gave PSLVERR", addr));
  endtask

  task automatic apb_read(input logic [19:0] addr, output logic [31:0] rdata);
    logic err;
    apb(1'b0, addr, 32'd0, 4'h0, rdata, err);
    check(!err, $sformatf("read %05h gave PSLVERR", addr));
  endtask

  task automatic expect_read(input logic [19:0] addr, input logic [31:0] want, input string what);
    logic [31:0] got;
    apb_read(addr, got);
    check(got === want, $sformatf("%s at %05h: got %08h want %08h", what, addr, got, want));
  endtask

  task automatic expect_error(input bit wr, input logic [19:0] addr, input logic [3:0] strb,
                              input string what);
    logic [31:0] rdata;
    logic err;
    apb(wr, addr, 32'h5a5a_5a5a, strb, rdata, err);
    check(err === 1'b1, $sformatf("%s at %05h: no PSLVERR", what, addr));
  endtask

  function automatic logic [19:0] node_addr(int node, int index);
    return 20'(32'(`YNK_NODE_BASE) + node * 32'(`YNK_NODE_STRIDE) + 4 * index);
  endfunction

  // Reference defaults, written from the register table
  function automatic logic [14:0] xy_route(int x, int y);
    logic [3:0] conn;
    conn = {x > 0, y > 0, x < MESH_X - 1, y < MESH_Y - 1};
    return {3'd7, 8'b1100_1100, conn};
  endfunction

  function automatic logic [9:0] default_part(int x, int y, bit fused);
    logic [3:0] tree;
    tree = {y == 0 && x > 0, y > 0, y == 0 && x < MESH_X - 1, y < MESH_Y - 1};
    return {fused, tree, !fused, 4'd0};
  endfunction

  function automatic logic [31:0] router_reset(int node, int index);
    int x = node % MESH_X;
    int y = node / MESH_X;
    logic [63:0] members = ~64'(FUSES);
    case (index)
      0, 1, 18: return 32'(xy_route(x, y));
      2: return 32'(default_part(x, y, FUSES[node]));
      3: return 0;
      4, 5: return 0;
      6: return 32'hffff_ffff;
      7: return 32'h0000_00ff;
      8: return 32'h0000_00ff;
      9: return members[31:0];
      10: return members[63:32];
      11: return 0;
      12: return 32'h2040_4008;
      13: return 32'h0000_1040;
      14: return {16'd256, 16'd1024};
      15: return {17'd0, 4'd0, 5'b11111, FUSES[node], FUSES[node], 4'd0};
      default: return 0;
    endcase
  endfunction

  // Router node registers that hold a shadow and an active copy
  function automatic bit router_shadowed(int index);
    if (index >= 24 && index < 40) return 1;
    return index inside {0, 1, 2, 4, 5, 6, 7, 8, 9, 10, 11, 14, 18, 19, 20, 21};
  endfunction

  function automatic bit router_mapped(int index);
    return index < 22 || (index >= 24 && index < 40);
  endfunction

  function automatic logic [31:0] xni_reset(int index);
    if (index < 16) return 32'(XNI_ENTRIES);
    case (index)
      16: return 256;
      17: return 32'h0000_07c0;
      default: return 0;
    endcase
  endfunction

  // Test: init timing and PREADY hold
  task automatic test_init();
    int release_cycle;
    int done_cycle;
    int ready_cycle;
    logic [31:0] rdata;
    logic err;
    $display("test init: init_done at %0d cycles, PREADY held", `YNK_INIT_CYCLES);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    release_cycle = cycle;
    fork
      begin
        while (!init_done) @(posedge clk);
        done_cycle = cycle;
      end
      begin
        apb(1'b0, `YNK_G_ID, 0, 0, rdata, err);
        ready_cycle = cycle;
      end
    join
    check(done_cycle - release_cycle == `YNK_INIT_CYCLES,
          $sformatf("init_done after %0d cycles", done_cycle - release_cycle));
    check(ready_cycle > done_cycle, $sformatf("PREADY at %0d before init_done at %0d",
                                              ready_cycle, done_cycle));
    check(rdata == `YNK_G_ID_VALUE && !err, "ID read during init");
    finish_test("init");
  endtask

  // Test: first-cycle access after init
  task automatic test_first_access();
    int done_cycle;
    logic [31:0] rdata;
    logic err;
    $display("test first_access: node write in the first cycle after init");
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Hold the access phase so it is sampled with init_done first high
    @(negedge clk);
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = node_addr(3, `YNK_R_TOKEN);
    pwdata = 32'h8001_0203;
    pstrb = 4'hf;
    @(negedge clk);
    penable = 1'b1;
    while (!init_done) @(negedge clk);
    done_cycle = cycle;
    while (!pready) @(negedge clk);
    check(!pslverr, "first write PSLVERR");
    check(cycle - done_cycle <= 8, $sformatf("first write took %0d cycles", cycle - done_cycle));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    expect_read(node_addr(3, `YNK_R_TOKEN), 32'h8001_0203, "first write read back");
    apb(1'b0, node_addr(3, `YNK_R_TOKEN + 64), 0, 0, rdata, err);
    check(rdata == 0 && !err, "active TOKEN still reset value");
    finish_test("first_access");
  endtask

  // Test: every reset value through the trees and on the ports
  task automatic test_reset_values();
    logic [31:0] rdata;
    $display("test reset_values: every node register and global register");
    for (int node = 0; node < T; node++) begin
      for (int index = 0; index < 40; index++) begin
        if (!router_mapped(index)) continue;
        expect_read(node_addr(node, index), router_reset(node, index), $sformatf(
                    "node %0d reg %0d", node, index));
        if (router_shadowed(index)) begin
          expect_read(node_addr(node, index + 64), router_reset(node, index), $sformatf(
                      "node %0d active reg %0d", node, index));
        end
      end
      begin
        logic [9:0] part;
        part = default_part(node % MESH_X, node / MESH_X, FUSES[node]);
        check(rt_cfg_route[node*`YNK_RX_W+:`YNK_RX_W] ==
              {xy_route(node % MESH_X, node / MESH_X), part[8:5], !FUSES[node], 4'd0,
               xy_route(node % MESH_X, node / MESH_X), xy_route(node % MESH_X, node / MESH_X)},
              $sformatf("rt_cfg_route %0d", node));
      end
      check(rt_cfg_link[node*`YNK_LC_W+:`YNK_LC_W] == 48'h1040_2040_4008,
            $sformatf("rt_cfg_link %0d", node));
      check(tni_member[node*T+:T] == ~FUSES, $sformatf("tni_member %0d", node));
      check(tni_win_limit[node*ADDR_WIDTH+:ADDR_WIDTH] == '1, "tni_win_limit");
      check(tni_timeouts[node*32+:32] == {16'd256, 16'd1024}, "tni_timeouts");
    end
    for (int k = 0; k < K; k++) begin
      for (int index = 0; index < 21; index++) begin
        expect_read(node_addr(64 + k, index), xni_reset(index), $sformatf(
                    "xni %0d reg %0d", k, index));
        if (index < 16) begin
          expect_read(node_addr(64 + k, index + 64), xni_reset(index), $sformatf(
                      "xni %0d active reg %0d", k, index));
        end
      end
      check(xni_grant_timeout[k*16+:16] == 256, "xni_grant_timeout");
      check(xni_quota[k*256+:16] == 16'(XNI_ENTRIES), "xni_quota");
    end
    expect_read(`YNK_G_ID, `YNK_G_ID_VALUE, "ID");
    expect_read(`YNK_G_STATUS, 32'h1, "STATUS");
    expect_read(`YNK_G_DRAIN_TIMEOUT, 1536, "DRAIN_TIMEOUT");
    expect_read(`YNK_G_IRQ_STATUS, 0, "IRQ_STATUS");
    expect_read(`YNK_G_IRQ_MASK, 0, "IRQ_MASK");
    expect_read(`YNK_G_LOG_COUNT, 0, "LOG_COUNT");
    expect_read(`YNK_G_LOG_OVERFLOW, 0, "LOG_OVERFLOW");
    expect_read(`YNK_G_LOG_DATA, 0, "LOG_DATA");
    expect_read(`YNK_G_LOG_INFO, 0, "LOG_INFO");
    expect_read(`YNK_G_RECONF_CYCLES, 0, "RECONF_CYCLES");
    expect_read(`YNK_G_FUSE_LO, FUSES[31:0], "FUSE_LO");
    expect_read(`YNK_G_FUSE_HI, FUSES[63:32], "FUSE_HI");
    apb_read(`YNK_G_TIMESTAMP, rdata);
    check(rdata > 64, "TIMESTAMP counts");
    finish_test("reset_values");
  endtask

  // Test: illegal accesses
  task automatic test_pslverr();
    $display("test pslverr: strobes, unmapped, read-only and broadcast reads");
    expect_error(1'b1, node_addr(7, `YNK_R_TOKEN), 4'h7, "partial strobe");
    expect_read(node_addr(7, `YNK_R_TOKEN), 0, "partial strobe wrote nothing");
    expect_error(1'b1, `YNK_G_DRAIN_TIMEOUT, 4'h0, "zero strobe global");
    expect_read(`YNK_G_DRAIN_TIMEOUT, 1536, "zero strobe wrote nothing");
    expect_error(1'b0, 20'h0003c, 4'h0, "unmapped global");
    expect_error(1'b0, 20'h00100, 4'h0, "unmapped global page");
    expect_error(1'b0, 20'h20000, 4'h0, "beyond node space");
    expect_error(1'b0, node_addr(64 + K, 0), 4'h0, "absent target NI node");
    expect_error(1'b0, node_addr(100, 0), 4'h0, "absent node");
    expect_error(1'b0, node_addr(5, 22), 4'h0, "unmapped router register");
    expect_error(1'b0, node_addr(5, 23), 4'h0, "unmapped router register below the table");
    expect_error(1'b0, node_addr(5, 40), 4'h0, "unmapped router register above the table");
    expect_error(1'b0, node_addr(5, 64 + 22), 4'h0, "active copy of an unmapped register");
    expect_error(1'b1, node_addr(5, 64 + `YNK_R_TREE_CTRL), 4'hf, "write to active TREE_CTRL");
    expect_error(1'b1, node_addr(5, 64 + `YNK_R_TREE_NUM0 + 3), 4'hf, "write to active TREE_NUM3");
    expect_error(1'b1, node_addr(5, `YNK_R_TREE_RANGE_NE), 4'h3, "partial TREE_RANGE_NE");
    expect_read(node_addr(5, `YNK_R_TREE_RANGE_NE), 0, "partial strobe wrote no range");
    expect_error(1'b0, node_addr(64, 21), 4'h0, "unmapped target NI register");
    expect_error(1'b0, node_addr(5, 64 + `YNK_R_NODE_CTRL), 4'h0, "active copy of immediate");
    expect_error(1'b1, node_addr(5, 64 + `YNK_R_TOKEN), 4'hf, "write to active copy");
    expect_error(1'b1, node_addr(5, `YNK_R_STATUS), 4'hf, "write to STATUS");
    expect_error(1'b1, node_addr(64, `YNK_X_EVENT), 4'hf, "write to EVENT");
    expect_error(1'b0, node_addr(127, `YNK_R_TOKEN), 4'h0, "read of broadcast node");
    expect_error(1'b1, `YNK_G_ID, 4'hf, "write to ID");
    expect_error(1'b0, `YNK_G_ID + 1, 4'h0, "unaligned");
    finish_test("pslverr");
  endtask

  // Test: broadcast writes reach every router node
  task automatic test_broadcast();
    $display("test broadcast: LINK_CFG and TOKEN to node 127");
    apb_write(node_addr(127, `YNK_R_LINK_CFG), 32'h1122_3344);
    apb_write(node_addr(127, `YNK_R_TOKEN), 32'h8000_0100);
    for (int node = 0; node < T; node++) begin
      expect_read(node_addr(node, `YNK_R_LINK_CFG), 32'h1122_3344, "broadcast LINK_CFG");
      expect_read(node_addr(node, `YNK_R_TOKEN), 32'h8000_0100, "broadcast TOKEN shadow");
      check(rt_cfg_link[node*`YNK_LC_W+:32] == 32'h1122_3344, "rt_cfg_link after broadcast");
      check(tni_token[node*32+:32] == 0, "TOKEN active before commit");
    end
    expect_read(node_addr(64, 0), XNI_ENTRIES, "target NI untouched by broadcast");
    finish_test("broadcast");
  endtask

  // Test: epoch advance on tile resets
  task automatic test_epoch();
    $display("test epoch: tile_rst_n pulses advance the reset epoch");
    for (int pulse = 0; pulse < 3; pulse++) begin
      tile_rst_n[12] <= 1'b0;
      repeat (3) @(posedge clk);
      tile_rst_n[12] <= 1'b1;
      @(posedge clk);
    end
    tile_rst_n[40] <= 1'b0;
    repeat (2) @(posedge clk);
    check(tni_epoch[12*4+:4] == 3, $sformatf("epoch 12 is %0d", tni_epoch[12*4+:4]));
    check(tni_epoch[40*4+:4] == 1, "epoch 40 advances at assertion");
    expect_read(node_addr(12, `YNK_R_STATUS), {17'd0, 4'd3, 5'b11111, 6'd0}, "STATUS epoch");
    expect_read(node_addr(40, `YNK_R_STATUS), {17'd0, 4'd1, 5'b11111, 2'd1, 4'd0},
                "STATUS NI in reset");
    tile_rst_n[40] <= 1'b1;
    finish_test("epoch");
  endtask

  // Drive one router event and hold it until the node takes it
  task automatic raise_event(int node, logic [3:0] code, logic [23:0] data);
    @(posedge clk);
    rt_evt_valid[node] <= 1'b1;
    rt_evt_code[node*4+:4] <= code;
    rt_evt_data[node*24+:24] <= data;

    // Ready settles after the edge, so sample it half a cycle before the next one
    @(negedge clk);
    while (!rt_evt_ready[node]) @(negedge clk);
    @(posedge clk);
    rt_evt_valid[node] <= 1'b0;
  endtask

  // Pulse one tile NI event and one target NI event for a cycle
  task automatic pulse_ni_events(int tile, logic [3:0] tile_code, logic [23:0] tile_data,
                                 int target, logic [3:0] target_code, logic [23:0] target_data);
    tni_evt_valid[tile] <= 1'b1;
    tni_evt_code[tile*4+:4] <= tile_code;
    tni_evt_data[tile*24+:24] <= tile_data;
    xni_evt_valid[target] <= 1'b1;
    xni_evt_code[target*4+:4] <= target_code;
    xni_evt_data[target*24+:24] <= target_data;
    @(posedge clk);
    tni_evt_valid[tile] <= 1'b0;
    xni_evt_valid[target] <= 1'b0;
  endtask

  // Test: events into the log, irq, mask and overflow
  task automatic test_events();
    logic [31:0] rdata;
    int order[$];
    $display("test events: log, irq, mask and overflow");
    apb_write(`YNK_G_IRQ_MASK, 32'h0);

    // One event from a router, a tile NI and a target NI
    raise_event(10, `YNK_EVT_PART_DROP, 24'h00_0abc);
    pulse_ni_events(20, `YNK_EVT_STALE_RSP, 24'h12_3456, 2, `YNK_EVT_GRANT_RECLAIM, 24'h65_4321);
    repeat (40) @(posedge clk);
    check(irq, "irq with log entries");
    expect_read(`YNK_G_LOG_COUNT, 3, "LOG_COUNT");
    expect_read(`YNK_G_IRQ_STATUS, 1, "IRQ_STATUS not empty");
    for (int entry = 0; entry < 3; entry++) begin
      logic [31:0] data_word, info_word;
      apb_read(`YNK_G_LOG_DATA, data_word);
      apb_read(`YNK_G_LOG_INFO, info_word);
      check(info_word[31], "LOG_INFO valid");
      case (info_word[30:24])
        10: check(data_word == {4'd0, `YNK_EVT_PART_DROP, 24'h00_0abc}, "router event record");
        20: check(data_word == {4'd0, `YNK_EVT_STALE_RSP, 24'h12_3456}, "tile NI event record");
        66: check(data_word == {4'd0, `YNK_EVT_GRANT_RECLAIM, 24'h65_4321}, "xni event record");
        default: check(0, $sformatf("log entry from node %0d", info_word[30:24]));
      endcase
      order.push_back(int'(info_word[30:24]));
      apb_write(`YNK_G_LOG_POP, 1);
    end
    check(order.size() == 3 && order[0] != order[1] && order[1] != order[2] && order[0] != order[2],
          "three distinct nodes logged");
    expect_read(`YNK_G_LOG_COUNT, 0, "log empty after pops");
    repeat (4) @(posedge clk);
    check(!irq, "irq drops with empty log");

    // Masked source keeps irq low
    apb_write(`YNK_G_IRQ_MASK, 32'h1);
    raise_event(33, `YNK_EVT_SINK, 24'h1);
    repeat (40) @(posedge clk);
    check(!irq, "masked irq");
    expect_read(`YNK_G_IRQ_STATUS, 1, "masked status still set");
    apb_write(`YNK_G_IRQ_MASK, 32'h0);
    repeat (3) @(posedge clk);
    check(irq, "unmasked irq");

    // Lost events in a node while one is pending
    tni_evt_valid[33] <= 1'b1;
    rt_evt_valid[33] <= 1'b1;
    @(posedge clk);
    tni_evt_valid[33] <= 1'b0;
    rt_evt_valid[33] <= 1'b0;
    repeat (40) @(posedge clk);
    apb_read(node_addr(33, `YNK_R_EVENT_LOST), rdata);
    check(rdata == 1, $sformatf("EVENT_LOST %0d", rdata));
    expect_read(node_addr(33, `YNK_R_EVENT_LOST), 0, "EVENT_LOST clears on read");

    // Overflow past the log depth
    for (int n = 0; n < 40; n++) begin
      raise_event(n, `YNK_EVT_LINK_FAIL, 24'(n));
    end
    repeat (600) @(posedge clk);
    apb_read(`YNK_G_LOG_COUNT, rdata);
    check(rdata == `YNK_LOG_DEPTH, $sformatf("LOG_COUNT at overflow %0d", rdata));
    apb_read(`YNK_G_LOG_OVERFLOW, rdata);
    check(rdata == 42 - `YNK_LOG_DEPTH, $sformatf("LOG_OVERFLOW %0d", rdata));
    expect_read(`YNK_G_IRQ_STATUS, 3, "overflow status");
    apb_write(`YNK_G_IRQ_STATUS, 32'h2);
    expect_read(`YNK_G_IRQ_STATUS, 1, "overflow cleared");
    for (int n = 0; n < `YNK_LOG_DEPTH; n++) apb_write(`YNK_G_LOG_POP, 1);
    expect_read(`YNK_G_LOG_COUNT, 0, "log drained");
    finish_test("events");
  endtask

  // Watch the stop vector change order during a reconfiguration
  logic [VC-1:0] stop_seen[$];
  always @(posedge clk) begin
    if (stop_seen.size() == 0 || stop_seen[$] != tni_stop) stop_seen.push_back(tni_stop);
  end

  task automatic wait_reconf(output logic [31:0] status);
    do begin
      apb_read(`YNK_G_STATUS, status);
    end while (status[1]);
  endtask

  // Test: shadow write, reconfiguration and commit
  task automatic test_commit();
    logic [31:0] status, cycles;
    $display("test commit: shadow write, reconfiguration, active copy");
    apb_write(node_addr(9, `YNK_R_MEM_ROUTE), 32'h0000_7a5f);
    apb_write(node_addr(9, `YNK_R_PART), 32'h0000_0035);
    apb_write(node_addr(65, 3), 32'h0000_0510);
    expect_read(node_addr(9, `YNK_R_MEM_ROUTE), 32'h7a5f, "shadow MEM_ROUTE");
    expect_read(node_addr(9, 64 + `YNK_R_MEM_ROUTE), 32'(xy_route(1, 1)), "active MEM_ROUTE");
    check(rt_cfg_route[9*`YNK_RX_W+:15] == xy_route(1, 1), "port before commit");

    // Hold C_REQ busy for a while in one router
    stop_seen.delete();
    rt_idle[30*VC+`YNK_CLS_C_REQ] <= 1'b0;
    apb_write(`YNK_G_RECONF_CMD, 1);
    repeat (100) @(posedge clk);
    check(tni_stop == 5'b00001 && rt_drain_prio == 5'b00001, "C_REQ stopped first");
    apb_read(`YNK_G_STATUS, status);
    check(status[1], "busy while draining");
    rt_idle[30*VC+`YNK_CLS_C_REQ] <= 1'b1;
    wait_reconf(status);
    check(!status[2], "not aborted");
    check(status[7:4] == 1, "configuration epoch advanced");
    check(stop_seen.size() >= 5 && stop_seen[1] == 5'b00001 && stop_seen[2] == 5'b00011 &&
          stop_seen[3] == 5'b01011 && stop_seen[4] == 5'b11111 && stop_seen[$] == 0,
          "stop order C_REQ, C_SNP, M_REQ, responses, then resume");
    expect_read(node_addr(9, 64 + `YNK_R_MEM_ROUTE), 32'h7a5f, "active MEM_ROUTE after commit");
    check(rt_cfg_route[9*`YNK_RX_W+:15] == 15'h7a5f, "port after commit");
    check(tni_part[9*4+:4] == 5, "tni_part after commit");
    check(rt_cfg_route[9*`YNK_RX_W+`YNK_RX_MEMBER] == 1'b0, "fused tile stays out of MEMBER");
    check(xni_quota[1*256+3*16+:16] == 16'h0510, "quota after commit");
    check(tni_token[0+:32] == 32'h8000_0100, "broadcast TOKEN after commit");
    apb_read(`YNK_G_RECONF_CYCLES, cycles);
    check(cycles > 100 && cycles < 2000, $sformatf("RECONF_CYCLES %0d", cycles));
    expect_read(`YNK_G_IRQ_STATUS, 4, "reconfiguration done status");
    apb_write(`YNK_G_IRQ_STATUS, 4);
    finish_test("commit");
  endtask

  // Test: drain timeout aborts and drain_exclude unblocks
  task automatic test_abort();
    logic [31:0] status, data_word, info_word;
    $display("test abort: drain timeout, then drain_exclude");
    apb_write(`YNK_G_DRAIN_TIMEOUT, 300);
    apb_write(node_addr(17, `YNK_R_DOM_ROUTE), 32'h0000_1234);
    xni_idle[5*VC+`YNK_CLS_M_REQ] <= 1'b0;
    apb_write(`YNK_G_RECONF_CMD, 1);
    wait_reconf(status);
    check(status[2], "aborted");
    check(status[7:4] == 1, "epoch unchanged by abort");
    check(tni_stop == 0, "stops released after abort");
    expect_read(node_addr(17, 64 + `YNK_R_DOM_ROUTE), 32'(xy_route(1, 2)), "old config kept");
    repeat (10) @(posedge clk);
    apb_read(`YNK_G_LOG_DATA, data_word);
    apb_read(`YNK_G_LOG_INFO, info_word);
    check(data_word[27:24] == `YNK_EVT_RECONF_ABORT, "abort logged");
    check(data_word[23:18] == 2, "abort at the M_REQ step");
    check(info_word[30:24] == 127, "abort logged by the controller");
    apb_write(`YNK_G_LOG_POP, 1);

    // Exclude the stuck node and try again
    apb_write(node_addr(64 + 5, `YNK_X_NODE_CTRL), 1);
    check(xni_drain_exclude[5], "drain_exclude port");
    apb_write(`YNK_G_RECONF_CMD, 1);
    wait_reconf(status);
    check(!status[2], "completes with the node excluded");
    check(status[7:4] == 2, "epoch after second reconfiguration");
    expect_read(node_addr(17, 64 + `YNK_R_DOM_ROUTE), 32'h1234, "new config active");
    xni_idle[5*VC+`YNK_CLS_M_REQ] <= 1'b1;
    apb_write(node_addr(64 + 5, `YNK_X_NODE_CTRL), 0);
    finish_test("abort");
  endtask

  // Test: isolated routers are excluded from the drain
  task automatic test_isolate();
    $display("test isolate: every link failed, and a neighbour reporting a dead router");

    // The overflow of the events test reported every link of routers 8 and 15, which hold
    // controllers 0 and 4, so clear their target NI bits first
    check(xni_drain_exclude == 8'b0001_0001, $sformatf(
          "target NIs 0 and 4 excluded by the link reports, got %b", xni_drain_exclude));
    apb_write(node_addr(64 + 0, `YNK_X_NODE_CTRL), 0);
    apb_write(node_addr(64 + 4, `YNK_X_NODE_CTRL), 0);
    rt_link_failed[0*4+:4] <= 4'b0011;
    repeat (3) @(posedge clk);
    check(rt_drain_exclude[0], "corner router with both links failed is excluded");
    expect_read(node_addr(0, `YNK_R_NODE_CTRL), 1, "NODE_CTRL set by isolation");
    apb_write(node_addr(0, `YNK_R_NODE_CTRL), 0);
    check(!rt_drain_exclude[0], "firmware clears the exclusion");
    rt_link_failed[0*4+:4] <= 4'b0000;
    rt_link_failed[27*4+:4] <= 4'b0111;
    repeat (3) @(posedge clk);
    check(!rt_drain_exclude[27], "router with a live link stays in the drain");
    rt_link_failed[27*4+:4] <= 4'b0000;

    // Neighbour of node 10 through E is node 11, of node 20 through N is node 28
    raise_event(10, `YNK_EVT_NBR_DEAD, 24'(32'(`YNK_PORT_E) << 3));
    raise_event(20, `YNK_EVT_NBR_DEAD, 24'(32'(`YNK_PORT_N) << 3));
    repeat (60) @(posedge clk);
    check(rt_drain_exclude[11] && rt_drain_exclude[28], "dead neighbours excluded");
    check($countones(rt_drain_exclude) == 2, "no other node excluded");
    check(xni_drain_exclude == 0, "no target NI behind either dead router");
    expect_read(`YNK_G_LOG_COUNT, 2, "both reports logged");
    apb_write(`YNK_G_LOG_POP, 1);
    apb_write(`YNK_G_LOG_POP, 1);
    apb_write(node_addr(11, `YNK_R_NODE_CTRL), 0);
    apb_write(node_addr(28, `YNK_R_NODE_CTRL), 0);
    finish_test("isolate");
  endtask

  // Test: the target NI of an isolated controller router is excluded with it. Controller k
  // sits at (0, 2k+1) for k < 4 and at (7, 2(k-4)+1) above, so router 47 holds controller 6
  // and router 40 controller 2.
  task automatic test_isolate_xni();
    logic [31:0] word;
    $display("test isolate_xni: dead and cut-off controller routers exclude their target NI");
    raise_event(39, `YNK_EVT_NBR_DEAD, 24'(32'(`YNK_PORT_N) << 3));
    repeat (60) @(posedge clk);
    check(rt_drain_exclude[47], "dead router 47 excluded");
    check(xni_drain_exclude == 8'b0100_0000, $sformatf(
          "dead router 47 excludes target NI 6 only, got %b", xni_drain_exclude));
    check($countones(rt_drain_exclude) == 1, "no other router excluded");
    expect_read(node_addr(64 + 6, `YNK_X_NODE_CTRL), 1, "target NI NODE_CTRL set by the report");

    // A cleared bit stays clear until the next report
    apb_write(node_addr(64 + 6, `YNK_X_NODE_CTRL), 0);
    repeat (60) @(posedge clk);
    check(!xni_drain_exclude[6], "target NI bit stays clear after firmware clears it");
    raise_event(46, `YNK_EVT_NBR_DEAD, 24'(32'(`YNK_PORT_E) << 3));
    repeat (60) @(posedge clk);
    check(xni_drain_exclude[6], "second report sets the target NI bit again");
    expect_read(`YNK_G_LOG_COUNT, 2, "both reports logged");
    repeat (2) apb_write(`YNK_G_LOG_POP, 1);
    apb_write(node_addr(47, `YNK_R_NODE_CTRL), 0);
    apb_write(node_addr(64 + 6, `YNK_X_NODE_CTRL), 0);

    // Router 40 has links N, E and S, reported failed from either end
    raise_event(40, `YNK_EVT_LINK_FAIL, 24'(32'(`YNK_PORT_N) << 3));
    raise_event(41, `YNK_EVT_LINK_FAIL, 24'(32'(`YNK_PORT_W) << 3));
    raise_event(48, `YNK_EVT_LINK_FAIL, 24'(32'(`YNK_PORT_S) << 3));
    raise_event(33, `YNK_EVT_LINK_FAIL, 24'(32'(`YNK_PORT_N) << 3));
    repeat (60) @(posedge clk);
    check(xni_drain_exclude == 0, "target NI 2 kept while router 40 has a live link");
    raise_event(32, `YNK_EVT_LINK_FAIL, 24'(32'(`YNK_PORT_N) << 3));
    repeat (60) @(posedge clk);
    check(xni_drain_exclude == 8'b0000_0100, $sformatf(
          "router 40 cut off excludes target NI 2 only, got %b", xni_drain_exclude));
    check(rt_drain_exclude == 0, "link reports alone exclude no router");
    apb_write(node_addr(64 + 2, `YNK_X_NODE_CTRL), 0);

    // The other end of a link already counted is not a new report
    raise_event(40, `YNK_EVT_LINK_FAIL, 24'(32'(`YNK_PORT_S) << 3));
    repeat (60) @(posedge clk);
    check(!xni_drain_exclude[2], "a repeated link report keeps the bit clear");
    apb_read(`YNK_G_LOG_COUNT, word);
    check(word == 6, $sformatf("%0d link reports logged, 6 expected", word));
    repeat (6) apb_write(`YNK_G_LOG_POP, 1);
    finish_test("isolate_xni");
  endtask

  // Test: a second router event while the record is full
  task automatic test_event_overrun();
    logic [31:0] data_word, info_word;
    $display("test event_overrun: two router events at node 33, the second waits for the record");
    raise_event(33, `YNK_EVT_PART_DROP, 24'h00_0a01);
    raise_event(33, `YNK_EVT_NOPORT_DROP, 24'h00_0b02);
    repeat (80) @(posedge clk);
    expect_read(`YNK_G_LOG_COUNT, 2, "both records logged");
    apb_read(`YNK_G_LOG_DATA, data_word);
    apb_read(`YNK_G_LOG_INFO, info_word);
    check(data_word == {4'd0, `YNK_EVT_PART_DROP, 24'h00_0a01}, $sformatf(
          "first record %08h, the first event expected", data_word));
    check(info_word[31] && info_word[30:24] == 33, "record from node 33");
    apb_write(`YNK_G_LOG_POP, 1);
    apb_read(`YNK_G_LOG_DATA, data_word);
    check(data_word == {4'd0, `YNK_EVT_NOPORT_DROP, 24'h00_0b02}, $sformatf(
          "second record %08h, the second event expected", data_word));
    apb_write(`YNK_G_LOG_POP, 1);
    expect_read(node_addr(33, `YNK_R_EVENT_LOST), 0, "nothing lost");
    expect_read(`YNK_G_LOG_COUNT, 0, "log empty");
    finish_test("event_overrun");
  endtask

  // Test: each half of the window limit written alone
  task automatic test_limit_words();
    $display("test limit_words: WIN_LIMIT_HI and WIN_LIMIT_LO written one at a time");
    apb_write(node_addr(50, `YNK_R_WIN_LIMIT_HI), 32'h12);
    expect_read(node_addr(50, `YNK_R_WIN_LIMIT_HI), 32'h12, "shadow WIN_LIMIT_HI");
    expect_read(node_addr(50, `YNK_R_WIN_LIMIT_LO), 32'hffff_ffff, "shadow WIN_LIMIT_LO kept");
    expect_read(node_addr(50, 64 + `YNK_R_WIN_LIMIT_HI), 32'hff, "active WIN_LIMIT_HI kept");
    apb_write(node_addr(50, `YNK_R_WIN_LIMIT_LO), 32'h0000_1fff);
    expect_read(node_addr(50, `YNK_R_WIN_LIMIT_HI), 32'h12, "shadow WIN_LIMIT_HI kept");
    expect_read(node_addr(50, `YNK_R_WIN_LIMIT_LO), 32'h0000_1fff, "shadow WIN_LIMIT_LO");
    check(tni_win_limit[50*ADDR_WIDTH+:ADDR_WIDTH] == '1, "port limit before a commit");

    // Restore the reset limit
    apb_write(node_addr(50, `YNK_R_WIN_LIMIT_LO), 32'hffff_ffff);
    apb_write(node_addr(50, `YNK_R_WIN_LIMIT_HI), 32'hff);
    finish_test("limit_words");
  endtask

  // Test: the M_RSP bundle is shadowed, committed and exported beside the memory bundle
  task automatic test_mrsp_route();
    logic [31:0] status;
    logic [`YNK_RX_W-1:0] word;
    $display("test mrsp_route: MRSP_ROUTE write, commit, read-back and export");
    apb_write(node_addr(20, `YNK_R_MRSP_ROUTE), 32'hffff_3a5c);
    expect_read(node_addr(20, `YNK_R_MRSP_ROUTE), 32'h3a5c, "shadow MRSP_ROUTE, upper bits zero");
    expect_read(node_addr(20, 64 + `YNK_R_MRSP_ROUTE), 32'(xy_route(4, 2)),
                "active MRSP_ROUTE before commit");
    expect_read(node_addr(20, `YNK_R_MEM_ROUTE), 32'(xy_route(4, 2)), "MEM_ROUTE untouched");
    word = rt_cfg_route[20*`YNK_RX_W+:`YNK_RX_W];
    check(word[`YNK_RX_MRSP] == xy_route(4, 2), "port before commit");

    // Commit and read both copies back
    apb_write(`YNK_G_RECONF_CMD, 1);
    wait_reconf(status);
    check(!status[2], "not aborted");
    expect_read(node_addr(20, `YNK_R_MRSP_ROUTE), 32'h3a5c, "shadow MRSP_ROUTE after commit");
    expect_read(node_addr(20, 64 + `YNK_R_MRSP_ROUTE), 32'h3a5c, "active MRSP_ROUTE after commit");
    word = rt_cfg_route[20*`YNK_RX_W+:`YNK_RX_W];
    check(word[`YNK_RX_MRSP] == 15'h3a5c, "port after commit");
    check(word[`YNK_RX_MEM] == xy_route(4, 2), "memory bundle kept");
    word = rt_cfg_route[21*`YNK_RX_W+:`YNK_RX_W];
    check(word[`YNK_RX_MRSP] == xy_route(5, 2), "neighbour node unchanged");

    // Broadcast a bundle, then restore the reset bundles
    apb_write(node_addr(127, `YNK_R_MRSP_ROUTE), 32'h0000_7123);
    for (int node = 0; node < T; node++) begin
      expect_read(node_addr(node, `YNK_R_MRSP_ROUTE), 32'h7123, "broadcast MRSP_ROUTE");
      apb_write(node_addr(node, `YNK_R_MRSP_ROUTE), 32'(xy_route(node % MESH_X, node / MESH_X)));
    end
    apb_write(`YNK_G_RECONF_CMD, 1);
    wait_reconf(status);
    expect_read(node_addr(20, 64 + `YNK_R_MRSP_ROUTE), 32'(xy_route(4, 2)), "reset bundle back");
    finish_test("mrsp_route");
  endtask

  // Test: tree registers and number table are shadowed, committed, exported and looked up
  task automatic test_tree_regs();
    logic [31:0] status;
    logic [`YNK_RX_W-1:0] word;
    logic [5:0] numbers[T];
    logic [31:0] table_word;
    $display("test tree_regs: TREE_CTRL, TREE_RANGE and TREE_NUM through shadow and commit");
    for (int tile = 0; tile < T; tile++) numbers[tile] = 6'((tile * 37 + 11) % 64);

    // Write the shadow copies, upper bits of each field dropped
    apb_write(node_addr(LOOKUP_NODE, `YNK_R_TREE_CTRL), 32'hffff_fc00 | 32'h2b5);
    apb_write(node_addr(LOOKUP_NODE, `YNK_R_TREE_RANGE_NE), 32'hf123_f456);
    apb_write(node_addr(LOOKUP_NODE, `YNK_R_TREE_RANGE_SW), 32'h0fc0_003f);
    for (int word_index = 0; word_index < 16; word_index++) begin
      table_word = 32'hc0c0_c0c0;
      for (int lane = 0; lane < 4; lane++) table_word[lane*8+:6] = numbers[4*word_index+lane];
      apb_write(node_addr(LOOKUP_NODE, `YNK_R_TREE_NUM0 + word_index), table_word);
    end
    expect_read(node_addr(LOOKUP_NODE, `YNK_R_TREE_CTRL), 32'h2b5, "shadow TREE_CTRL");
    expect_read(node_addr(LOOKUP_NODE, `YNK_R_TREE_RANGE_NE), 32'h0123_0456, "shadow RANGE_NE");
    expect_read(node_addr(LOOKUP_NODE, `YNK_R_TREE_RANGE_SW), 32'h0fc0_003f, "shadow RANGE_SW");
    for (int word_index = 0; word_index < 16; word_index++) begin
      table_word = '0;
      for (int lane = 0; lane < 4; lane++) table_word[lane*8+:6] = numbers[4*word_index+lane];
      expect_read(node_addr(LOOKUP_NODE, `YNK_R_TREE_NUM0 + word_index), table_word, $sformatf(
                  "shadow TREE_NUM%0d", word_index));
      expect_read(node_addr(LOOKUP_NODE, 64 + `YNK_R_TREE_NUM0 + word_index), 0, $sformatf(
                  "active TREE_NUM%0d before commit", word_index));
    end
    expect_read(node_addr(LOOKUP_NODE, 64 + `YNK_R_TREE_CTRL), 0, "active TREE_CTRL before commit");
    expect_read(node_addr(LOOKUP_NODE, 64 + `YNK_R_TREE_RANGE_NE), 0, "active RANGE_NE before");
    expect_read(node_addr(LOOKUP_NODE, 64 + `YNK_R_TREE_RANGE_SW), 0, "active RANGE_SW before");
    word = rt_cfg_route[LOOKUP_NODE*`YNK_RX_W+:`YNK_RX_W];
    check(word[`YNK_RX_W-1:`YNK_RX_TMODE] == 0, "tree export before commit");
    tni_req_tile = 6'd13;
    tni_rsp_tile = 6'd62;
    #1;
    check(tni_req_num == 0 && tni_rsp_num == 0, "lookup before commit");

    // Commit and check both copies, the export and both lookup ports
    apb_write(`YNK_G_RECONF_CMD, 1);
    wait_reconf(status);
    check(!status[2], "not aborted");
    expect_read(node_addr(LOOKUP_NODE, 64 + `YNK_R_TREE_CTRL), 32'h2b5, "active TREE_CTRL");
    expect_read(node_addr(LOOKUP_NODE, 64 + `YNK_R_TREE_RANGE_NE), 32'h0123_0456, "active RANGE_NE");
    expect_read(node_addr(LOOKUP_NODE, 64 + `YNK_R_TREE_RANGE_SW), 32'h0fc0_003f, "active RANGE_SW");
    for (int word_index = 0; word_index < 16; word_index++) begin
      table_word = '0;
      for (int lane = 0; lane < 4; lane++) table_word[lane*8+:6] = numbers[4*word_index+lane];
      expect_read(node_addr(LOOKUP_NODE, 64 + `YNK_R_TREE_NUM0 + word_index), table_word,
                  $sformatf("active TREE_NUM%0d", word_index));
    end
    word = rt_cfg_route[LOOKUP_NODE*`YNK_RX_W+:`YNK_RX_W];
    check(word[`YNK_RX_TMODE] == 1'b1, "exported MODE");
    check(word[`YNK_RX_TPARENT] == 3'd2, "exported PARENT");
    check(word[`YNK_RX_TNUM] == 6'h2b, "exported NUM");
    check(word[`YNK_RX_TRANGE] == {12'hfc0, 12'h03f, 12'h123, 12'h456}, "exported ranges W, S, E, N");
    check(word[`YNK_RX_DOM] == xy_route(LOOKUP_NODE % MESH_X, LOOKUP_NODE / MESH_X),
          "domain bundle kept");
    for (int tile = 0; tile < T; tile++) begin
      tni_req_tile = 6'(tile);
      tni_rsp_tile = 6'(T - 1 - tile);
      #1;
      check(tni_req_num == numbers[tile], $sformatf("request lookup of tile %0d", tile));
      check(tni_rsp_num == numbers[T-1-tile], $sformatf("response lookup of tile %0d", T - 1 - tile));
    end
    word = rt_cfg_route[(LOOKUP_NODE+1)*`YNK_RX_W+:`YNK_RX_W];
    check(word[`YNK_RX_W-1:`YNK_RX_TMODE] == 0, "neighbour node unchanged");

    // A broadcast clears the tree registers of every node, then a commit exports it
    apb_write(node_addr(127, `YNK_R_TREE_CTRL), 0);
    apb_write(node_addr(127, `YNK_R_TREE_RANGE_NE), 0);
    apb_write(node_addr(127, `YNK_R_TREE_RANGE_SW), 0);
    for (int word_index = 0; word_index < 16; word_index++)
      apb_write(node_addr(127, `YNK_R_TREE_NUM0 + word_index), 0);
    expect_read(node_addr(LOOKUP_NODE, 64 + `YNK_R_TREE_CTRL), 32'h2b5, "active kept by broadcast");
    apb_write(`YNK_G_RECONF_CMD, 1);
    wait_reconf(status);
    for (int node = 0; node < T; node++) begin
      word = rt_cfg_route[node*`YNK_RX_W+:`YNK_RX_W];
      check(word[`YNK_RX_W-1:`YNK_RX_TMODE] == 0, $sformatf("tree export of node %0d cleared", node));
    end
    expect_read(node_addr(LOOKUP_NODE, 64 + `YNK_R_TREE_NUM0 + 3), 0, "active TREE_NUM3 cleared");
    #1;
    check(tni_req_num == 0 && tni_rsp_num == 0, "lookup after clear");
    finish_test("tree_regs");
  endtask

  // Test: every source event code reaches the log intact
  task automatic test_event_codes();
    logic [31:0] rdata, data_word, info_word;
    logic [3:0] codes[$];
    $display("test event_codes: one record of every node event code");
    apb_read(`YNK_G_LOG_COUNT, rdata);
    for (int n = 0; n < int'(rdata); n++) apb_write(`YNK_G_LOG_POP, 1);
    codes = '{`YNK_EVT_PART_DROP, `YNK_EVT_CONN_DROP, `YNK_EVT_NOPORT_DROP, `YNK_EVT_SINK,
              `YNK_EVT_LINK_FAIL, `YNK_EVT_NBR_DEAD, `YNK_EVT_STALE_RSP, `YNK_EVT_STALE_ACK,
              `YNK_EVT_TNI_TIMEOUT, `YNK_EVT_MSG_REJECT, `YNK_EVT_TRUNCATED, `YNK_EVT_GRANT_RECLAIM};

    // Raise each code at its own node, away from the corner neighbours of NBR_DEAD
    foreach (codes[index]) begin
      raise_event(40 + index, codes[index], 24'h00_0100 + 24'(index));
    end
    repeat (200) @(posedge clk);
    expect_read(`YNK_G_LOG_COUNT, codes.size(), "one record per code");

    // Read back in any order
    for (int entry = 0; entry < codes.size(); entry++) begin
      int index;
      apb_read(`YNK_G_LOG_DATA, data_word);
      apb_read(`YNK_G_LOG_INFO, info_word);
      index = int'(info_word[30:24]) - 40;
      if (index < 0 || index >= codes.size()) begin
        check(0, $sformatf("record from node %0d", info_word[30:24]));
      end else begin
        check(data_word == {4'd0, codes[index], 24'h00_0100 + 24'(index)},
              $sformatf("record %08h from node %0d", data_word, info_word[30:24]));
      end
      apb_write(`YNK_G_LOG_POP, 1);
    end

    // Release what the dead-neighbour report excluded
    for (int node = 0; node < T; node++) begin
      if (rt_drain_exclude[node]) apb_write(node_addr(node, `YNK_R_NODE_CTRL), 0);
    end
    finish_test("event_codes");
  endtask

  // Test: a drain timeout at each step is logged with its step
  task automatic test_abort_steps();
    logic [31:0] status, data_word, info_word, epoch_before;
    int steps[$];
    logic [2:0] held[$];
    $display("test abort_steps: drain timeout at steps 1, 2 and 4");
    apb_write(`YNK_G_DRAIN_TIMEOUT, 300);
    steps = '{1, 2, 4};
    held = '{`YNK_CLS_C_REQ, `YNK_CLS_C_SNP, `YNK_CLS_C_RSP};
    foreach (steps[index]) begin
      apb_read(`YNK_G_STATUS, epoch_before);
      rt_idle[12*VC+held[index]] <= 1'b0;
      apb_write(`YNK_G_RECONF_CMD, 1);
      wait_reconf(status);
      check(status[2], $sformatf("step %0d aborted", steps[index]));
      check(status[7:4] == epoch_before[7:4], "epoch unchanged by abort");
      check(tni_stop == 0, "stops released after abort");
      repeat (10) @(posedge clk);
      apb_read(`YNK_G_LOG_DATA, data_word);
      apb_read(`YNK_G_LOG_INFO, info_word);
      check(data_word[27:24] == `YNK_EVT_RECONF_ABORT, "abort logged");
      check(data_word[23:18] == 6'(steps[index] - 1), $sformatf(
            "abort detail %0d at step %0d", data_word[23:18], steps[index]));
      check(info_word[30:24] == 127, "abort logged by the controller");
      apb_write(`YNK_G_LOG_POP, 1);
      rt_idle[12*VC+held[index]] <= 1'b1;
    end
    apb_write(`YNK_G_DRAIN_TIMEOUT, 1024);
    finish_test("abort_steps");
  endtask

  // Test: ARB_CFG written, read back and driven to the router
  task automatic test_arb_cfg();
    logic [`YNK_LC_W-1:0] link_word;
    $display("test arb_cfg: immediate arbitration parameters");
    apb_write(node_addr(22, `YNK_R_ARB_CFG), 32'hffff_2a31);
    expect_read(node_addr(22, `YNK_R_ARB_CFG), 32'h0000_2a31, "ARB_CFG, upper bits zero");
    link_word = rt_cfg_link[22*`YNK_LC_W+:`YNK_LC_W];
    check(link_word[`YNK_LC_AGE_LIMIT] == 8'h31, "age limit port");
    check(link_word[`YNK_LC_STARVE_LIMIT] == 8'h2a, "starvation bound port");
    apb_write(node_addr(22, `YNK_R_ARB_CFG), 32'h0000_1040);
    finish_test("arb_cfg");
  endtask

  // Count cycles in which the commit is requested while an access holds the tree
  int commit_waits = 0;
  always @(posedge clk) begin
    if (dut.u_tree.u_part_ctrl.commit_req && !dut.u_tree.u_part_ctrl.commit_grant) commit_waits++;
  end

  // Test: APB reads hold the tree while the sequence reaches its commit
  task automatic test_commit_tree_busy();
    logic [31:0] status, status_before, value;
    logic [31:0] old_route, new_route;
    logic [31:0] seen[$];
    int first_new;
    int waits_total = 0;
    $display("test commit_tree_busy: commit requested during APB reads through the tree");
    old_route = 32'(xy_route(4, 2));

    // Release the held step at a different phase of the reads in each round
    for (int round = 0; round < 12; round++) begin
      new_route = 32'h0000_6c00 + 32'(round);
      apb_write(node_addr(20, `YNK_R_MEM_ROUTE), new_route);
      expect_read(node_addr(20, 64 + `YNK_R_MEM_ROUTE), old_route, "active MEM_ROUTE before");
      apb_read(`YNK_G_STATUS, status_before);
      commit_waits = 0;
      seen.delete();

      // Hold the response step, then read the active copy back to back across its release
      rt_idle[30*VC+`YNK_CLS_C_RSP] <= 1'b0;
      apb_write(`YNK_G_RECONF_CMD, 1);
      while (tni_stop != 5'b11111) @(posedge clk);
      repeat (20) @(posedge clk);
      fork
        begin
          for (int k = 0; k < 30; k++) begin
            apb_read(node_addr(20, 64 + `YNK_R_MEM_ROUTE), value);
            seen.push_back(value);
          end
        end
        begin
          repeat (30 + round) @(posedge clk);
          rt_idle[30*VC+`YNK_CLS_C_RSP] <= 1'b1;
        end
      join
      wait_reconf(status);

      // Check the outcome and that every read saw one whole copy
      check(!status[2], $sformatf("round %0d aborted", round));
      check(status[7:4] == status_before[7:4] + 4'd1, $sformatf("round %0d: epoch not advanced by one", round));
      first_new = -1;
      foreach (seen[k]) begin
        check(seen[k] == old_route || seen[k] == new_route, $sformatf("round %0d: read %0d returned %08h",
                                                                       round, k, seen[k]));
        if (seen[k] == new_route && first_new < 0) first_new = k;
        if (first_new >= 0)
          check(seen[k] == new_route, $sformatf("round %0d: read %0d returned the old copy after the new", round, k));
      end
      check(first_new > 0, $sformatf("round %0d: reads did not span the commit", round));
      expect_read(node_addr(20, 64 + `YNK_R_MEM_ROUTE), new_route, "active MEM_ROUTE after commit");
      check(rt_cfg_route[20*`YNK_RX_W+:15] == new_route[14:0], "port after commit");
      apb_read(`YNK_G_IRQ_STATUS, value);
      check(value[2], "reconfiguration done status");
      apb_write(`YNK_G_IRQ_STATUS, 4);
      $display("  round %0d: commit waited %0d cycles for the tree", round, commit_waits);
      waits_total += commit_waits;
      old_route = new_route;
    end
    check(waits_total > 0, "the commit never waited for the tree");
    finish_test("commit_tree_busy");
  endtask

  // TIMESTAMP advances by one every cycle
  longint stamp_cycle = 0;
  always @(posedge clk) stamp_cycle <= stamp_cycle + 1;

  // Note the command handshake and the release of the last stop
  longint command_cycle = 0;
  longint release_cycle = 0;
  logic [VC-1:0] stop_before = '0;
  always @(posedge clk) begin
    if (psel && penable && pready && pwrite && paddr == `YNK_G_RECONF_CMD) command_cycle <= stamp_cycle;
    if (stop_before != 0 && tni_stop == 0) release_cycle <= stamp_cycle;
    stop_before <= tni_stop;
  end

  task automatic test_reconf_cycles();
    logic [31:0] status;
    logic [31:0] cycles;
    $display("test reconf_cycles: RECONF_CYCLES against the command and the release seen at the NIs");
    apb_write(`YNK_G_RECONF_CMD, 1);
    wait_reconf(status);
    check(!status[2], "not aborted");
    apb_read(`YNK_G_RECONF_CYCLES, cycles);
    $display("  RECONF_CYCLES %0d, command to release %0d cycles", cycles,
             release_cycle - command_cycle);
    check(longint'(cycles) == release_cycle - command_cycle, "RECONF_CYCLES differs from the sequence length");
    apb_write(`YNK_G_IRQ_STATUS, 4);
    finish_test("reconf_cycles");
  endtask

  // An abort leaves no class with drain priority
  task automatic test_abort_prio();
    logic [31:0] status;
    $display("test abort_prio: drain priority cleared by an abort");
    apb_write(`YNK_G_DRAIN_TIMEOUT, 200);
    rt_idle[12*VC+`YNK_CLS_C_REQ] <= 1'b0;
    apb_write(`YNK_G_RECONF_CMD, 1);
    repeat (50) @(posedge clk);
    check(rt_drain_prio == 5'b00001, "C_REQ has drain priority during its step");
    wait_reconf(status);
    check(status[2], "aborted");
    check(rt_drain_prio == 0, $sformatf("drain priority %b after the abort", rt_drain_prio));
    rt_idle[12*VC+`YNK_CLS_C_REQ] <= 1'b1;
    apb_write(`YNK_G_DRAIN_TIMEOUT, 1536);
    repeat (10) @(posedge clk);
    apb_write(`YNK_G_LOG_POP, 1);
    apb_write(`YNK_G_IRQ_STATUS, 4);
    finish_test("abort_prio");
  endtask

  task automatic test_timestamp_step();
    logic [31:0] stamp[3];
    longint when[3];
    $display("test timestamp_step: three TIMESTAMP reads against the testbench's own cycle count");

    // Space the reads by one extra cycle once, so that one of the two gaps is odd
    for (int k = 0; k < 3; k++) begin
      if (k == 2) @(negedge clk);
      apb_read(`YNK_G_TIMESTAMP, stamp[k]);
      when[k] = stamp_cycle;
    end
    $display("  TIMESTAMP %0d, %0d, %0d at testbench cycles %0d, %0d, %0d", stamp[0], stamp[1], stamp[2],
             when[0], when[1], when[2]);
    check((when[2] - when[1]) == (when[1] - when[0]) + 1, "the reads are not one cycle apart in spacing");
    for (int k = 1; k < 3; k++)
      check(longint'(stamp[k] - stamp[k-1]) == when[k] - when[k-1],
            $sformatf("TIMESTAMP moved by %0d in %0d cycles", stamp[k] - stamp[k-1],
                      when[k] - when[k-1]));
    finish_test("timestamp_step");
  endtask

  // Raise a tile NI or target NI event as the controller sends a read of that node's EVENT,
  // so that the read finds the record before the fault manager does
  task automatic read_event_raced(int node, logic [3:0] code, logic [23:0] data,
                                  output logic [31:0] rdata);
    fork
      apb_read(node_addr(node, node < T ? `YNK_R_EVENT : `YNK_X_EVENT), rdata);
      begin
        @(negedge clk);
        while (!dut.u_tree.u_part_ctrl.grant_apb) @(negedge clk);
        if (node < T) begin
          tni_evt_valid[node] = 1'b1;
          tni_evt_code[node*4+:4] = code;
          tni_evt_data[node*24+:24] = data;
        end else begin
          xni_evt_valid[node-T] = 1'b1;
          xni_evt_code[(node-T)*4+:4] = code;
          xni_evt_data[(node-T)*24+:24] = data;
        end
        @(negedge clk);
        tni_evt_valid = '0;
        xni_evt_valid = '0;
      end
    join
  endtask

  // Test: an EVENT read clears the whole record
  task automatic test_event_read_clear();
    logic [31:0] rdata;
    $display("test event_read_clear: EVENT reads 0 after an APB read and after the log takes it");

    // Read a tile NI record over APB, then read it again
    read_event_raced(21, `YNK_EVT_STALE_RSP, 24'h37_9b17, rdata);
    check(rdata == {3'd0, 24'h37_9b17, `YNK_EVT_STALE_RSP, 1'b1}, $sformatf(
          "tile NI EVENT read %08h, the raised record expected", rdata));
    expect_read(node_addr(21, `YNK_R_EVENT), 0, "tile NI EVENT after its read");

    // The same at a target NI node
    read_event_raced(T + 3, `YNK_EVT_GRANT_RECLAIM, 24'h5c_a0f3, rdata);
    check(rdata == {3'd0, 24'h5c_a0f3, `YNK_EVT_GRANT_RECLAIM, 1'b1}, $sformatf(
          "target NI EVENT read %08h, the raised record expected", rdata));
    expect_read(node_addr(T + 3, `YNK_X_EVENT), 0, "target NI EVENT after its read");
    repeat (40) @(posedge clk);
    expect_read(`YNK_G_LOG_COUNT, 0, "records read over APB reach the log");

    // Let the fault manager move one record of each kind of node into the log
    raise_event(23, `YNK_EVT_SINK, 24'h21_4c05);
    pulse_ni_events(22, `YNK_EVT_TNI_TIMEOUT, 24'h6a_03d9, 5, `YNK_EVT_STALE_RSP, 24'h0f_f00f);
    repeat (60) @(posedge clk);
    expect_read(`YNK_G_LOG_COUNT, 3, "records in the log");
    expect_read(node_addr(23, `YNK_R_EVENT), 0, "router EVENT after the log took it");
    expect_read(node_addr(22, `YNK_R_EVENT), 0, "tile NI EVENT after the log took it");
    expect_read(node_addr(T + 5, `YNK_X_EVENT), 0, "target NI EVENT after the log took it");
    repeat (3) apb_write(`YNK_G_LOG_POP, 1);
    expect_read(`YNK_G_LOG_COUNT, 0, "log empty");
    finish_test("event_read_clear");
  endtask

  // Hold rst_n low for a number of cycles and wait for the start-up broadcast
  task automatic pulse_rst_n(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    wait (init_done);
  endtask

  // Reset one tile NI through its pin
  task automatic pulse_tile_pin(int tile);
    @(negedge clk);
    tile_pin_n[tile] = 1'b0;
    repeat (3) @(negedge clk);
    tile_pin_n[tile] = 1'b1;
    repeat (3) @(negedge clk);
  endtask

  // Test: rst_n of any length clears every reset epoch
  task automatic test_epoch_short_reset();
    logic [31:0] status;
    $display("test epoch_short_reset: rst_n of one and two cycles clears every reset epoch");
    ni_reset_model = 1'b1;
    for (int cycles = 1; cycles <= 2; cycles++) begin
      pulse_tile_pin(21);
      check(tni_epoch[21*4+:4] == 1, $sformatf("epoch 21 is %0d after its tile reset",
                                               tni_epoch[21*4+:4]));
      pulse_rst_n(cycles);
      for (int node = 0; node < T; node++) begin
        check(tni_epoch[node*4+:4] == 0, $sformatf("epoch %0d is %0d after a %0d-cycle rst_n",
                                                   node, tni_epoch[node*4+:4], cycles));
      end
      expect_read(node_addr(21, `YNK_R_STATUS), router_reset(21, `YNK_R_STATUS), $sformatf(
                  "STATUS 21 after a %0d-cycle rst_n", cycles));
      expect_read(node_addr(22, `YNK_R_STATUS), router_reset(22, `YNK_R_STATUS), $sformatf(
                  "STATUS 22 after a %0d-cycle rst_n", cycles));
    end

    // A transit-only bit still holds the NI in reset and advances its epoch
    apb_write(node_addr(21, `YNK_R_PART), router_reset(21, `YNK_R_PART) | 32'h200);
    apb_write(`YNK_G_RECONF_CMD, 1);
    wait_reconf(status);
    check(!status[2], "transit-only reconfiguration aborted");
    check(tni_transit[21] && !node_rst_n[21], "transit-only bit holds NI 21 in reset");
    check(tni_epoch[21*4+:4] == 1, $sformatf("epoch 21 is %0d with the transit-only bit set",
                                             tni_epoch[21*4+:4]));
    check(tni_epoch[22*4+:4] == 0, "epoch 22 kept");
    apb_write(`YNK_G_IRQ_STATUS, 4);
    ni_reset_model = 1'b0;
    finish_test("epoch_short_reset");
  endtask

  initial begin
    test_init();
    test_reset_values();
    test_first_access();
    test_pslverr();
    test_broadcast();
    test_epoch();
    test_events();
    test_commit();
    test_abort();
    test_isolate();
    test_isolate_xni();
    test_event_overrun();
    test_limit_words();
    test_mrsp_route();
    test_tree_regs();
    test_event_codes();
    test_abort_steps();
    test_arb_cfg();
    test_commit_tree_busy();
    test_timestamp_step();
    test_reconf_cycles();
    test_abort_prio();
    test_event_read_clear();
    test_epoch_short_reset();
    print_totals();
    $finish;
  end

  // Watchdog
  initial begin
    #4000000;
    $display("FAIL watchdog");
    print_totals(1'b1);
    $finish;
  end

endmodule
