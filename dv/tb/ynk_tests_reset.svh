// Reset cut tests

  // Tile resets while every tile writes to one controller
  task partial_pkt_open();
    int list[$];
    int ctrl = 0;
    int victim = e.tiles - 1;
    int writes = 8;
    int cuts = 0;

    pick_tiles(list, 8);
    if (!(victim inside {list})) list.push_back(victim);
    for (int round = 0; round < 8; round++) begin
      bit found;
      int beats = 0;
      int waited = 0;
      int target = writes + round;

      // Load the M_REQ network toward one controller
      foreach (list[index]) begin
        for (int count = 0; count < writes; count++) begin
          e.submit(e.burst(list[index], 1, line_at(list[index], ctrl, 300 + 16 * round + count),
                           1, 5, `YNK_BURST_INCR, count % 4));
        end
      end

      // Wait for part of the tile's W beats. A write is injected whole after its last beat,
      // and two beats make three flits, so injection runs behind the W stream. Move the count
      // one beat a round so that the resets meet every flit of a packet.
      while (beats < target && waited < 20000) begin
        @(negedge e.ctl.clk);
        waited++;
        if (e.master[victim].vif.wvalid && e.master[victim].vif.wready) beats++;
      end
      if (beats < target) begin
        e.sb.error($sformatf("tile %0d took %0d of its %0d W beats in %0d cycles", victim, beats,
                             2 * writes, waited));
        break;
      end

      // Reset the tile as its W beat completes
      e.ctl.tile_rst_n[victim] = 1'b0;
      cut_tile(victim);
      e.cycles(20);
      @(negedge e.ctl.clk);
      e.ctl.tile_rst_n[victim] = 1'b1;
      e.sb.lossy[victim] = 0;
      e.drain(60000);
      e.find_event(`YNK_EVT_TRUNCATED, found);
      cuts += found;
      $display("[%0d] reset %0d of tile %0d at W beat %0d of %0d, truncated request %0s",
               ynk_tb_cycle, round + 1, victim, beats, 2 * writes,
               found ? "logged" : "not logged");
    end
    $display("[%0d] %0d of 8 resets cut a write packet open", ynk_tb_cycle, cuts);
    if (cuts == 0) e.sb.error("no reset cut a write packet open");

    // Check that every tile still reaches the controller
    foreach (list[index]) begin
      e.submit(e.burst(list[index], 1, line_at(list[index], ctrl, 450), 1, 5, `YNK_BURST_INCR));
      e.submit(e.burst(list[index], 0, line_at(list[index], ctrl, 451), 1, 5, `YNK_BURST_INCR));
    end
    e.drain(20000);
  endtask

  // Tile reset while the NI is out of credits for its L input
  task reset_tile_held();
    int victim = 0;
    int dest = e.tiles - 1;
    int cls = `YNK_CLS_C_REQ;
    int stalled = 0;
    int waited = 0;
    axi_burst read;
    axi_burst write;
    longint released_at;

    // Block the destination so the path back to the L input fills
    e.stream_rx[dest][cls].ready_gap = 100;
    for (int count = 0; count < 40; count++) e.send(e.message(victim, cls, dest, 2));

    // Wait until TREADY has stayed low for 200 cycles under TVALID
    while (stalled < 200 && waited < 20000) begin
      @(negedge e.ctl.clk);
      waited++;
      if (e.stream_tx[victim][cls].vif.tvalid && !e.stream_tx[victim][cls].vif.tready) stalled++;
      else stalled = 0;
    end
    if (stalled < 200) begin
      e.sb.error("the tile NI never ran out of credits for its L input");
      e.stream_rx[dest][cls].ready_gap = 0;
      e.drain(20000);
      return;
    end
    $display("[%0d] tile %0d stalled for %0d cycles, %0d messages accepted, %0d delivered",
             ynk_tb_cycle, victim, stalled, e.stream_tx[victim][cls].sent,
             e.stream_rx[dest][cls].received);

    // Reset the tile with its L input full
    e.ctl.tile_rst_n[victim] = 1'b0;
    cut_tile(victim);
    e.cycles(16);
    first_cycle_access(victim, read, write);
    @(negedge e.ctl.clk);
    e.ctl.tile_rst_n[victim] = 1'b1;
    released_at = ynk_tb_cycle + 1;
    e.sb.lossy[victim] = 0;

    // Release the destination and send again through the same input
    e.cycles(40);
    e.stream_rx[dest][cls].ready_gap = 0;
    for (int count = 0; count < 8; count++) e.send(e.message(victim, cls, dest, 2));
    e.drain(60000);
    check_first(read, write, released_at);
  endtask

  // Controller resets while every tile reads from it
  task reset_ctrl_rsp();
    int list[$];
    int victim = e.ctrls - 1;
    int round;
    int early = 0;
    bit found;

    // Delay every read at the controller so that all requests have left the network when it
    // is reset. A request sunk at the reset logs a SINK at the controller's node, and a
    // TRUNCATED of that tile's NI which meets it is only counted in EVENT_LOST.
    int saved_min = e.memory[victim].latency_min;
    int saved_max = e.memory[victim].latency_max;
    e.memory[victim].latency_min = 400;
    e.memory[victim].latency_max = 400;

    // Load the M_RSP network from one controller and reset it until a response is cut
    pick_tiles(list, 8);
    for (round = 0; round < 8 && !(found && early > 0); round++) begin
      axi_burst reads[$];
      longint reset_at;
      int seen = e.memory[victim].done_log.size();
      foreach (list[index]) begin
        for (int count = 0; count < 8; count++) begin
          axi_burst req = e.burst(list[index], 0,
                                  line_at(list[index], victim, 500 + 8 * round + count), 1, 5,
                                  `YNK_BURST_INCR, count % 4);
          reads.push_back(req);
          e.submit(req);
        end
      end

      // Reset once responses are flowing
      while (e.memory[victim].done_log.size() - seen < reads.size() / 4) e.cycles(1);
      @(negedge e.ctl.clk);
      e.ctl.ctrl_rst_n[victim] = 1'b0;
      reset_at = ynk_tb_cycle;
      foreach (reads[index]) reads[index].may_fail = 1;
      e.cycles(16);
      @(negedge e.ctl.clk);
      e.ctl.ctrl_rst_n[victim] = 1'b1;

      // Read the log before the lost reads time out and log over it
      e.cycles(2000);
      e.find_event(`YNK_EVT_TRUNCATED, found);
      e.drain(60000);

      // Count reads that end in SLVERR well inside the entry timeout
      early = 0;
      foreach (reads[index]) begin
        if (reads[index].done && (`YNK_RESP_SLVERR inside {reads[index].rresp}) &&
            reads[index].done_cycle - reset_at < 2000)
          early++;
      end
      $display("[%0d] reset %0d of controller %0d, %0d early SLVERR reads, truncated response %0s",
               ynk_tb_cycle, round + 1, victim, early, found ? "logged" : "not logged");
    end
    if (!found || early == 0) e.sb.error("no reset cut a response packet open");
    e.memory[victim].latency_min = saved_min;
    e.memory[victim].latency_max = saved_max;

    // Check that the controller serves every tile again
    foreach (list[index]) begin
      e.submit(e.burst(list[index], 0, line_at(list[index], victim, 700), 1, 5, `YNK_BURST_INCR));
    end
    e.drain(20000);
  endtask

  // Last outputs of a tile NI and a target NI (-1 for none), or of every NI
  function int lasts_high(bit every, int tile, int ctrl, output string seen);
    int count = 0;
    seen = "";
    for (int index = 0; index < e.tiles; index++) begin
      if (!every && index != tile) continue;
      if (e.master[index].vif.rlast) begin
        seen = {seen, $sformatf(" tile %0d RLAST", index)};
        count++;
      end
      for (int cls = 0; cls < 3; cls++) begin
        if (e.stream_rx[index][cls].vif.tlast) begin
          seen = {seen, $sformatf(" tile %0d class %0d TLAST", index, cls)};
          count++;
        end
      end
    end
    for (int index = 0; index < e.ctrls; index++) begin
      if (!every && index != ctrl) continue;
      if (e.memory[index].vif.wlast) begin
        seen = {seen, $sformatf(" controller %0d WLAST", index)};
        count++;
      end
    end
    return count;
  endfunction

  // Give tile and controller a last beat to hold: two one-beat reads and a one-beat write
  task prime_lasts(int tile, int ctrl, int index);
    string seen;
    e.submit(e.burst(tile, 0, line_at(tile, ctrl, index), 0, 5, `YNK_BURST_INCR, 1));
    e.submit(e.burst(tile, 0, line_at(tile, ctrl, index + 1), 0, 5, `YNK_BURST_INCR, 2));
    e.submit(e.burst(tile, 1, line_at(tile, ctrl, index + 2), 0, 5, `YNK_BURST_INCR, 3));
    e.drain(20000);
    @(negedge e.ctl.clk);
    void'(lasts_high(0, tile, ctrl, seen));
    $display("[%0d] before the reset, last outputs high:%s", ynk_tb_cycle,
             seen == "" ? " none" : seen);
  endtask

  // Hold the resets low for a number of cycles and judge the last outputs at every negative
  // edge from the first one at which the reset values must show until the reset has ended
  task hold_resets(bit top, int tile, int ctrl, int length, string name);
    int bad = 0;
    int judged = 0;
    string seen;
    string first_seen = "";
    int settle = top ? 0 : 1;

    @(negedge e.ctl.clk);
    if (top) e.ctl.rst_n = 1'b0;
    if (!top && tile >= 0) e.ctl.tile_rst_n[tile] = 1'b0;
    if (!top && ctrl >= 0) e.ctl.ctrl_rst_n[ctrl] = 1'b0;
    for (int cycle = 0; cycle <= length; cycle++) begin
      @(negedge e.ctl.clk);
      if (cycle == length - 1) begin
        if (top) e.ctl.rst_n = 1'b1;
        if (!top && tile >= 0) e.ctl.tile_rst_n[tile] = 1'b1;
        if (!top && ctrl >= 0) e.ctl.ctrl_rst_n[ctrl] = 1'b1;
      end
      if (cycle < settle) continue;
      judged++;
      if (lasts_high(top, tile, ctrl, seen) != 0) begin
        bad++;
        if (first_seen == "") first_seen = $sformatf("after edge %0d:%s", cycle, seen);
      end
    end
    $display("[%0d] %s low for %0d cycles, a last output high in %0d of %0d cycles judged",
             ynk_tb_cycle, name, length, bad, judged);
    if (bad != 0) e.sb.error($sformatf("%s: last output high in reset, first %s", name, first_seen));
  endtask

  // Last outputs stay low through rst_n from power-up, and through tile_rst_n and ctrl_rst_n
  // after a last beat has passed, alone, together and with an access waiting at the end
  task reset_last();
    int tile = e.tiles - 1;
    int ctrl = e.ctrls - 1;
    axi_burst read;
    axi_burst write;
    longint released_at;
    e.knobs(0, 0, 0, 0);
    $display("[%0d] power-up rst_n of 5 cycles judged by the harness assertions, %0d failures",
             ynk_tb_cycle, ynk_tb_port_faults);

    // Tile and controller together
    prime_lasts(tile, ctrl, 10);
    cut_next(tile);
    hold_resets(0, tile, ctrl, 6, $sformatf("tile_rst_n[%0d] and ctrl_rst_n[%0d]", tile, ctrl));
    e.sb.lossy[tile] = 0;

    // Tile alone, with a read, a write and a message waiting when it ends
    prime_lasts(tile, ctrl, 20);
    cut_next(tile);
    fork
      hold_resets(0, tile, -1, 6, $sformatf("tile_rst_n[%0d]", tile));
      begin
        repeat (3) @(negedge e.ctl.clk);
        first_cycle_access(tile, read, write);
      end
    join
    released_at = ynk_tb_cycle;
    e.sb.lossy[tile] = 0;
    e.drain(20000);
    check_first(read, write, released_at);

    // Controller alone, with a read sent to it as it ends
    prime_lasts(tile, ctrl, 30);
    fork
      hold_resets(0, -1, ctrl, 6, $sformatf("ctrl_rst_n[%0d]", ctrl));
      begin
        e.cycles(5);
        e.submit(e.burst(0, 0, line_at(0, ctrl, 40), 0, 5, `YNK_BURST_INCR, 4));
      end
    join
    e.drain(20000);

    // Whole block, with accesses waiting when it ends
    prime_lasts(tile, ctrl, 50);
    fork
      hold_resets(1, -1, -1, 5, "rst_n");
      begin
        @(negedge e.ctl.clk);
        e.model.reset_regs();
        e.cycles(2);
        first_cycle_access(0, read, write);
      end
    join
    released_at = e.release_cycle;
    e.drain(40000);
    check_first(read, write, released_at);
  endtask

  // Cut a tile's agents one edge after its reset pin falls, as cut_tile does
  task cut_next(int tile);
    fork
      begin
        @(negedge e.ctl.clk);
        cut_tile(tile);
      end
    join_none
  endtask

  // Traffic after a power-up rst_n of one edge
  task reset_one_cycle();
    int list[$];
    $display("[%0d] power-up rst_n of one edge, %0d harness assertion failures", ynk_tb_cycle,
             ynk_tb_port_faults);

    // Write and read a line at every controller
    pick_tiles(list, 4);
    if (!(1 inside {list})) list.push_back(1);
    foreach (list[index]) begin
      int tile = list[index];
      for (int ctrl = 0; ctrl < e.ctrls; ctrl++) begin
        e.submit(e.burst(tile, 1, line_at(tile, ctrl, 90), 1, 5, `YNK_BURST_INCR, ctrl % 4));
        e.submit(e.burst(tile, 0, line_at(tile, ctrl, 90), 1, 5, `YNK_BURST_INCR, ctrl % 4));
      end
    end

    // Send messages, one over the east link of router (0,0)
    foreach (list[index]) begin
      e.send(e.message(list[index], `YNK_CLS_C_REQ, (list[index] + 1) % e.tiles, 2));
    end
    e.send(e.message(1, `YNK_CLS_C_REQ, 0, 2));
    e.drain(20000);
  endtask

  // STATUS epoch of every tile against the model
  task check_epochs(string when);
    bit [31:0] status;
    bit slverr;
    int wrong = 0;
    for (int tile = 0; tile < e.tiles; tile++) begin
      int expected = e.model.ni_epoch[tile] % 16;
      e.reg_read(e.node_reg(tile, `YNK_R_STATUS), status, slverr);
      if (slverr || status[14:11] != 4'(expected)) begin
        wrong++;
        if (wrong <= 4)
          e.sb.error($sformatf("%s: tile %0d STATUS %08h, epoch %0d, expected %0d", when, tile,
                               status, status[14:11], expected));
      end
    end
    $display("[%0d] %s: %0d of %0d tile epochs as expected", ynk_tb_cycle, when,
             e.tiles - wrong, e.tiles);
  endtask

  // Every reset epoch reads 0 after rst_n of one and of two cycles
  task epoch_short_reset();
    int tile = e.tiles / 2 - 1;
    for (int length = 1; length <= 2; length++) begin
      // Advance the epoch of one tile
      @(negedge e.ctl.clk);
      e.ctl.tile_rst_n[tile] = 1'b0;
      cut_tile(tile);
      e.cycles(3);
      @(negedge e.ctl.clk);
      e.ctl.tile_rst_n[tile] = 1'b1;
      e.sb.lossy[tile] = 0;
      e.cycles(4);
      check_epochs($sformatf("after tile_rst_n[%0d]", tile));

      // Pulse rst_n
      @(negedge e.ctl.clk);
      e.ctl.rst_n = 1'b0;
      e.model.reset_regs();
      repeat (length) @(negedge e.ctl.clk);
      e.ctl.rst_n = 1'b1;
      e.wait_init();
      check_epochs(length == 1 ? "after rst_n of 1 cycle" : "after rst_n of 2 cycles");

      // Tiles on both sides of it still serve reads
      e.submit(e.burst(tile, 0, line_at(tile, 0, 60 + length), 1, 5, `YNK_BURST_INCR));
      e.submit(e.burst(tile + 1, 0, line_at(tile + 1, e.ctrls - 1, 60 + length), 1, 5,
                       `YNK_BURST_INCR));
      e.drain(20000);
    end

    // The epoch counts again from 0
    @(negedge e.ctl.clk);
    e.ctl.tile_rst_n[tile] = 1'b0;
    cut_tile(tile);
    e.cycles(3);
    @(negedge e.ctl.clk);
    e.ctl.tile_rst_n[tile] = 1'b1;
    e.sb.lossy[tile] = 0;
    e.cycles(4);
    check_epochs($sformatf("after another tile_rst_n[%0d]", tile));
  endtask
