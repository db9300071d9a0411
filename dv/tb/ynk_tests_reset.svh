// Reset cut tests

  // Tile resets while every tile writes to one controller
  task partial_pkt_open();
    int list[$];
    int ctrl = 0;
    int victim = e.tiles - 1;
    int round;
    bit found;

    // Load the M_REQ network toward one controller and reset the tile until a packet is cut
    pick_tiles(list, 8);
    if (!(victim inside {list})) list.push_back(victim);
    for (round = 0; round < 8 && !found; round++) begin
      foreach (list[index]) begin
        for (int count = 0; count < 8; count++) begin
          e.submit(e.burst(list[index], 1, line_at(list[index], ctrl, 300 + 16 * round + count),
                           1, 5, `YNK_BURST_INCR, count % 4));
        end
      end
      e.cycles(60 + $urandom_range(0, 40));
      @(negedge e.ctl.clk);
      e.ctl.tile_rst_n[victim] = 1'b0;
      cut_tile(victim);
      e.cycles(20);
      @(negedge e.ctl.clk);
      e.ctl.tile_rst_n[victim] = 1'b1;
      e.sb.lossy[victim] = 0;
      e.drain(60000);
      e.find_event(`YNK_EVT_TRUNCATED, found);
      $display("[%0d] reset %0d of tile %0d, truncated request %0s", ynk_tb_cycle, round + 1,
               victim, found ? "logged" : "not logged");
    end
    if (!found) e.sb.error("no reset cut a write packet open");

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
