// Reset opening and drain tests

  // Check that a waiting read and message were taken exactly in the cycle given
  task check_taken_at(string which, axi_burst read, axis_msg msg, longint expected);
    $display("[%0d] %s: AR taken in cycle %0d, C_REQ beat in cycle %0d, expected %0d",
             ynk_tb_cycle, which, read.addr_cycle, msg.send_cycle, expected);
    if (read.addr_cycle != expected)
      e.sb.error($sformatf("%s: AR taken in cycle %0d, not %0d", which, read.addr_cycle, expected));
    if (msg.send_cycle != expected)
      e.sb.error($sformatf("%s: C_REQ beat taken in cycle %0d, not %0d", which, msg.send_cycle,
                           expected));
  endtask

  // An AXI read and a C_REQ message wait at the ports of one tile through rst_n and then
  // through its tile_rst_n, and each must be taken in the first cycle the reset table allows
  task first_access();
    int tile = e.tiles - 1;
    int partner = 0;
    axi_burst read;
    axis_msg msg;
    longint released_at;
    e.knobs(0, 0, 0, 0);

    // Whole block, taken YNK_INIT_CYCLES after the first edge with rst_n high
    $display("[%0d] rst_n with a read and a message waiting at tile %0d", ynk_tb_cycle, tile);
    @(negedge e.ctl.clk);
    e.ctl.rst_n = 1'b0;
    e.model.reset_regs();
    e.cycles(8);
    read = e.burst(tile, 0, line_at(tile, 0, 120), 1, 5, `YNK_BURST_INCR, 2);
    msg  = e.message(tile, `YNK_CLS_C_REQ, partner, 1);
    e.submit(read);
    e.send(msg);
    e.cycles(4);
    @(negedge e.ctl.clk);
    e.ctl.rst_n = 1'b1;
    released_at = ynk_tb_cycle + 1;
    e.drain(20000);
    check_taken_at("rst_n", read, msg, released_at + `YNK_INIT_CYCLES);

    // One tile, taken at the first edge after the one with tile_rst_n high
    $display("[%0d] tile_rst_n of tile %0d with a read and a message waiting", ynk_tb_cycle, tile);
    @(negedge e.ctl.clk);
    e.ctl.tile_rst_n[tile] = 1'b0;
    cut_tile(tile);
    e.cycles(8);
    read = e.burst(tile, 0, line_at(tile, 0, 121), 1, 5, `YNK_BURST_INCR, 2);
    msg  = e.message(tile, `YNK_CLS_C_REQ, partner, 1);
    e.submit(read);
    e.send(msg);
    e.cycles(4);
    @(negedge e.ctl.clk);
    e.ctl.tile_rst_n[tile] = 1'b1;
    released_at = ynk_tb_cycle + 1;
    e.sb.lossy[tile] = 0;
    e.drain(20000);

    // The NI reset register clears at edge R, so edge R + 1 is the first that can complete
    check_taken_at("tile_rst_n", read, msg, released_at + 1);
  endtask
