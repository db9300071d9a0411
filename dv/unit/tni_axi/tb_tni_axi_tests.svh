// Tile NI AXI side tests

  localparam addr_t MEM_BASE = 40'h01_0000_0000;

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Random burst that keeps clear of bursts in flight
  task automatic random_burst(bit allow_errors, int max_outstanding = 24);
    int tries = 0;
    while (outstanding >= max_outstanding) @(posedge clk);
    forever begin
      int id = $urandom % 16;
      bit write = $urandom % 2;
      int size = $urandom % (MAXS + 1);
      int pick = $urandom % 100;
      int burst = (pick < 60) ? 1 : (pick < 85) ? 2 : 0;
      int len;
      addr_t addr = MEM_BASE + addr_t'($urandom % 65536);
      logic [3:0] cache = ($urandom % 4 == 0) ? 4'h0 : 4'h2;
      addr_t a[$];
      if (burst == 1) len = ($urandom % 4 == 0) ? $urandom % 64 : $urandom % 8;
      else if (burst == 2) len = (1 << (1 + $urandom % 4)) - 1;
      else len = $urandom % 16;
      if (burst == 2) addr = addr & ~((addr_t'(1) << size) - 1);
      if (burst == 1 && !allow_errors) begin
        addr_t bytes = addr_t'(1) << size;
        while (((addr & 12'hfff & ~(bytes - 1)) + bytes * addr_t'(len + 1)) > 4096) len = len / 2;
      end
      if (allow_errors && $urandom % 10 == 0) burst = 3;
      beat_addrs(addr, len, size, (burst == 3) ? 1 : burst, a);
      if (!range_conflict(a.min()[0] >> 6, a.max()[0] >> 6, write)) begin
        if (write) axi_write(id, addr, len, size, burst, cache);
        else axi_read(id, addr, len, size, burst, cache);
        return;
      end
      if (++tries > 8) begin
        @(posedge clk);
        tries = 0;
      end
    end
  endtask

  // AR handshake to the header reaching the wrapper's output register
  task automatic t_latency();
    $display("latency: AR handshake to header");
    wait_cycles(5);
    ar_edge = -1;
    head_edge = -1;
    axi_read(1, MEM_BASE + 40'h40, 0, MAXS, 1);
    drain();
    if (head_edge < 0 || ar_edge < 0) error("no header seen");
    else begin
      $display("  measured %0d cycles (budget %0d)", head_edge - ar_edge, LATENCY_BUDGET);
      if (head_edge - ar_edge > LATENCY_BUDGET) error("AR to header latency over budget");
    end
    finish_test("latency");
  endtask

  // Single beats of every size, written then read back
  task automatic t_sizes();
    $display("sizes: single beats of 1 to %0d bytes", STRB_W);
    for (int size = 0; size <= MAXS; size++)
      for (int k = 0; k < 4; k++) begin
        addr_t addr = MEM_BASE + 40'h1000 + addr_t'(size * 256 + k * 40);
        addr = addr & ~((addr_t'(1) << size) - 1);
        axi_write(size, addr, 0, size, 1);
        drain();
        axi_read(size, addr, 0, size, 1);
        axi_read(size, addr & ~addr_t'(LINE - 1), 1, MAXS, 1);
        drain();
      end
    finish_test("sizes");
  endtask

  // INCR, WRAP and FIXED bursts of every length class
  task automatic t_bursts();
    int id = 0;
    $display("bursts: INCR, WRAP, FIXED, narrow and unaligned");
    axi_write(2, MEM_BASE + 40'h4000, 127, MAXS, 1, 4'h2, 1);
    drain();
    axi_read(3, MEM_BASE + 40'h4000, 127, MAXS, 1);
    axi_read(4, MEM_BASE + 40'h4ff3, 255, 0, 1);
    drain();
    for (int size = 0; size <= MAXS; size++)
      for (int wrap = 1; wrap <= 4; wrap++) begin
        int len = (1 << wrap) - 1;
        addr_t addr = MEM_BASE + 40'h6000 + addr_t'(id * 96);
        addr = addr & ~((addr_t'(1) << size) - 1);
        axi_write(id % 16, addr, len, size, 2);
        drain();
        axi_read((id + 1) % 16, addr, len, size, 2);
        drain();
        id++;
      end
    for (int size = 0; size <= MAXS; size++) begin
      addr_t addr = MEM_BASE + 40'h7000 + addr_t'(size * 64 + 3);
      axi_write(5, addr, 15, size, 0);
      drain();
      axi_read(6, addr, 15, size, 0);
      axi_read(7, addr & ~addr_t'(LINE - 1), 1, MAXS, 1);
      drain();
    end
    for (int k = 0; k < 12; k++) begin
      addr_t addr = MEM_BASE + 40'h8000 + addr_t'(k * 131 + 5);
      int size = k % (MAXS + 1);
      axi_write(8, addr, 9 + k, size, 1);
      drain();
      axi_read(9, addr, 9 + k, size, 1);
      drain();
    end
    finish_test("bursts");
  endtask

  // Every error response, never forwarded
  task automatic t_errors();
    int start_count;
    $display("errors: illegal bursts, window and controller enable");
    start_count = mreq_packets;
    axi_read(1, MEM_BASE + 40'h1000 - addr_t'(2 * STRB_W), 3, MAXS, 1);
    axi_write(1, MEM_BASE + 40'h2000 - addr_t'(STRB_W), 1, MAXS, 1);
    axi_read(2, MEM_BASE + 40'h100, 3, MAXS, 3);
    axi_write(2, MEM_BASE + 40'h100, 0, 6, 1);
    axi_read(3, MEM_BASE + 40'h104, 3, MAXS, 2);
    axi_read(3, MEM_BASE + 40'h100, 2, MAXS, 2);
    axi_write(4, MEM_BASE + 40'h100, 16, 2, 0);
    axi_read(4, MEM_BASE + 40'h100, 255, 3, 3);
    drain();
    cfg_win_base = ADDR_WIDTH'(MEM_BASE);
    cfg_win_limit = ADDR_WIDTH'(MEM_BASE + 40'hffff);
    axi_read(5, MEM_BASE - 40'h40, 1, MAXS, 1);
    axi_write(5, MEM_BASE + 40'h10000 - addr_t'(STRB_W), 1, MAXS, 1);
    axi_read(6, MEM_BASE + 40'hfff0, 3, 3, 1);
    cfg_ctrl_en = 8'b1111_1011;
    axi_read(7, MEM_BASE + 40'h80, 0, 2, 1);
    axi_write(7, MEM_BASE + 40'h80 - addr_t'(2 * STRB_W), 3, MAXS, 1);
    axi_read(8, MEM_BASE + 40'h40, 16, 2, 0);
    drain();
    if (mreq_packets != start_count) error($sformatf("%0d rejected requests were forwarded", mreq_packets - start_count));
    axi_read(9, MEM_BASE + 40'h40, 1, MAXS, 1);
    axi_read(9, MEM_BASE + 40'h100, 1, MAXS, 1);
    drain();
    cfg_win_base = '0;
    cfg_win_limit = '1;
    cfg_ctrl_en = '1;
    finish_test("errors");
  endtask

  // Responses in order per ID, any order across IDs
  task automatic t_reorder();
    int saved_min = rsp_delay_min;
    int saved_max = rsp_delay_max;
    bit fast_first;
    $display("reorder: slow ID against fast ID, order within one ID");
    rsp_delay_min = 300;
    rsp_delay_max = 300;
    axi_read(1, MEM_BASE + 40'h2000, 0, MAXS, 1);
    axi_read(1, MEM_BASE + 40'h2040, 0, MAXS, 1);
    wait_cycles(20);
    rsp_delay_min = 2;
    rsp_delay_max = 4;
    axi_read(2, MEM_BASE + 40'h2080, 0, MAXS, 1);
    axi_read(3, MEM_BASE + 40'h20c0, 1, MAXS, 1);
    wait_cycles(100);
    fast_first = exp_r[2].size() == 0 && exp_r[3].size() == 0 && exp_r[1].size() == 2;
    if (!fast_first) error("fast IDs did not overtake the slow ID");
    drain();
    rsp_delay_min = 2;
    rsp_delay_max = 60;
    for (int k = 0; k < 40; k++) axi_read(k % 3, MEM_BASE + 40'h2100 + addr_t'(k * 64), k % 4, 4, 1);
    drain();
    rsp_delay_min = saved_min;
    rsp_delay_max = saved_max;
    finish_test("reorder");
  endtask

  // RETRY keeps the request, GRANT sends it again
  task automatic t_retry();
    int start_count = mreq_granted;
    $display("retry: every request refused once, then granted");
    retry_pct = 100;
    for (int k = 0; k < 6; k++) axi_write(k, MEM_BASE + 40'h3000 + addr_t'(k * 64 + LINE / 8), 3, MAXS - 2, 1);
    drain();
    for (int k = 0; k < 6; k++) axi_read(k + 6, MEM_BASE + 40'h3000 + addr_t'(k * 64), 1, MAXS, 1);
    drain();
    if (mreq_granted - start_count != 12) error($sformatf("%0d granted resends, expected 12", mreq_granted - start_count));
    sched_q.push_back('{3, 0, 0, 0, 1'b0, MEM_BASE, 0, 0, '0, '0, 1'b0, 1'b0, edge_count, KIND_GRANT});
    wait_cycles(20);
    if (mreq_granted - start_count != 12) error("a grant with nothing held caused a send");
    finish_test("retry");
  endtask

  // A held request that leaves the window completes with DECERR
  task automatic t_window_resend();
    int start_count = mreq_granted;
    int saved = grant_delay;
    $display("window: re-check on resend");
    retry_pct = 100;
    grant_delay = 60;
    exp_r[4].push_back('{'0, '0, `YNK_RESP_DECERR, 1'b1, -1});
    ar_q.push_back('{8'd4, MEM_BASE + 40'h3800, 0, MAXS, 1, 4'h2});
    outstanding++;
    wait_cycles(30);
    cfg_win_limit = ADDR_WIDTH'(MEM_BASE + 40'h37ff);
    drain();
    if (mreq_granted != start_count) error("request outside the window was sent again");
    cfg_win_limit = '1;
    line_busy.delete((MEM_BASE + 40'h3800) >> LINE_LSB);
    grant_delay = saved;
    finish_test("window resend");
  endtask

  // Device requests to one controller with one ID stay in order
  task automatic t_device();
    $display("device: same ID and controller, first refused");
    retry_pct = 100;
    device_check = 1;
    axi_write(5, MEM_BASE + 40'h5000, 1, MAXS, 1, 4'h0);
    axi_write(5, MEM_BASE + 40'h5200, 1, MAXS, 1, 4'h0);
    axi_write(5, MEM_BASE + 40'h5400, 1, MAXS, 1, 4'h0);
    drain();
    retry_pct = 0;
    axi_read(6, MEM_BASE + 40'h5000, 1, MAXS, 1, 4'h0);
    axi_read(6, MEM_BASE + 40'h5200, 1, MAXS, 1, 4'h0);
    drain();
    device_check = 0;
    finish_test("device order");
  endtask

  // A request to a line in flight waits for it
  task automatic t_same_line();
    $display("same line: read behind a refused write");
    retry_pct = 100;
    axi_write(1, MEM_BASE + 40'h5800, 1, MAXS, 1);
    wait_cycles(1);
    retry_pct = 0;
    axi_read(2, MEM_BASE + 40'h5800, 1, MAXS, 1);

    // Hold the second write a cycle, since one taken with the read would go first
    wait_cycles(1);
    axi_write(3, MEM_BASE + 40'h5800 + addr_t'(HALF / 2), 0, 2, 1);
    drain();
    axi_read(4, MEM_BASE + 40'h5800, 1, MAXS, 1);
    drain();
    finish_test("same line");
  endtask

  // A write and a read of one line accepted in one cycle, the write goes first
  task automatic t_same_cycle();
    int saved_gap = axi_gap;
    $display("same cycle: write and read of one line accepted together");
    axi_gap = 0;
    for (int pair = 0; pair < 8; pair++) begin
      addr_t line = MEM_BASE + 40'h7400 + addr_t'(pair * 64);

      // Leave the last address taken a write, then a read
      if (pair % 2 == 0) axi_write(5, line + 40'h1000, 0, MAXS, 1);
      else axi_read(5, line + 40'h1000, 0, MAXS, 1);
      drain();

      // Present both addresses together, the read expects the new data
      axi_write(6, line, 1, MAXS, 1);
      axi_read(7, line, 1, MAXS, 1);
      drain();
      if (aw_fire_edge != ar_fire_edge)
        error($sformatf("pair %0d: AW taken at %0d and AR at %0d, not in one cycle", pair,
                        aw_fire_edge, ar_fire_edge));
    end
    axi_gap = saved_gap;
    finish_test("same cycle");
  endtask

  // Timeout completes with SLVERR, the late answer for the reused tag is dropped
  task automatic t_timeout();
    int stale_start = evt_stale;
    int timeout_start = evt_timeout;
    int saved_min = rsp_delay_min;
    int saved_max = rsp_delay_max;
    $display("timeout: lost response, tag reused, then the late response");
    cfg_timeouts = {16'd256, 16'd4};
    drop_next = 1;
    exp_r[7].push_back('{'0, '0, `YNK_RESP_SLVERR, 1'b1, -1});
    ar_q.push_back('{8'd7, MEM_BASE + 40'h6800, 0, MAXS, 1, 4'h2});
    outstanding++;
    drain(400);
    if (evt_timeout != timeout_start + 1) error("no timeout event");
    cfg_timeouts = {16'd256, 16'd1024};
    rsp_delay_min = 150;
    rsp_delay_max = 150;
    axi_read(7, MEM_BASE + 40'h6840, 0, MAXS, 1);
    wait_cycles(30);
    if (dropped_q.size() != 1) error("controller model did not drop the request");
    else begin
      req_t late = dropped_q.pop_front();
      late.due = edge_count;
      sched_q.push_back(late);
    end
    wait_cycles(30);
    if (evt_stale != stale_start + 1) error("late response was not logged");
    rsp_delay_min = saved_min;
    rsp_delay_max = saved_max;
    drain();
    axi_read(7, MEM_BASE + 40'h6800, 0, MAXS, 1);
    drain();
    finish_test("timeout");
  endtask

  // Held requests that time out leave their held list
  task automatic t_held_timeout();
    int granted_start = mreq_granted;
    int saved = grant_delay;
    $display("held timeout: refused requests never granted in time");
    cfg_timeouts = {16'd256, 16'd6};
    retry_pct = 100;
    grant_delay = 400;
    for (int k = 0; k < 3; k++) begin
      exp_r[10+k].push_back('{'0, '0, `YNK_RESP_SLVERR, 1'b1, -1});
      ar_q.push_back('{8'(10 + k), MEM_BASE + 40'h6e00 + addr_t'(k * 512), 0, MAXS, 1, 4'h2});
      outstanding++;
    end
    drain(400);
    wait_cycles(450);
    if (mreq_granted != granted_start) error("timed-out request was sent again on a grant");
    for (int k = 0; k < 3; k++) line_busy.delete((MEM_BASE + 40'h6e00 + addr_t'(k * 512)) >> LINE_LSB);
    cfg_timeouts = {16'd256, 16'd1024};
    grant_delay = saved;
    retry_pct = 0;
    axi_read(10, MEM_BASE + 40'h6e00, 0, MAXS, 1);
    drain();
    finish_test("held timeout");
  endtask

  // A response packet cut by the network completes with SLVERR
  task automatic t_truncated();
    int trunc_before = evt_trunc;
    $display("truncated: read data closed by an error tail");
    truncate_next = 1;
    exp_r[11].push_back('{'0, '0, `YNK_RESP_SLVERR, 1'b0, -1});
    exp_r[11].push_back('{'0, '0, `YNK_RESP_SLVERR, 1'b1, -1});
    ar_q.push_back('{8'd11, MEM_BASE + 40'h7400, 1, MAXS, 1, 4'h2});
    outstanding++;
    drain();
    if (evt_trunc != trunc_before + 1) error($sformatf("%0d TRUNCATED events for one cut read", evt_trunc - trunc_before));
    axi_read(11, MEM_BASE + 40'h7400, 1, MAXS, 1);
    drain();
    finish_test("truncated");
  endtask

  // An error on an early packet of a write reaches its B even when the next
  // packet is held back behind a read of its line
  task automatic t_split_error();
    addr_t line_a = MEM_BASE + 40'ha000;
    int saved_min = rsp_delay_min;
    int saved_max = rsp_delay_max;
    $display("split error: first packet of a write fails while the second waits");
    poison_en = 1;
    while (!poisoned(line_a) || poisoned(line_a + 64)) line_a += 64;
    rsp_delay_min = 200;
    rsp_delay_max = 200;
    axi_read(1, line_a + 64, 1, MAXS, 1);
    wait_cycles(20);
    rsp_delay_min = 2;
    rsp_delay_max = 4;
    axi_write(2, line_a + 64 - addr_t'(LINE), 3, MAXS, 1);
    drain();
    rsp_delay_min = saved_min;
    rsp_delay_max = saved_max;
    finish_test("split error");
  endtask

  // One ID streaming fast, so entries retire in the cycle a successor links
  task automatic t_same_id_stream();
    int saved_min = rsp_delay_min;
    int saved_max = rsp_delay_max;
    $display("same ID stream: short reads and writes on one ID each");
    rsp_delay_min = 0;
    rsp_delay_max = 3;
    for (int k = 0; k < 400; k++) begin
      while (outstanding >= 12) @(posedge clk);
      if (k % 3 == 2) axi_write(1, MEM_BASE + 40'hc000 + addr_t'((k % 64) * 64 + 32), 0, MAXS, 1);
      else axi_read(0, MEM_BASE + 40'he000 + addr_t'((k % 64) * 64), 0, MAXS, 1);
      if (k % 100 == 99) $display("  %0d bursts issued", k + 1);
    end
    drain();
    rsp_delay_min = saved_min;
    rsp_delay_max = saved_max;
    finish_test("same ID stream");
  endtask

  // Reads to distinct lines leave one per cycle
  task automatic t_throughput();
    int count = (TNI_ENTRIES < 32) ? TNI_ENTRIES : 32;
    $display("throughput: %0d single-line reads back to back", count);
    wait_cycles(5);
    first_head_edge = -1;
    for (int k = 0; k < count; k++) axi_read(k % 16, MEM_BASE + 40'h9000 + addr_t'(k * 64), 0, MAXS, 1);
    drain();
    $display("  %0d headers in %0d cycles", count, last_head_edge - first_head_edge + 1);
    if (last_head_edge - first_head_edge + 1 > count + 4) error("reads are not pipelined");
    finish_test("throughput");
  endtask

  // A response from another epoch is dropped
  task automatic t_stale_epoch();
    int stale_before = evt_stale;
    $display("stale epoch: response of another epoch ahead of the right one");
    stale_epoch_next = 1;
    axi_read(8, MEM_BASE + 40'h6900, 1, MAXS, 1);
    drain();
    if (evt_stale != stale_before + 1) error("stale-epoch response was not logged");
    finish_test("stale epoch");
  endtask

  // Injection stops at packet boundaries
  task automatic t_stop();
    int start_count;
    $display("stop: M_REQ injection held");
    cfg_stop_mreq = 1;
    wait_cycles(2);
    start_count = mreq_packets;
    for (int k = 0; k < 6; k++) axi_read(k, MEM_BASE + 40'h6a00 + addr_t'(k * 64), 1, MAXS, 1);
    axi_write(9, MEM_BASE + 40'h6c00, 1, MAXS, 1);
    wait_cycles(80);
    if (mreq_packets != start_count) error("request injected while stopped");
    if (!idle_mreq) error("idle_mreq low while stopped");
    cfg_stop_mreq = 0;
    drain();
    finish_test("stop");
  endtask

  // A packet loaded before the stop waits whole, as the injection stage holds its head, and the
  // class reads idle
  task automatic t_stop_loaded();
    int start_count;
    $display("stop loaded: M_REQ stopped with a whole packet waiting for the port");
    mreq_stall = 100;
    start_count = mreq_packets;
    axi_read(3, MEM_BASE + 40'h6e00, 1, MAXS, 1);
    for (int k = 0; k < 200 && !mreq_valid; k++) wait_cycles(1);
    if (!mreq_valid) error("read never reached the M_REQ port");
    cfg_stop_mreq = 1;
    for (int k = 0; k < 60; k++) begin
      wait_cycles(1);
      if (!idle_mreq) error("idle_mreq low with only a whole packet held by the stop");
    end
    if (mreq_packets != start_count) error("held packet injected while stopped");
    cfg_stop_mreq = 0;
    mreq_stall = 0;
    drain();
    if (mreq_packets != start_count + 1) error("held packet not injected after the stop");
    finish_test("stop loaded");
  endtask

  // Token bucket bounds the request rate
  task automatic t_regulator();
    longint start;
    longint elapsed;
    int requests = 40;
    $display("regulator: 1/4 flit per cycle, depth 8");
    cfg_token = {1'b1, 15'd8, 16'd64};
    wait_cycles(40);
    start = edge_count;
    for (int k = 0; k < requests; k++) axi_read(k % 8, MEM_BASE + 40'h7800 + addr_t'(k * 64), 0, MAXS, 1);
    drain();
    elapsed = edge_count - start;
    $display("  %0d reads of 3 flits took %0d cycles", requests, elapsed);
    // Depth 8, two charges of overdraft and one refill of overshoot at 1/4 flit
    if (elapsed < (requests * 3 - 8 - 2 * 4 - 1) * 4) error("regulator let requests through too fast");
    if (elapsed > (requests * 3) * 4 + 200) error("regulator held requests too long");
    cfg_token = 0;
    finish_test("regulator");
  endtask

  // Exact bucket count with no refill
  task automatic t_regulator_exact();
    int start_count;
    $display("regulator exact: depth 6, no refill, one single-beat read at a time");

    // Fill the bucket to its cap while it is disabled, then enable it
    cfg_token = {1'b0, 15'd6, 16'd0};
    wait_cycles(4);
    cfg_token = {1'b1, 15'd6, 16'd0};
    wait_cycles(4);

    // Charge 3 flits per read, so the level goes 6, 3, 0 and the third read waits
    start_count = mreq_packets;
    for (int k = 0; k < 2; k++) begin
      axi_read(k, MEM_BASE + 40'h7c00 + addr_t'(k * 64), 0, MAXS, 1);
      drain();
    end
    if (mreq_packets != start_count + 2) error("first two reads not injected from a full bucket");
    axi_read(2, MEM_BASE + 40'h7c80, 0, MAXS, 1);
    wait_cycles(600);
    if (mreq_packets != start_count + 2) error("read injected from an empty bucket with no refill");

    // Disabling the bucket lets the held read go
    cfg_token = 0;
    drain();
    if (mreq_packets != start_count + 3) error("held read not injected after the bucket was disabled");
    finish_test("regulator exact");
  endtask

  // A bucket enabled with no depth and no refill lets nothing through
  task automatic t_regulator_empty();
    int start_count;
    $display("regulator empty: enabled with depth 0 and rate 0 while a read waits at the stop");
    cfg_token = 32'd0;
    cfg_stop_mreq = 1;
    start_count = mreq_packets;
    axi_read(0, MEM_BASE + 40'h7d00, 0, MAXS, 1);
    wait_cycles(60);
    if (mreq_packets != start_count) error("read injected while M_REQ was stopped");

    // Enable the bucket in the cycle the stop is released, so the read meets its first level
    @(negedge clk);
    cfg_token = {1'b1, 15'd0, 16'd0};
    cfg_stop_mreq = 0;
    wait_cycles(300);
    if (mreq_packets != start_count) error("read injected from a bucket held at a cap of zero");

    cfg_token = 0;
    drain();
    if (mreq_packets != start_count + 1) error("held read not injected after the bucket was disabled");
    finish_test("regulator empty");
  endtask

  // Random traffic with back-pressure on every channel
  task automatic t_random(string name, int count, int gap, int stall, int retries, bit errors_on);
    $display("%s: %0d random bursts", name, count);
    axi_gap = gap;
    ready_stall = stall;
    mreq_stall = stall;
    retry_pct = retries;
    poison_en = errors_on;
    dirty_strb = errors_on;
    for (int k = 0; k < count; k++) begin
      random_burst(errors_on);
      if (k % 100 == 99) $display("  %0d bursts issued", k + 1);
    end
    drain(100000);
    finish_test(name);
  endtask

  // Reset in mid-traffic, then an access as soon as the ports open
  task automatic t_reset();
    $display("reset: tile reset under traffic");
    for (int k = 0; k < 20; k++) random_burst(0);
    wait_cycles(30);
    do_reset();
    tgt_mem = ref_mem;
    axi_read(3, MEM_BASE + 40'h40, 0, MAXS, 1);
    drain();
    finish_test("reset");
  endtask

  // Two single-beat reads leave RLAST high in both slots of the R queue, whose storage is
  // not reset. RLAST must still be low in every cycle of the reset that follows.
  task automatic t_reset_last();
    int high_start;
    $display("reset last: RLAST low through a reset after single-beat reads");
    tgt_mem = ref_mem;
    axi_read(4, MEM_BASE + 40'h5000, 0, MAXS, 1);
    axi_read(5, MEM_BASE + 40'h5040, 0, MAXS, 1);
    drain();
    high_start = rlast_in_reset;
    do_reset();
    if (rlast_in_reset != high_start)
      error($sformatf("RLAST high in %0d cycles of a 4-cycle reset", rlast_in_reset - high_start));
    axi_read(4, MEM_BASE + 40'h5000, 0, MAXS, 1);
    drain();
    finish_test("reset last");
  endtask

  // A response from before a reset never completes the entry that reuses its tag
  task automatic t_reset_epoch();
    req_t old_rsp;
    int stale_start;
    int saved_min = rsp_delay_min;
    int saved_max = rsp_delay_max;
    $display("reset epoch: response from before the reset, same tag and generation");
    do_reset();
    drop_next = 1;
    axi_read(2, MEM_BASE + 40'h9800, 0, MAXS, 1);
    wait_cycles(30);
    if (dropped_q.size() != 1) error("controller model did not hold the request");
    else old_rsp = dropped_q.pop_front();
    do_reset();
    cfg_epoch = cfg_epoch + 1'b1;
    tgt_mem = ref_mem;
    stale_start = evt_stale;
    rsp_delay_min = 100;
    rsp_delay_max = 100;
    axi_read(2, MEM_BASE + 40'h9840, 0, MAXS, 1);
    wait_cycles(20);
    old_rsp.due = edge_count;
    sched_q.push_back(old_rsp);
    wait_cycles(20);
    if (evt_stale != stale_start + 1) error("response from the old epoch was not logged");
    rsp_delay_min = saved_min;
    rsp_delay_max = saved_max;
    drain();
    finish_test("reset epoch");
  endtask

  // Read data and write ack heads that carry the error mark themselves
  task automatic t_truncated_head();
    int trunc_before = evt_trunc;
    $display("truncated head: RDATA and WACK heads closed with ERR");
    truncate_head_next = 1;
    exp_r[12].push_back('{'0, '0, `YNK_RESP_SLVERR, 1'b0, -1});
    exp_r[12].push_back('{'0, '0, `YNK_RESP_SLVERR, 1'b1, -1});
    ar_q.push_back('{8'd12, MEM_BASE + 40'h7600, 1, MAXS, 1, 4'h2});
    outstanding++;
    drain();
    if (truncate_head_next) error("read was never answered");
    truncate_head_next = 1;
    axi_write(13, MEM_BASE + 40'h7640, 1, MAXS, 1);
    exp_b[13][$].resp = `YNK_RESP_SLVERR;
    drain();
    if (truncate_head_next) error("write was never answered");
    if (evt_trunc != trunc_before + 2) error($sformatf("%0d TRUNCATED events for two cut heads", evt_trunc - trunc_before));
    axi_read(12, MEM_BASE + 40'h7600, 1, MAXS, 1);
    axi_read(13, MEM_BASE + 40'h7640, 1, MAXS, 1);
    drain();
    finish_test("truncated head");
  endtask

  // Window closed under a new read between its AR and its first injection
  int direct_rejects = 0;
  always @(posedge clk) if (rst_n && dut.direct_reject) direct_rejects++;

  task automatic t_window_first();
    int unsent = 0;
    int sent = 0;
    int rejects_start = direct_rejects;
    $display("window first: limit lowered 0 to 10 cycles after the AR handshake");
    collect_en = 1;
    collect_id = 14;
    for (int delay = 0; delay <= 10; delay++) begin
      addr_t addr = MEM_BASE + 40'h7a00 + addr_t'(delay * 64);
      longint fire_before = ar_fire_edge;
      int packets_before = mreq_packets;
      rbeat_t beat;
      collected_r.delete();
      ar_q.push_back('{8'd14, addr, 0, MAXS, 1, 4'h2});
      outstanding++;
      while (ar_fire_edge == fire_before) @(posedge clk);
      repeat (delay) @(posedge clk);
      cfg_win_limit = ADDR_WIDTH'(addr - 1);
      drain();
      cfg_win_limit = '1;

      // Sent reads return their data, refused ones DECERR
      if (collected_r.size() != 1) begin
        error($sformatf("delay %0d: %0d R beats, expected 1", delay, collected_r.size()));
        continue;
      end
      beat = collected_r[0];
      if (!beat.last) error($sformatf("delay %0d: RLAST low", delay));
      if (mreq_packets != packets_before) begin
        sent++;
        if (beat.resp != `YNK_RESP_OKAY) error($sformatf("delay %0d: sent read answered %0d", delay, beat.resp));
        for (int b = 0; b < STRB_W; b++)
          if (beat.data[((addr + addr_t'(b)) % STRB_W)*8+:8] !== ref_rd(addr + addr_t'(b))) begin
            error($sformatf("delay %0d: byte %0d of the sent read differs", delay, b));
            break;
          end
      end else begin
        unsent++;
        if (beat.resp != `YNK_RESP_DECERR)
          error($sformatf("delay %0d: unsent read answered %0d, expected DECERR", delay, beat.resp));
      end
    end
    collect_en = 0;
    $display("  %0d reads refused, %0d sent, %0d refused at injection", unsent, sent, direct_rejects - rejects_start);
    if (sent == 0 || unsent == 0) error("the sweep did not cross the injection");
    if (direct_rejects == rejects_start) error("no read was refused at its first injection");
    finish_test("window first");
  endtask

  // Wait for one entry timeout and check its record
  task automatic expect_timeout(int tag, int ctrl, string what);
    logic [`YNK_EVT_DATA_W-1:0] record;
    int waited = 0;
    while (timeout_events.size() == 0 && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    if (timeout_events.size() == 0) begin
      error($sformatf("%s never timed out", what));
      return;
    end
    record = timeout_events.pop_front();
    if (int'(record[`YNK_ED_DETAIL]) != tag) error($sformatf("timeout of entry %0d, expected %s in entry %0d",
                                                                record[`YNK_ED_DETAIL], what, tag));
    if (int'(record[`YNK_ED_DST]) != ctrl) error($sformatf("timeout names controller %0d, expected %0d",
                                                             record[`YNK_ED_DST], ctrl));
    if (record[`YNK_ED_CLS] != `YNK_CLS_M_REQ || record[`YNK_ED_PORT] != `YNK_PORT_L)
      error("timeout record class or port");
  endtask

  // Issue one read to be refused, answered after the given delay
  task automatic held_read(int id, addr_t addr, int delay, output int tag);
    int packets_before = mreq_packets;
    rsp_delay_min = delay;
    rsp_delay_max = delay;
    axi_read(id, addr, 0, MAXS, 1);
    while (mreq_packets == packets_before) @(posedge clk);
    tag = last_tag;
  endtask

  // Grant one held request of a controller and wait for its resend
  task automatic grant_one(int ctrl, string what);
    int granted_before = mreq_granted;
    int waited = 0;
    sched_q.push_back('{ctrl, 0, 0, int'(cfg_epoch), 1'b0, MEM_BASE, 0, 0, '0, '0, 1'b0, 1'b0, edge_count, KIND_GRANT});
    while (mreq_granted == granted_before && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (mreq_granted == granted_before) error($sformatf("%s was not sent again on a grant", what));
  endtask

  // A granted resend leaves ahead of first sends that were queued before its GRANT. Only the
  // output register and the next register can already hold first sends.
  task automatic t_resend_first();
    int saved = grant_delay;
    int packets_release;
    int granted_before;
    int position = -1;
    int waited = 0;
    $display("resend first: a GRANT arrives while eight first sends wait at a stalled port");
    retry_pct = 100;
    grant_delay = 100;
    begin
      int packets_before = mreq_packets;
      axi_read(0, MEM_BASE + 40'h5000, 0, MAXS, 1);
      while (mreq_packets == packets_before) @(posedge clk);
    end
    retry_pct = 0;

    // Stall the port and queue eight reads behind it until the GRANT has arrived
    mreq_stall = 100;
    for (int k = 1; k <= 8; k++) axi_read(k, MEM_BASE + 40'h5000 + addr_t'(k * 64), 0, MAXS, 1);
    wait_cycles(grant_delay + 60);

    // Release the port and find the resend among the packets that follow
    packets_release = mreq_packets;
    granted_before = mreq_granted;
    mreq_stall = 0;
    while (mreq_granted == granted_before && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    if (mreq_granted == granted_before) error("the held read was not sent again");
    else position = mreq_packets - packets_release;
    $display("  resend was packet %0d after the release", position);
    if (position > 3) error($sformatf("resend left as packet %0d after the release, limit 3", position));
    drain();
    grant_delay = saved;
    finish_test("resend first");
  endtask

  // Held entries that expire at the tail and in the middle of their held list
  task automatic t_held_expiry();
    int saved_grant = grant_delay;
    int saved_min = rsp_delay_min;
    int saved_max = rsp_delay_max;
    int tag_a, tag_b, tag_c;
    addr_t base = MEM_BASE + 40'hb000;
    int ctrl = ctrl_of(base);
    $display("held expiry: oldest held entry last or in the middle of its list");
    cfg_timeouts = {16'd256, 16'd12};
    retry_pct = 100;
    grant_delay = 100000;
    timeout_events.delete();

    // A refused after B, so A is the tail and expires first
    exp_r[1].push_back('{'0, '0, `YNK_RESP_SLVERR, 1'b1, -1});
    ar_q.push_back('{8'd1, base, 0, MAXS, 1, 4'h2});
    outstanding++;
    begin
      int packets_before = mreq_packets;
      rsp_delay_min = 150;
      rsp_delay_max = 150;
      while (mreq_packets == packets_before) @(posedge clk);
      tag_a = last_tag;
    end
    wait_cycles(100);
    held_read(2, base + 40'h200, 2, tag_b);
    expect_timeout(tag_a, ctrl, "tail entry");
    if (timeout_events.size() != 0) error("more than one entry timed out");
    held_read(3, base + 40'h400, 2, tag_c);
    wait_cycles(10);
    grant_one(ctrl, "head entry");
    if (last_tag != tag_b) error($sformatf("grant sent entry %0d, expected the head %0d", last_tag, tag_b));
    grant_one(ctrl, "entry appended after the expiry");
    if (last_tag != tag_c) error($sformatf("grant sent entry %0d, expected %0d", last_tag, tag_c));
    drain(600);
    line_busy.delete(base >> LINE_LSB);

    // A refused between B and C, so A sits in the middle when it expires
    exp_r[4].push_back('{'0, '0, `YNK_RESP_SLVERR, 1'b1, -1});
    ar_q.push_back('{8'd4, base + 40'h600, 0, MAXS, 1, 4'h2});
    outstanding++;
    begin
      int packets_before = mreq_packets;
      rsp_delay_min = 150;
      rsp_delay_max = 150;
      while (mreq_packets == packets_before) @(posedge clk);
      tag_a = last_tag;
    end
    wait_cycles(100);
    held_read(5, base + 40'h800, 2, tag_b);
    wait_cycles(20);
    held_read(6, base + 40'ha00, 40, tag_c);
    expect_timeout(tag_a, ctrl, "middle entry");
    if (timeout_events.size() != 0) error("more than one entry timed out");
    grant_one(ctrl, "head entry");
    if (last_tag != tag_b) error($sformatf("grant sent entry %0d, expected the head %0d", last_tag, tag_b));
    grant_one(ctrl, "entry behind the expired one");
    if (last_tag != tag_c) error($sformatf("grant sent entry %0d, expected %0d", last_tag, tag_c));
    drain(600);
    line_busy.delete((base + 40'h600) >> LINE_LSB);
    if (timeout_events.size() != 0) error("a granted entry timed out");

    // Drop the grants the controller model scheduled for later
    for (int i = sched_q.size() - 1; i >= 0; i--) if (sched_q[i].kind == KIND_GRANT) sched_q.delete(i);
    cfg_timeouts = {16'd256, 16'd1024};
    grant_delay = saved_grant;
    rsp_delay_min = saved_min;
    rsp_delay_max = saved_max;
    retry_pct = 0;
    finish_test("held expiry");
  endtask

  task automatic run_tests();
    t_latency();
    t_sizes();
    t_bursts();
    t_errors();
    t_reorder();
    t_retry();
    t_resend_first();
    t_window_resend();
    t_window_first();
    t_device();
    t_same_line();
    t_same_cycle();
    t_timeout();
    t_held_timeout();
    t_held_expiry();
    t_truncated();
    t_truncated_head();
    t_throughput();
    t_split_error();
    t_same_id_stream();
    t_stale_epoch();
    t_stop();
    t_stop_loaded();
    t_regulator();
    t_regulator_exact();
    t_regulator_empty();
    t_random("backpressure", 300, 50, 50, 0, 0);
    t_random("random", 800, 10, 20, 10, 1);
    t_random("retry storm", 300, 20, 30, 50, 0);
    t_reset();
    t_reset_epoch();
    t_reset_last();
  endtask
