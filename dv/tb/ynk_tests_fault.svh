// Fault tests

  // One fault log entry as firmware reads it
  typedef struct {
    bit [31:0] info;
    bit [31:0] data;
  } log_entry_t;

  // Case registers by node and index, read from a case file ahead of loading it
  bit [31:0] case_reg[int][int];

  function int step_tile(int tile, int dir);
    int x = e.model.tile_x(tile);
    int y = e.model.tile_y(tile);
    case (dir)
      `YNK_DIR_N: y++;
      `YNK_DIR_E: x++;
      `YNK_DIR_S: y--;
      default: x--;
    endcase
    if (x < 0 || y < 0 || x >= e.mesh_x || y >= e.mesh_y) return -1;
    return tile_at(x, y);
  endfunction

  function int opposite(int dir);
    return (dir + 2) % 4;
  endfunction

  // Routers an XY route visits, both ends included
  function void xy_path(int src, int dst, output int path[$]);
    int x = e.model.tile_x(src);
    int y = e.model.tile_y(src);
    path.delete();
    path.push_back(src);
    while (x != e.model.tile_x(dst)) begin
      x += (e.model.tile_x(dst) > x) ? 1 : -1;
      path.push_back(tile_at(x, y));
    end
    while (y != e.model.tile_y(dst)) begin
      y += (e.model.tile_y(dst) > y) ? 1 : -1;
      path.push_back(tile_at(x, y));
    end
  endfunction

  // An XY route uses a router, or the link between two routers
  function bit xy_uses(int src, int dst, int router, int link_from = -1, int link_to = -1);
    int path[$];
    xy_path(src, dst, path);
    foreach (path[index]) begin
      if (path[index] == router) return 1;
      if (index > 0 && ((path[index-1] == link_from && path[index] == link_to) ||
                        (path[index-1] == link_to && path[index] == link_from)))
        return 1;
    end
    return 0;
  endfunction

  function int ctrl_tile(int ctrl);
    return tile_at(e.model.ctrl_x(ctrl), e.model.ctrl_y(ctrl));
  endfunction

  // Read the registers a case file writes, without loading it
  function void read_case(string path);
    int file = $fopen(path, "r");
    string line;
    case_reg.delete();
    if (file == 0) begin
      e.sb.error($sformatf("cannot open case file %s", path));
      return;
    end
    while ($fgets(line, file)) begin
      string op;
      bit [31:0] addr;
      bit [31:0] data;
      if ($sscanf(line, "%s %h %h", op, addr, data) != 3 || op != "W") continue;
      if (addr < `YNK_NODE_BASE) continue;
      case_reg[(addr-`YNK_NODE_BASE)/`YNK_NODE_STRIDE][((addr-`YNK_NODE_BASE)%`YNK_NODE_STRIDE)/4]
          = data;
    end
    $fclose(file);
  endfunction

  function bit [63:0] case_members(int tile);
    if (!case_reg.exists(tile)) return '0;
    return {case_reg[tile][`YNK_R_MEMBER_HI], case_reg[tile][`YNK_R_MEMBER_LO]} &
        e.model.tile_mask();
  endfunction

  function bit case_ctrl_enabled(int tile, int ctrl);
    bit [31:0] value;
    if (!case_reg.exists(tile)) return 0;
    value = case_reg[tile][`YNK_R_CTRL_EN];
    return value[ctrl];
  endfunction

  // A line inside the tile's window both before and after the case is committed
  function longint unsigned case_line(int tile, int ctrl, int index);
    longint unsigned base = e.model.win_base(tile);
    if (case_reg.exists(tile))
      base = {case_reg[tile][`YNK_R_WIN_BASE_HI], case_reg[tile][`YNK_R_WIN_BASE_LO]};
    return base + ((longint'(tile) + 1) << 20) + (longint'(index) << (6 + e.model.ctrl_bits)) +
        (longint'(ctrl) << 6);
  endfunction

  // Empty the log and clear the sticky interrupt bits before a fault
  task quiet_irq();
    log_entry_t entries[$];
    pop_log(entries);
    e.reg_write(`YNK_G_IRQ_STATUS, 6);
    e.cycles(4);
    if (ynk_fault_pkg::irq_level) e.sb.error("irq still high with the log empty and bits 1 and 2 cleared");
  endtask

  // Pop every entry of the log. Each entry is read and popped under a lock, because the
  // background log reader can pop at the same time.
  semaphore log_lock = new(1);

  task pop_log(output log_entry_t entries[$], input int limit = 64);
    log_entry_t entry;
    bit slverr;
    entries.delete();
    for (int count = 0; count < limit; count++) begin
      log_lock.get();
      e.reg_read(`YNK_G_LOG_INFO, entry.info, slverr);
      if (entry.info[31]) begin
        e.reg_read(`YNK_G_LOG_DATA, entry.data, slverr);
        e.reg_write(`YNK_G_LOG_POP, 1);
      end
      log_lock.put();
      if (!entry.info[31]) break;
      entries.push_back(entry);
    end
  endtask

  function string show_entry(log_entry_t entry);
    return $sformatf("node %0d code %0d cls %0d port %0d src %0d dst %0d detail %0d at %0d",
                     entry.info[30:24], entry.data[27:24], entry.data[2:0], entry.data[5:3],
                     entry.data[11:6], entry.data[17:12], entry.data[23:18], entry.info[23:0]);
  endfunction

  // Entries of one code from one node, and of one port when given
  function int count_entries(log_entry_t entries[$], int code, int node, int port = -1);
    int count = 0;
    foreach (entries[index]) begin
      if (entries[index].data[27:24] != code || entries[index].info[30:24] != node) continue;
      if (port >= 0 && entries[index].data[`YNK_ED_PORT] != port) continue;
      count++;
    end
    return count;
  endfunction

  // Wait for the interrupt pin, returns the cycles waited or -1
  task wait_irq(int limit, output int waited);
    waited = 0;
    while (!ynk_fault_pkg::irq_level && waited < limit) begin
      e.cycles(1);
      waited++;
    end
    if (!ynk_fault_pkg::irq_level) waited = -1;
  endtask

  // Fault log and interrupt
  // ------------------------------------------------------------------------------------------

  // Messages a tile addresses to itself are rejected and each logs one MSG_REJECT
  task reject_events(int tile, int count);
    for (int index = 0; index < count; index++) begin
      e.send(e.message(tile, `YNK_CLS_C_REQ, tile, 1));
      while (e.traffic_busy()) e.cycles(1);
      e.cycles(4);
    end
  endtask

  // A grant not used within GRANT_TIMEOUT is reclaimed and logged with the waiting tile
  task grant_reclaim();
    int ctrl = 0;
    int tile = e.tiles - 1;
    int node = `YNK_NODE_XNI_BASE + ctrl;
    int found = 0;
    log_entry_t entries[$];
    quiet_irq();

    // Admit one request at a time and hold it at the controller
    e.reg_write(e.node_reg(node, `YNK_X_QUOTA0), 32'h0000_0001);
    e.reconfigure();
    e.reg_write(e.node_reg(node, `YNK_X_GRANT_TIMEOUT), 32'd1);
    e.knobs(0, 0, 150, 200);
    for (int count = 0; count < 4; count++)
      e.submit(full_line(tile, count % 2, line_at(tile, ctrl, 700 + count), count));

    // No resend can arrive within one cycle of its GRANT, so every grant is reclaimed
    e.cycles(800);
    pop_log(entries);
    foreach (entries[index]) begin
      if (entries[index].data[27:24] != `YNK_EVT_GRANT_RECLAIM) continue;
      found++;
      if (entries[index].info[30:24] != node || entries[index].data[`YNK_ED_DST] != tile ||
          entries[index].data[`YNK_ED_SRC] != 0 || entries[index].data[`YNK_ED_DETAIL] != 0)
        e.sb.error($sformatf("GRANT_RECLAIM record %s, want node %0d and destination %0d",
                             show_entry(entries[index]), node, tile));
    end
    $display("[%0d] %0d GRANT_RECLAIM records from target NI %0d", ynk_tb_cycle, found, ctrl);
    if (found == 0) e.sb.error("no GRANT_RECLAIM logged with a one-cycle grant timeout");

    // Restore the timeout and the quota, and let every request finish
    e.reg_write(e.node_reg(node, `YNK_X_GRANT_TIMEOUT), 32'd256);
    e.reg_write(e.node_reg(node, `YNK_X_QUOTA0), 32'h0000_0040);
    e.reconfigure();
    e.knobs(0, 0, 0, 0);
    e.drain(60000);
    quiet_irq();
  endtask

  task fault_log();
    int tile = e.tiles - 1;
    bit [31:0] value;
    bit [31:0] lost;
    bit [31:0] count;
    bit [31:0] overflow;
    bit [31:0] status;
    bit slverr;
    log_entry_t entries[$];
    log_entry_t more[$];
    int logged;
    int popped_now;
    longint last_stamp;
    e.knobs(0, 0, 0, 0);

    // Fill the log past its depth
    $display("[%0d] sending 40 rejected messages from tile %0d", ynk_tb_cycle, tile);
    reject_events(tile, 40);
    e.cycles(e.event_wait(1));
    e.reg_read(e.node_reg(tile, `YNK_R_EVENT_LOST), lost, slverr);
    e.reg_read(`YNK_G_LOG_COUNT, count, slverr);
    e.reg_read(`YNK_G_LOG_OVERFLOW, overflow, slverr);
    $display("[%0d] LOG_COUNT %0d, LOG_OVERFLOW %0d, EVENT_LOST %0d", ynk_tb_cycle, count,
             overflow, lost);
    if (count != `YNK_LOG_DEPTH) e.sb.error($sformatf("LOG_COUNT %0d with 40 events, expected 32", count));
    if (count + overflow + lost != 40)
      e.sb.error($sformatf("%0d logged, %0d overflowed and %0d lost of 40 events", count,
                           overflow, lost));
    if (overflow == 0) e.sb.error("LOG_OVERFLOW stayed 0 past 32 events");
    e.reg_read(`YNK_G_IRQ_STATUS, status, slverr);
    if (status[1:0] != 2'b11) e.sb.error($sformatf("IRQ_STATUS %03b after the overflow", status[2:0]));
    if (!ynk_fault_pkg::irq_level) e.sb.error("irq low with the log full");

    // Mask and clear
    e.reg_write(`YNK_G_IRQ_MASK, 3);
    e.cycles(4);
    if (ynk_fault_pkg::irq_level) e.sb.error("irq high with bits 0 and 1 masked");
    e.reg_write(`YNK_G_IRQ_MASK, 1);
    e.cycles(4);
    if (!ynk_fault_pkg::irq_level) e.sb.error("irq low with the overflow bit unmasked");
    e.reg_write(`YNK_G_IRQ_STATUS, 2);
    e.cycles(4);
    e.reg_read(`YNK_G_IRQ_STATUS, status, slverr);
    if (status[1] || !status[0])
      e.sb.error($sformatf("IRQ_STATUS %03b after writing 1 to bit 1, expected 001", status[2:0]));
    if (ynk_fault_pkg::irq_level) e.sb.error("irq high after the overflow bit was cleared");
    e.reg_write(`YNK_G_IRQ_STATUS, 1);
    e.reg_read(`YNK_G_IRQ_STATUS, status, slverr);
    if (!status[0]) e.sb.error("writing 1 to IRQ_STATUS bit 0 cleared it while the log holds entries");
    e.reg_write(`YNK_G_IRQ_MASK, 0);
    e.cycles(4);
    if (!ynk_fault_pkg::irq_level) e.sb.error("irq low with entries in the log and no mask");

    // Pop ten entries in order
    pop_log(entries, 10);
    last_stamp = -1;
    foreach (entries[index]) begin
      log_entry_t entry = entries[index];
      if (entry.data[27:24] != `YNK_EVT_MSG_REJECT || entry.info[30:24] != tile ||
          entry.data[`YNK_ED_CLS] != `YNK_CLS_C_REQ || entry.data[`YNK_ED_PORT] != `YNK_PORT_L ||
          entry.data[`YNK_ED_SRC] != tile || entry.data[`YNK_ED_DST] != tile ||
          entry.data[`YNK_ED_DETAIL] != 2)
        e.sb.error($sformatf("entry %0d reads %s, expected a destination MSG_REJECT of tile %0d",
                             index, show_entry(entry), tile));
      if (longint'(entry.info[23:0]) < last_stamp)
        e.sb.error($sformatf("entry %0d is older than the one popped before it", index));
      last_stamp = entry.info[23:0];
    end
    e.reg_read(`YNK_G_LOG_COUNT, count, slverr);
    if (count != `YNK_LOG_DEPTH - 10) e.sb.error($sformatf("LOG_COUNT %0d after 10 pops", count));

    // New events while firmware pops the rest
    $display("[%0d] popping the rest while 6 more events arrive", ynk_tb_cycle);
    fork
      reject_events(tile, 6);
      begin
        for (int index = 0; index < 40; index++) begin
          pop_log(more, 1);
          if (more.size() == 0) break;
          entries.push_back(more[0]);
          e.cycles(8);
        end
      end
    join
    e.cycles(e.event_wait(1));
    pop_log(more);
    foreach (more[index]) entries.push_back(more[index]);
    e.reg_read(`YNK_G_LOG_OVERFLOW, value, slverr);
    e.reg_read(e.node_reg(tile, `YNK_R_EVENT_LOST), lost, slverr);
    logged = entries.size();
    $display("[%0d] %0d entries popped in all, LOG_OVERFLOW %0d, EVENT_LOST %0d", ynk_tb_cycle,
             logged, value, lost);
    if (logged + (value - overflow) + lost != 32 + 6)
      e.sb.error($sformatf("%0d popped, %0d more overflowed, %0d lost, of 38 events kept", logged,
                           value - overflow, lost));
    last_stamp = -1;
    foreach (entries[index]) begin
      if (longint'(entries[index].info[23:0]) < last_stamp)
        e.sb.error($sformatf("entry %0d popped out of order, %s", index, show_entry(entries[index])));
      last_stamp = entries[index].info[23:0];
    end

    // An empty log reads zero and drops the interrupt
    e.reg_read(`YNK_G_LOG_COUNT, count, slverr);
    e.reg_read(`YNK_G_LOG_INFO, value, slverr);
    e.reg_read(`YNK_G_LOG_DATA, status, slverr);
    if (count != 0 || value != 0 || status != 0)
      e.sb.error($sformatf("empty log reads count %0d, info %08h, data %08h", count, value, status));
    e.reg_write(`YNK_G_IRQ_STATUS, 2);
    e.cycles(4);
    e.reg_read(`YNK_G_IRQ_STATUS, status, slverr);
    if (status[1:0] != 0) e.sb.error($sformatf("IRQ_STATUS %03b with the log empty", status[2:0]));
    if (ynk_fault_pkg::irq_level) e.sb.error("irq high with the log empty");
    e.drain(2000);
  endtask

  // Garbage from one agent
  // ------------------------------------------------------------------------------------------

  function axi_burst bad_burst(int tile, bit write, int kind, int index);
    longint unsigned base = e.region(tile) + 16'h8000 + index * 16'h1000;
    axi_burst req;
    case (kind)
      0: req = e.burst(tile, write, base, 3, 5, 2'b11, index);
      1: req = e.burst(tile, write, base, 1, 6, `YNK_BURST_INCR, index);
      2: req = e.burst(tile, write, base, 2, 4, `YNK_BURST_WRAP, index);
      3: req = e.burst(tile, write, base + 8, 3, 4, `YNK_BURST_WRAP, index);
      4: req = e.burst(tile, write, base, 16, 2, `YNK_BURST_FIXED, index);
      5: req = e.burst(tile, write, base + 16'hfc0, 3, 5, `YNK_BURST_INCR, index);
      default: req = e.burst(tile, write, e.model.win_limit(tile) + 1 + index * 64, 1, 5,
                             `YNK_BURST_INCR, index);
    endcase
    return req;
  endfunction

  task garbage();
    int rogue;
    int outsider;
    int member;
    int list[$];
    int rejects = 0;
    int forged = 0;
    int seen_rejects = 0;
    int seen_stale = 0;
    bit [31:0] lost;
    bit [31:0] member_lost;
    bit [31:0] overflow;
    bit slverr;
    log_entry_t entries[$];
    axis_msg msg;
    axi_burst bad[$];
    int refused = 0;
    if (!need_case()) return;
    e.load_case(case_path);
    rogue = (e.tiles > 4) ? tile_at(1, 1) : 0;
    outsider = -1;
    member = -1;
    for (int tile = 0; tile < e.tiles; tile++) begin
      if (!e.model.members_of(rogue)[tile] && outsider < 0) outsider = tile;
      if (e.model.members_of(rogue)[tile] && tile != rogue && member < 0) member = tile;
    end
    if (outsider < 0 || member < 0) begin
      e.sb.error("the case gives the rogue tile no outsider or no other member");
      return;
    end
    $display("[%0d] rogue tile %0d, member %0d, outsider %0d", ynk_tb_cycle, rogue, member,
             outsider);
    e.knobs(0, 0, 0, 4);

    // Legal traffic of every other tile in both partitions
    for (int tile = 0; tile < e.tiles; tile++) begin
      bit [63:0] members = e.model.members_of(tile);
      if (tile == rogue) continue;
      list.push_back(tile);
      for (int count = 0; count < 8; count++) e.submit(e.random_burst(tile, count % 2));
      for (int count = 0; count < 6; count++) begin
        int dst = $urandom_range(e.tiles - 1);
        for (int step = 0; step < e.tiles && (!members[dst] || dst == tile); step++)
          dst = (dst + 1) % e.tiles;
        if (dst != tile) e.send(e.message(tile, count % 2 ? `YNK_CLS_C_RSP : `YNK_CLS_C_REQ,
                                          dst, 1 + count % 2));
      end
      e.send(e.message(tile, `YNK_CLS_C_SNP, 0, 1));
    end

    // Illegal bursts at full rate, every one checked in the order of the interface chapter
    for (int round = 0; round < 3; round++) begin
      for (int kind = 0; kind < 7; kind++) begin
        bad.push_back(bad_burst(rogue, 1, kind, round * 7 + kind));
        bad.push_back(bad_burst(rogue, 0, kind, round * 7 + kind));
      end
    end
    foreach (bad[index]) e.submit(bad[index]);

    // Messages outside the partition, too long, with a header-only first beat and a second one
    for (int round = 0; round < 2; round++) begin
      e.send(e.message(rogue, `YNK_CLS_C_REQ, outsider, 1));
      e.send(e.message(rogue, `YNK_CLS_C_RSP, outsider, 2));
      e.send(e.message(rogue, `YNK_CLS_C_REQ, member, 3));
      e.send(e.message(rogue, `YNK_CLS_C_RSP, member, 2, 1));
      e.send(e.message(rogue, `YNK_CLS_C_SNP, 0, 3));
      e.send(e.message(rogue, `YNK_CLS_C_SNP, 0, 2, 1));
      rejects += 6;
    end

    // Acks that match no snoop, and reserved TUSER bits on other classes
    msg = e.message(rogue, `YNK_CLS_C_RSP, member, 1, 1);
    msg.tuser = 16'h8000;
    msg.tid = 16'hf123;
    e.send(msg);
    msg = e.message(rogue, `YNK_CLS_C_RSP, member, 1);
    msg.tuser = 16'h8000;
    msg.tid = 16'h0ff7;
    e.send(msg);
    msg = e.message(rogue, `YNK_CLS_C_RSP, outsider, 1, 1);
    msg.tuser = 16'h8000;
    e.send(msg);
    rejects++;
    forged = 2;
    msg = e.message(rogue, `YNK_CLS_C_REQ, member, 1);
    msg.tuser = 16'hc0a5;
    e.send(msg);
    msg = e.message(rogue, `YNK_CLS_C_SNP, 0, 1);
    msg.tuser = 16'hc05a;
    e.send(msg);
    e.drain(60000);
    foreach (bad[index]) begin
      if (bad[index].done && (bad[index].write ? bad[index].bresp != `YNK_RESP_OKAY :
                              bad[index].rresp.size() != 0 && bad[index].rresp[0] != `YNK_RESP_OKAY))
        refused++;
    end
    $display("[%0d] %0d of %0d illegal bursts answered with an error response", ynk_tb_cycle,
             refused, bad.size());
    if (refused != bad.size())
      e.sb.error($sformatf("%0d of %0d illegal bursts got no error response", bad.size() - refused,
                           bad.size()));

    // The log holds one MSG_REJECT per rejected message and one STALE_ACK per forged ack
    pop_log(entries);
    foreach (entries[index]) begin
      log_entry_t entry = entries[index];
      if (entry.data[27:24] == `YNK_EVT_MSG_REJECT) begin
        seen_rejects++;
        if (entry.info[30:24] != rogue || entry.data[`YNK_ED_SRC] != rogue ||
            entry.data[`YNK_ED_PORT] != `YNK_PORT_L || !(entry.data[`YNK_ED_DETAIL] inside {1, 2}))
          e.sb.error($sformatf("MSG_REJECT record %s", show_entry(entry)));
        if (entry.data[`YNK_ED_DETAIL] == 2 && entry.data[`YNK_ED_DST] != outsider)
          e.sb.error($sformatf("destination reject names tile %0d, not the outsider, %s",
                               entry.data[`YNK_ED_DST], show_entry(entry)));
      end else if (entry.data[27:24] == `YNK_EVT_STALE_ACK) begin
        seen_stale++;
        if (entry.info[30:24] != member || entry.data[`YNK_ED_SRC] != rogue ||
            entry.data[`YNK_ED_DST] != member || entry.data[`YNK_ED_CLS] != `YNK_CLS_C_RSP)
          e.sb.error($sformatf("STALE_ACK record %s", show_entry(entry)));
      end else begin
        e.sb.error($sformatf("unexpected log entry %s", show_entry(entry)));
      end
    end
    e.reg_read(e.node_reg(rogue, `YNK_R_EVENT_LOST), lost, slverr);
    e.reg_read(e.node_reg(member, `YNK_R_EVENT_LOST), member_lost, slverr);
    e.reg_read(`YNK_G_LOG_OVERFLOW, overflow, slverr);
    $display("[%0d] %0d MSG_REJECT of %0d rejected messages with %0d lost at the node, %0d STALE_ACK of %0d forged acks with %0d lost, %0d overflowed",
             ynk_tb_cycle, seen_rejects, rejects, lost, seen_stale, forged, member_lost, overflow);
    if (seen_rejects + lost != rejects)
      e.sb.error($sformatf("%0d MSG_REJECT records and %0d lost for %0d rejected messages",
                           seen_rejects, lost, rejects));
    if (seen_stale + member_lost != forged)
      e.sb.error($sformatf("%0d STALE_ACK records and %0d lost for %0d forged acks", seen_stale,
                           member_lost, forged));
    if (overflow != 0) e.sb.error("the log overflowed");
  endtask

  // Fused tiles
  // ------------------------------------------------------------------------------------------

  // Reset with fuse straps set, which must be stable before rst_n is released
  task reset_fused(bit [63:0] fused);
    @(negedge e.ctl.clk);
    e.ctl.rst_n = 1'b0;
    e.ctl.fuse_disable = fused;
    repeat (10) @(negedge e.ctl.clk);
    e.ctl.rst_n = 1'b1;
    e.model.fuse = fused;
    e.model.reset_regs();
    e.wait_init();
  endtask

  // Every ready and valid output of a fused tile stays low
  task watch_inert(bit [63:0] fused, ref bit watching);
    while (watching) begin
      for (int tile = 0; tile < e.tiles; tile++) begin
        virtual ynk_axi_if axi = ynk_tile_axi_vif[tile];
        bit busy = 0;
        if (!fused[tile]) continue;
        busy = axi.awready || axi.wready || axi.arready || axi.bvalid || axi.rvalid;
        for (int cls = 0; cls < 3; cls++) begin
          busy |= ynk_tile_tx_vif[tile*3+cls].tready || ynk_tile_rx_vif[tile*3+cls].tvalid;
        end
        if (busy) e.sb.error($sformatf("fused tile %0d raised a ready or valid output", tile));
      end
      e.cycles(1);
    end
  endtask

  // Offer 0.3 flits per node per cycle among the live tiles only
  task offer_live(int window, int live[$], output longint offered, output longint accepted);
    real credit[64];
    longint start = ynk_tb_cycle;
    axis_msg msgs[$];
    offered  = 0;
    accepted = 0;
    for (int cycle = 0; cycle < window; cycle++) begin
      foreach (live[index]) begin
        int tile = live[index];
        credit[tile] += 0.3;
        while (credit[tile] > 0.0) begin
          int beats = $urandom_range(2);
          int dst = live[(index + 1 + $urandom_range(live.size() - 2)) % live.size()];
          axis_msg msg = e.message(tile, $urandom_range(1) ? `YNK_CLS_C_REQ : `YNK_CLS_C_RSP,
                                   dst, beats == 0 ? 1 : beats, beats == 0);
          credit[tile] -= msg.flits();
          offered += msg.flits();
          msgs.push_back(msg);
          e.send(msg);
        end
      end
      e.cycles(1);
    end
    foreach (msgs[index]) begin
      if (msgs[index].send_cycle > 0 && msgs[index].send_cycle <= start + window)
        accepted += msgs[index].flits();
    end
  endtask

  task fused_run(bit [63:0] fused);
    int live[$];
    int window = (e.tiles > 4) ? 1500 : 3000;
    longint offered;
    longint accepted;
    longint delivered_before;
    bit watching = 1;
    real rate;
    reset_fused(fused);
    for (int tile = 0; tile < e.tiles; tile++) if (!fused[tile]) live.push_back(tile);
    $display("[%0d] %0d tiles fused, %0d live", ynk_tb_cycle, e.tiles - live.size(), live.size());
    e.reg_check(`YNK_G_FUSE_LO);
    e.reg_check(`YNK_G_FUSE_HI);
    for (int tile = 0; tile < e.tiles; tile++) begin
      e.reg_check(e.node_reg(tile, `YNK_R_PART));
      e.reg_check(e.node_reg(tile, `YNK_R_MEMBER_LO));
      e.reg_check(e.node_reg(tile, `YNK_R_STATUS), 32'h0000_0030);
    end
    fork
      watch_inert(fused, watching);
    join_none
    e.knobs(10, 10, 0, 4);

    // Unicasts and snoops between the live tiles, many across the fused routers
    foreach (live[index]) begin
      int tile = live[index];
      for (int count = 0; count < 2 * live.size() && count < 12; count++) begin
        int other = live[(index + 1 + count % (live.size() - 1)) % live.size()];
        e.send(e.message(tile, count % 2 ? `YNK_CLS_C_RSP : `YNK_CLS_C_REQ, other, 1 + count % 2,
                         count % 4 == 2));
      end
      if (e.tiles <= 4 || index % 4 == 0) begin
        e.send(e.message(tile, `YNK_CLS_C_SNP, 0, 2));
        e.send(e.message(tile, `YNK_CLS_C_SNP, 0, 1, 1));
      end

      // Lines of every controller, so memory traffic crosses the fused routers too
      for (int ctrl = 0; ctrl < e.ctrls; ctrl++) begin
        e.submit(full_line(tile, 1, line_at(tile, ctrl, 40 + ctrl), ctrl % 4));
        e.submit(full_line(tile, 0, line_at(tile, ctrl, 40 + ctrl), ctrl % 4 + 4));
      end
    end

    // Nothing may be addressed to a fused tile
    for (int tile = 0; tile < e.tiles; tile++) begin
      if (fused[tile]) e.send(e.message(live[0], `YNK_CLS_C_REQ, tile, 1));
    end
    e.drain(60000);

    // Uniform load over the live tiles
    e.knobs(0, 0, 0, 0);
    delivered_before = e.sb.flits_delivered;
    offer_live(window, live, offered, accepted);
    rate = real'(offered) / (window * live.size());
    $display("[%0d] fused: offered %.3f, accepted %.3f flits per live node per cycle over %0d cycles",
             ynk_tb_cycle, rate, real'(accepted) / (window * live.size()), window);
    if (rate < 0.2999) e.sb.error($sformatf("offered load %.3f below 0.3", rate));
    if (accepted < offered * 0.97)
      e.sb.error($sformatf("only %0d of %0d offered flits accepted in the window", accepted,
                           offered));
    e.drain(60000);
    watching = 0;
  endtask

  // One fused tile inside the region, routed through as transit only
  task fuse_one();
    bit [63:0] fused = '0;
    fused[(e.tiles > 4) ? tile_at(3, 4) : tile_at(1, 0)] = 1;
    fused_run(fused);
  endtask

  // Two fused tiles, one of them a controller's router
  task fuse_two();
    bit [63:0] fused = '0;
    if (e.tiles > 4) begin
      fused[tile_at(0, 1)] = 1;
      fused[tile_at(1, 1)] = 1;
    end else begin
      fused[tile_at(0, 1)] = 1;
      fused[tile_at(1, 0)] = 1;
    end
    fused_run(fused);
  endtask

  // Offer a load from every live node, each message to a random other member of the
  // sender's partition, over a warm-up and a measured window
  task offer_members(int warmup, int window, int live[$], real rate,
                     output load_result_t result);
    real credit[64];
    int partners[64][$];
    longint start;
    longint finish;
    longint delivered_before;
    axis_msg msgs[$];
    result = '{default: 0};
    reseed();
    e.sb.keep_latency = 1;

    // List each live tile's partners
    foreach (live[index]) begin
      bit [63:0] members = e.model.members_of(live[index]);
      foreach (live[other]) begin
        if (live[other] != live[index] && members[live[other]])
          partners[live[index]].push_back(live[other]);
      end
    end
    $display("[%0d] offering %.3f flits per live node per cycle inside each partition, %0d cycles of warm-up and %0d measured",
             ynk_tb_cycle, rate, warmup, window);

    // Draw and offer
    for (int cycle = 0; cycle < warmup + window; cycle++) begin
      if (cycle == warmup) begin
        start = ynk_tb_cycle;
        delivered_before = e.sb.flits_delivered;
      end
      foreach (live[index]) begin
        int tile = live[index];
        if (partners[tile].size() == 0) continue;
        credit[tile] += rate;
        while (credit[tile] > 0.0) begin
          axis_msg msg = random_message(tile, partners[tile][draw(partners[tile].size())]);
          credit[tile] -= msg.flits();
          if (cycle >= warmup) result.offered += msg.flits();
          msgs.push_back(msg);
          e.send(msg);
        end
      end

      // Sample the backlog now and then
      if (cycle >= warmup && cycle % 256 == 0) begin
        foreach (live[index]) begin
          int backlog = backlog_of(live[index]);
          if (backlog > result.window_backlog_max) result.window_backlog_max = backlog;
        end
        if (cycle % 2048 == 0)
          $display("[%0d] %0d of %0d cycles offered, largest backlog so far %0d flits",
                   ynk_tb_cycle, cycle - warmup, window, result.window_backlog_max);
      end
      e.cycles(1);
    end
    finish = ynk_tb_cycle;
    result.delivered = e.sb.flits_delivered - delivered_before;

    // Backlog at the end, and what the NIs took inside the window
    foreach (live[index]) begin
      int backlog = backlog_of(live[index]);
      if (backlog > result.backlog_max) begin
        result.backlog_max  = backlog;
        result.backlog_tile = live[index];
      end
    end
    foreach (msgs[index]) begin
      if (msgs[index].send_cycle > start && msgs[index].send_cycle <= finish)
        result.accepted += msgs[index].flits();
    end
    e.sb.latency_stats(start + 1, finish, result.samples, result.latency_mean, result.latency_p99);
  endtask

  // Read the log and every node's event record, and sort what they hold for fuse_part. Each
  // rejected message raises one MSG_REJECT event at its sender's node, which ends as a
  // record in the log or in the node, or as a count in EVENT_LOST or LOG_OVERFLOW.
  task part_events(bit [63:0] fused, int rejects, int senders, inout bit [31:0] overflow_seen);
    log_entry_t entries[$];
    bit [31:0] data;
    bit [31:0] lost;
    bit [31:0] overflow;
    bit slverr;
    int seen_rejects = 0;
    int lost_total = 0;
    e.cycles(e.event_wait(1, senders));
    pop_log(entries);
    e.reg_read(`YNK_G_LOG_OVERFLOW, overflow, slverr);
    for (int node = 0; node < e.tiles; node++) begin
      log_entry_t pending;
      e.reg_read(e.node_reg(node, `YNK_R_EVENT), data, slverr);
      if (!data[0]) continue;
      pending.info = {1'b1, 7'(node), 24'd0};
      pending.data = {4'd0, data[4:1], 24'd0};
      entries.push_back(pending);
    end
    foreach (entries[index]) begin
      log_entry_t entry = entries[index];
      int node = entry.info[30:24];
      case (entry.data[27:24])
        `YNK_EVT_MSG_REJECT: seen_rejects++;
        `YNK_EVT_SINK: begin
          if (node < e.tiles && fused[node] && entry.data[`YNK_ED_CLS] == `YNK_CLS_C_SNP)
            e.sb.error($sformatf("snoop copy sunk at fused router, %s", show_entry(entry)));
          else e.sb.error($sformatf("flit sunk, %s", show_entry(entry)));
        end
        default: e.sb.error($sformatf("unexpected log entry %s", show_entry(entry)));
      endcase
    end
    for (int node = 0; node < e.tiles; node++) begin
      e.reg_read(e.node_reg(node, `YNK_R_EVENT_LOST), lost, slverr);
      lost_total += lost;
    end
    $display("[%0d] %0d MSG_REJECT records, %0d lost events and %0d log overflows for %0d rejected messages",
             ynk_tb_cycle, seen_rejects, lost_total, overflow - overflow_seen, rejects);
    if (seen_rejects + lost_total + (overflow - overflow_seen) != rejects)
      e.sb.error($sformatf("%0d MSG_REJECT records, %0d lost and %0d overflowed for %0d rejected messages",
                           seen_rejects, lost_total, overflow - overflow_seen, rejects));
    overflow_seen = overflow;
  endtask

  // Fused tiles inside a partitioning that the case loads, one partition per region
  task fuse_part();
    bit [63:0] fused = '0;
    int live[$];
    int parts[$];
    int rejects = 0;
    int rejected_before;
    bit [31:0] overflow_seen = 0;
    bit watching = 1;
    if (!need_case()) return;

    // Take the straps from the transit-only bits of the case
    read_case(case_path);
    for (int tile = 0; tile < e.tiles; tile++) begin
      bit [31:0] part = case_reg.exists(tile) ? case_reg[tile][`YNK_R_PART] : 32'd0;
      fused[tile] = part[`YNK_PART_TRANSIT];
      ynk_fault_pkg::part_map[tile] = int'(part[`YNK_PART_ID]);
      if (!fused[tile]) live.push_back(tile);
      if (!(int'(part[`YNK_PART_ID]) inside {parts})) parts.push_back(int'(part[`YNK_PART_ID]));
    end
    if (fused == 0 || parts.size() < 2) begin
      e.sb.error("the case needs a fused tile and at least two partitions");
      return;
    end
    reset_fused(fused);
    e.load_case(case_path);
    $display("[%0d] %0d tiles fused, %0d live, %0d partitions", ynk_tb_cycle, e.tiles - live.size(),
             live.size(), parts.size());

    // Registers read as the case and the straps set them
    e.reg_check(`YNK_G_FUSE_LO);
    e.reg_check(`YNK_G_FUSE_HI);
    for (int tile = 0; tile < e.tiles; tile++) begin
      e.reg_check(e.node_reg(tile, `YNK_R_PART));
      e.reg_check(e.node_reg(tile, `YNK_R_MEMBER_LO));
      e.reg_check(e.node_reg(tile, `YNK_R_MEMBER_HI));
      e.reg_check(e.node_reg(tile, `YNK_R_STATUS), 32'h0000_0030);
    end
    ynk_fault_pkg::part_heads = 0;
    ynk_fault_pkg::part_escapes = 0;
    ynk_fault_pkg::part_watch = 1;
    fork
      watch_inert(fused, watching);
    join_none
    e.knobs(10, 10, 0, 4);
    rejected_before = e.sb.rejected;

    // Unicasts to the sender's own members, and a snoop from every live tile
    foreach (live[index]) begin
      int tile = live[index];
      bit [63:0] members = e.model.members_of(tile);
      int partners[$];
      foreach (live[other]) begin
        if (live[other] != tile && members[live[other]]) partners.push_back(live[other]);
      end
      for (int count = 0; partners.size() > 0 && count < 12; count++) begin
        int other = partners[(index + count * 5) % partners.size()];
        e.send(e.message(tile, count % 2 ? `YNK_CLS_C_RSP : `YNK_CLS_C_REQ, other, 1 + count % 2,
                         count % 4 == 2));
      end
      e.send(e.message(tile, `YNK_CLS_C_SNP, 0, index % 3 == 0 ? 1 : 1 + index % 2,
                       index % 3 == 0));
      if (e.tiles <= 4) e.send(e.message(tile, `YNK_CLS_C_SNP, 0, 2));

      // Every controller, so memory traffic crosses the fused routers and the other partition
      for (int ctrl = 0; ctrl < e.ctrls; ctrl++) begin
        e.submit(full_line(tile, 1, line_at(tile, ctrl, 40 + ctrl), ctrl % 4));
        e.submit(full_line(tile, 0, line_at(tile, ctrl, 40 + ctrl), ctrl % 4 + 4));
      end
    end

    // Messages to a fused tile and to the other partition are rejected at the sender
    foreach (parts[index]) begin
      int sender = -1;
      int outsider = -1;
      foreach (live[other]) begin
        if (sender < 0 && e.model.part_of(live[other]) == parts[index]) sender = live[other];
      end
      foreach (live[other]) begin
        if (outsider < 0 && e.model.part_of(live[other]) != parts[index]) outsider = live[other];
      end
      if (sender < 0) continue;
      for (int tile = 0; tile < e.tiles; tile++) begin
        if (fused[tile]) begin
          e.send(e.message(sender, `YNK_CLS_C_REQ, tile, 1));
          rejects++;
        end
      end
      if (outsider >= 0) begin
        e.send(e.message(sender, `YNK_CLS_C_REQ, outsider, 1));
        rejects++;
      end
    end
    e.drain(60000);
    if (e.sb.rejected - rejected_before != rejects)
      e.sb.error($sformatf("%0d error messages returned for %0d messages the test addressed to be rejected",
                           e.sb.rejected - rejected_before, rejects));
    part_events(fused, e.sb.rejected - rejected_before, parts.size(), overflow_seen);

    // Uniform load inside each partition
    if (e.tiles > 4) begin
      int warmup;
      int window;
      real rate = capped_rate("fuse_part", target_rate());
      load_result_t result;
      load_windows(warmup, window);
      e.knobs(0, 0, 0, 0);
      offer_members(warmup, window, live, rate, result);
      check_load("fuse_part", window, rate, result, live.size());
      e.drain(80000);
      part_events(fused, 0, 1, overflow_seen);
    end

    // No domain head crossed a link out of its partition
    watching = 0;
    ynk_fault_pkg::part_watch = 0;
    $display("[%0d] %0d domain heads crossed links, %0d left their partition", ynk_tb_cycle,
             ynk_fault_pkg::part_heads, ynk_fault_pkg::part_escapes);
    if (ynk_fault_pkg::part_heads == 0) e.sb.error("the link watch saw no domain head");
    if (ynk_fault_pkg::part_escapes != 0)
      e.sb.error($sformatf("%0d domain heads crossed a link out of their partition",
                           ynk_fault_pkg::part_escapes));
  endtask

  // A tile taken out of service at a commit while reads of it wait at a controller
  task fuse_commit();
    int victim = (e.tiles > 4) ? tile_at(2, 2) : tile_at(1, 0);
    int ctrl = 0;
    int seen = e.memory[ctrl].addr_log.size();
    int live[$];
    int sunk;
    int wait_cycles;
    bit [31:0] lost;
    bit [63:0] members;
    bit [31:0] part;
    bit [31:0] status;
    bit slverr;
    log_entry_t entries[$];
    e.knobs(0, 0, 0, 0);
    quiet_irq();

    // Reads of the tile held at the controller
    for (int count = 0; count < 4; count++) begin
      axi_burst req = full_line(victim, 0, line_at(victim, ctrl, 300 + count), count);
      e.memory[ctrl].hold_line[req.addr>>6] = 1;
      e.submit(req);
    end
    wait_controller(ctrl, seen + 4);

    // Make the tile transit only and leave it out of every member mask
    members = e.model.members_of(victim) & ~(64'd1 << victim);
    for (int node = 0; node < e.tiles; node++) begin
      e.reg_write(e.node_reg(node, `YNK_R_MEMBER_LO), members[31:0]);
      e.reg_write(e.node_reg(node, `YNK_R_MEMBER_HI), members[63:32]);
    end
    part = e.model.active[victim][`YNK_R_PART];
    part[`YNK_PART_MEMBER] = 0;
    part[`YNK_PART_TRANSIT] = 1;
    e.reg_write(e.node_reg(victim, `YNK_R_PART), part);
    e.master[victim].clear(0);
    e.sb.lossy[victim] = 1;
    e.reconfigure();
    e.reg_read(e.node_reg(victim, `YNK_R_STATUS), status, slverr);
    if (!status[4]) e.sb.error("STATUS bit 4 of the transit-only tile reads 0");

    // The responses still outstanding to the tile are sunk at its router, each with one SINK
    // event. Wait for the controller's eight beats, four packets of three flits over the
    // route, and the reads of four records at one node.
    wait_cycles = 8 * (e.memory[ctrl].latency_max + 1) + 4 * 3 +
        e.route_wait(e.model.hops(victim, ctrl)) + e.event_wait(4);
    e.memory[ctrl].hold_line.delete();
    $display("[%0d] responses released, waiting %0d cycles for their SINK records", ynk_tb_cycle,
             wait_cycles);
    e.cycles(wait_cycles);
    pop_log(entries);
    e.reg_read(e.node_reg(victim, `YNK_R_EVENT_LOST), lost, slverr);
    sunk = count_entries(entries, `YNK_EVT_SINK, victim, `YNK_PORT_L);
    $display("[%0d] %0d SINK records and %0d lost events at node %0d for 4 responses", ynk_tb_cycle,
             sunk, lost, victim);
    if (sunk == 0) e.sb.error("no response to the transit-only tile was logged as sunk");
    if (sunk + lost != 4)
      e.sb.error($sformatf("%0d SINK records and %0d lost events within %0d cycles for 4 sunk responses",
                           sunk, lost, wait_cycles));
    foreach (entries[index]) begin
      if (entries[index].data[27:24] == `YNK_EVT_SINK &&
          entries[index].data[`YNK_ED_CLS] != `YNK_CLS_M_RSP)
        e.sb.error($sformatf("SINK record %s is not of class M_RSP", show_entry(entries[index])));
    end

    // The other tiles go on, and nothing is addressed to the tile any more
    for (int tile = 0; tile < e.tiles; tile++) if (tile != victim) live.push_back(tile);
    e.send(e.message(live[0], `YNK_CLS_C_REQ, victim, 1));
    after_bypass(live);
  endtask

  // Dead router
  // ------------------------------------------------------------------------------------------

  // Memory and unicast load that avoids one router and one link under XY and in the bypass
  task fault_feed(int dead, int link_from, int link_to, int sources[$], ref bit running,
                  ref int line_index[64]);
    int cycle = 0;
    while (running) begin
      foreach (sources[index]) begin
        int tile = sources[index];
        int pick = draw(1000);
        bit [63:0] members = e.model.members_of(tile) & case_members(tile);
        if (pick < 30) begin
          int dst = sources[draw(sources.size())];
          if (dst != tile && members[dst] && !xy_uses(tile, dst, dead, link_from, link_to))
            e.send(e.message(tile, `YNK_CLS_C_REQ, dst, 1 + draw(2)));
        end else if (pick < 50 && e.master[tile].live.size() < 12) begin
          int ctrl = draw(e.ctrls);
          int site = ctrl_tile(ctrl);
          if (case_ctrl_enabled(tile, ctrl) && !xy_uses(tile, site, dead, link_from, link_to) &&
              !xy_uses(site, tile, dead, link_from, link_to))
            e.submit(full_line(tile, draw(2), case_line(tile, ctrl, 200 + line_index[tile]++ % 512),
                               draw(4)));
        end
      end
      e.cycles(1);
      cycle++;
    end
  endtask

  // After the bypass, every live tile sends to every other and to every enabled controller
  task after_bypass(int live[$]);
    e.knobs(10, 10, 0, 4);
    foreach (live[index]) begin
      int tile = live[index];
      bit [63:0] members = e.model.members_of(tile);
      foreach (live[other]) begin
        if (live[other] != tile && members[live[other]])
          e.send(e.message(tile, `YNK_CLS_C_REQ, live[other], 2));
      end
      e.send(e.message(tile, `YNK_CLS_C_SNP, 0, 1));
      for (int ctrl = 0; ctrl < e.ctrls; ctrl++) begin
        e.submit(full_line(tile, ctrl % 2, case_line(tile, ctrl, 900 + ctrl), 5));
      end
    end
    e.drain(60000);
  endtask

  function string bypass_case(string name);
    return $sformatf("dv/tests/cases/%s%s.apb", name, e.tiles > 4 ? "" : "_2x2");
  endfunction

  // Short entry timeout, so transactions cut by the fault end within the test
  task short_timeouts();
    for (int node = 0; node < e.tiles; node++)
      e.reg_write(e.node_reg(node, `YNK_R_TIMEOUTS), 32'h0100_0040);
    e.reg_write(`YNK_G_DRAIN_TIMEOUT, 1536);
    e.reconfigure();
  endtask

  task router_dead_run(int dead, bit heartbeat_only = 0);
    int live[$];
    int line_index[64];
    bit running = 1;
    int irq_wait;
    longint killed_at;
    longint commit_at;
    log_entry_t entries[$];
    bit [31:0] value;
    bit slverr;
    axi_burst doomed[$];
    int host_ctrl = -1;
    longint cut_at = -1;
    if (!need_case()) return;
    read_case(case_path);
    if (case_reg.exists(dead)) e.sb.error($sformatf("case %s writes the dead node %0d", case_path, dead));
    for (int tile = 0; tile < e.tiles; tile++) if (tile != dead) live.push_back(tile);
    short_timeouts();
    quiet_irq();
    e.knobs(0, 0, 0, 4);
    draw_state = 64'h7a3c_91e5_0b2d_4f68;
    fork
      fault_feed(dead, -1, -1, live, running, line_index);
    join_none
    e.cycles(300);

    // Transactions to and through the router, which may end in SLVERR
    for (int ctrl = 0; ctrl < e.ctrls; ctrl++) begin
      foreach (live[index]) begin
        int tile = live[index];
        if (xy_uses(tile, ctrl_tile(ctrl), dead) && doomed.size() < 8) begin
          axi_burst req = full_line(tile, 1, case_line(tile, ctrl, 1500 + ctrl), 6);
          req.may_fail = 1;
          doomed.push_back(req);
          e.submit(req);
        end
      end
    end
    e.sb.lossy[dead] = 1;
    cut_tile(dead);
    foreach (live[index]) if (live[index] != dead) e.send(e.message(live[index], `YNK_CLS_C_REQ, dead, 1));
    e.cycles(20);

    // A router that hosts a controller stops while its target NI holds part of a write. Writes
    // to that controller keep coming until the cut lands, and each may end in SLVERR.
    for (int ctrl = 0; ctrl < e.ctrls; ctrl++) if (ctrl_tile(ctrl) == dead) host_ctrl = ctrl;
    if (host_ctrl >= 0 && !heartbeat_only) begin
      int waited = 0;
      ynk_fault_pkg::xni_cut_arm[host_ctrl] = 1;
      while (ynk_fault_pkg::xni_cut_at[host_ctrl] < 0 && waited < 4000) begin
        if (waited % 4 == 0) begin
          int tile = live[waited / 4 % live.size()];
          if (e.master[tile].live.size() < 12) begin
            axi_burst req = full_line(tile, 1, case_line(tile, host_ctrl, 1600 + waited / 4 % 256),
                                      7);
            req.may_fail = 1;
            e.submit(req);
          end
        end
        e.cycles(1);
        waited++;
      end
      cut_at = ynk_fault_pkg::xni_cut_at[host_ctrl];
      ynk_fault_pkg::xni_cut_arm[host_ctrl] = 0;
      if (cut_at < 0)
        e.sb.error($sformatf("target NI %0d held no part of a request within 4000 cycles",
                             host_ctrl));
      else $display("[%0d] target NI %0d cut inside a request packet", cut_at, host_ctrl);
    end

    // The router dies: its flits, heartbeat, sideband and NI ports stop. With heartbeat_only
    // its sideband words freeze, with a stuck heartbeat bit, and its flits keep flowing.
    @(negedge e.ctl.clk);
    e.stream_tx[dead][0].clear();
    e.stream_tx[dead][1].clear();
    e.stream_tx[dead][2].clear();
    e.master[dead].pending.delete();
    foreach (e.master[dead].live[index]) e.master[dead].live[index].may_fail = 1;
    for (int dir = 0; dir < 4; dir++) begin
      int other = step_tile(dead, dir);
      if (other < 0) continue;
      ynk_fault_pkg::flit_kill[dead][dir] = !heartbeat_only;
      ynk_fault_pkg::sb_freeze[other][opposite(dir)] = 1;
    end
    ynk_fault_pkg::port_kill[dead] = !heartbeat_only;
    killed_at = ynk_tb_cycle;
    $display("[%0d] router %0d (%0d,%0d) %s under load", ynk_tb_cycle, dead,
             e.model.tile_x(dead), e.model.tile_y(dead),
             heartbeat_only ? "stops its heartbeat" : "stopped");

    // Firmware waits for the interrupt and reads the log
    wait_irq(4000, irq_wait);
    if (irq_wait < 0) e.sb.error("no interrupt within 4000 cycles of the router's death");
    else $display("[%0d] interrupt %0d cycles after the death", ynk_tb_cycle, irq_wait);
    e.cycles(300);
    pop_log(entries);
    foreach (entries[index]) $display("  log: %s", show_entry(entries[index]));
    for (int dir = 0; dir < 4; dir++) begin
      int other = step_tile(dead, dir);
      if (other < 0) continue;
      e.reg_read(e.node_reg(other, `YNK_R_EVENT_LOST), value, slverr);
      if (value != 0) $display("[%0d] node %0d counted %0d lost events", ynk_tb_cycle, other, value);
      if (count_entries(entries, `YNK_EVT_NBR_DEAD, other, opposite(dir)) == 0)
        e.sb.error($sformatf("node %0d logged %0d NBR_DEAD on port %0d facing the dead router",
                             other, count_entries(entries, `YNK_EVT_NBR_DEAD, other,
                                                  opposite(dir)), opposite(dir)));
    end
    e.reg_read(e.node_reg(dead, `YNK_R_NODE_CTRL), value, slverr);
    if (!value[0]) e.sb.error("the dead router's drain exclude bit is clear");
    e.model.shadow[dead][`YNK_R_NODE_CTRL] = value & 1;
    e.model.active[dead][`YNK_R_NODE_CTRL] = value & 1;

    // The target NI goes with its router, and closes the request it held
    if (host_ctrl >= 0) begin
      int node = `YNK_NODE_XNI_BASE + host_ctrl;
      e.reg_read(e.node_reg(node, `YNK_X_NODE_CTRL), value, slverr);
      if (!value[0]) e.sb.error($sformatf("the drain exclude bit of target NI %0d is clear",
                                          host_ctrl));
      e.model.shadow[node][`YNK_X_NODE_CTRL] = value & 1;
      e.model.active[node][`YNK_X_NODE_CTRL] = value & 1;
      if (cut_at >= 0 && count_entries(entries, `YNK_EVT_TRUNCATED, node) == 0)
        e.sb.error($sformatf("target NI %0d logged no TRUNCATED for the cut request", host_ctrl));
    end

    // Load the configurator's bypass and commit it under load
    e.load_case(case_path);
    commit_at = ynk_tb_cycle;
    $display("[%0d] death to interrupt %0d cycles, death to commit %0d cycles", ynk_tb_cycle,
             irq_wait, commit_at - killed_at);
    e.cycles(300);
    running = 0;
    e.drain(60000);
    foreach (doomed[index]) begin
      if (doomed[index].done)
        $display("[%0d] write through the dead router answered %0d", ynk_tb_cycle,
                 doomed[index].bresp);
    end

    // Every live tile reaches every member and every controller the bypass keeps
    after_bypass(live);
  endtask

  task router_dead();
    router_dead_run((e.tiles > 4) ? tile_at(3, 3) : tile_at(1, 0));
  endtask

  task router_hb_stop();
    router_dead_run((e.tiles > 4) ? tile_at(3, 3) : tile_at(1, 0), 1);
  endtask

  task router_dead_edge();
    router_dead_run((e.tiles > 4) ? tile_at(7, 5) : tile_at(1, 1));
  endtask

  // Failed links
  // ------------------------------------------------------------------------------------------

  task link_fail_run(int from, int dir, bit silent);
    int to = step_tile(from, dir);
    int live[$];
    int line_index[64];
    bit running = 1;
    int irq_wait;
    longint failed_at;
    longint fail_stamp = -1;
    log_entry_t entries[$];
    bit [31:0] status;
    bit slverr;
    axi_burst crossing[$];
    int cut = 0;
    int truncated_before = e.sb.truncated;
    if (!need_case()) return;
    read_case(case_path);
    for (int tile = 0; tile < e.tiles; tile++) live.push_back(tile);
    short_timeouts();
    quiet_irq();

    // A low error threshold at both ends, so three damaged body flits fail the link
    if (!silent) begin
      e.reg_write(e.node_reg(from, `YNK_R_LINK_CFG), 32'h2040_4003);
      e.reg_write(e.node_reg(to, `YNK_R_LINK_CFG), 32'h2040_4003);
    end
    e.knobs(0, 0, 0, 4);
    draw_state = 64'h1f2e_3d4c_5b6a_7988;
    fork
      fault_feed(-1, from, to, live, running, line_index);
    join_none
    e.cycles(200);

    // Writes and requests that cross the link, cut or dropped when it fails
    e.sb.lossy[from] = 1;
    for (int ctrl = 0; ctrl < e.ctrls; ctrl++) begin
      if (xy_uses(from, ctrl_tile(ctrl), -1, from, to)) begin
        for (int count = 0; count < 6; count++) begin
          axi_burst req = full_line(from, 1, case_line(from, ctrl, 1600 + 8 * ctrl + count), 6);
          req.may_fail = 1;
          crossing.push_back(req);
          e.submit(req);
        end
      end
    end
    for (int count = 0; count < 12; count++) e.send(e.message(from, `YNK_CLS_C_REQ, to, 2));
    e.cycles(10);

    // Damage the link
    if (silent) ynk_fault_pkg::sb_garble[from][dir] = 1;
    else ynk_fault_pkg::flit_corrupt[from][dir] = 1;
    failed_at = ynk_tb_cycle;
    $display("[%0d] link from %0d to %0d %s", ynk_tb_cycle, from, to,
             silent ? "loses its sideband" : "damaged on body flits");
    wait_irq(4000, irq_wait);
    if (irq_wait < 0) e.sb.error("no interrupt within 4000 cycles of the link damage");
    else $display("[%0d] interrupt %0d cycles after the damage began, %0d body flits damaged",
                  ynk_tb_cycle, irq_wait, ynk_fault_pkg::corrupted[from][dir]);
    e.cycles(400);
    ynk_fault_pkg::flit_corrupt[from][dir] = 0;

    // Both ends log the failure on the facing ports, and STATUS shows it
    pop_log(entries);
    foreach (entries[index]) begin
      $display("  log: %s", show_entry(entries[index]));
      if (entries[index].data[27:24] == `YNK_EVT_LINK_FAIL && fail_stamp < 0)
        fail_stamp = entries[index].info[23:0];
    end
    if (fail_stamp >= 0)
      $display("[%0d] damage to the first LINK_FAIL record %0d cycles by its timestamp",
               ynk_tb_cycle, fail_stamp + e.release_cycle - failed_at);
    if (count_entries(entries, `YNK_EVT_LINK_FAIL, from, dir) == 0)
      e.sb.error($sformatf("node %0d logged no LINK_FAIL on port %0d", from, dir));
    if (count_entries(entries, `YNK_EVT_LINK_FAIL, to, opposite(dir)) == 0)
      e.sb.error($sformatf("node %0d logged no LINK_FAIL on port %0d", to, opposite(dir)));
    e.reg_read(e.node_reg(from, `YNK_R_STATUS), status, slverr);
    if (!status[dir]) e.sb.error($sformatf("STATUS of node %0d does not show port %0d failed", from, dir));
    e.reg_read(e.node_reg(to, `YNK_R_STATUS), status, slverr);
    if (!status[opposite(dir)])
      e.sb.error($sformatf("STATUS of node %0d does not show port %0d failed", to, opposite(dir)));

    // Commit the bypass under load
    e.load_case(case_path);
    $display("[%0d] damage to interrupt %0d cycles, damage to commit %0d cycles", ynk_tb_cycle,
             irq_wait, ynk_tb_cycle - failed_at);
    e.cycles(300);
    running = 0;
    e.drain(60000);
    foreach (crossing[index]) if (crossing[index].done && crossing[index].bresp != `YNK_RESP_OKAY) cut++;
    $display("[%0d] %0d of %0d crossing writes ended in an error, %0d messages arrived truncated",
             ynk_tb_cycle, cut, crossing.size(), e.sb.truncated - truncated_before);
    if (!silent && cut == 0 && e.sb.truncated == truncated_before)
      e.sb.error("no transaction was cut by the link failure");
    e.sb.lossy[from] = 0;

    // Every tile reaches every other and every controller around the link
    after_bypass(live);
  endtask

  task link_fail_mid();
    if (e.tiles > 16) link_fail_run(tile_at(3, 3), `YNK_DIR_E, 0);
    else if (e.tiles > 4) link_fail_run(tile_at(1, 1), `YNK_DIR_E, 0);
    else link_fail_run(tile_at(0, 0), `YNK_DIR_E, 0);
  endtask

  task link_silent();
    if (e.tiles > 16) link_fail_run(tile_at(3, 3), `YNK_DIR_E, 1);
    else if (e.tiles > 4) link_fail_run(tile_at(1, 1), `YNK_DIR_E, 1);
    else link_fail_run(tile_at(0, 0), `YNK_DIR_N, 1);
  endtask

  // Event record cleared on read
  // ------------------------------------------------------------------------------------------

  // Read one EVENT register back to back for a number of cycles. A read with bit 0 set takes
  // a record, and every other read must be exactly 0, the read after a record included.
  task poll_event(int node, int index, int window, inout bit [31:0] records[$],
                  inout int stale);
    bit [31:0] data;
    bit [31:0] previous = 0;
    bit slverr;
    int shown = 0;
    longint stop = ynk_tb_cycle + window;
    while (ynk_tb_cycle < stop) begin
      e.reg_read(e.node_reg(node, index), data, slverr);
      if (slverr) e.sb.error($sformatf("EVENT of node %0d read with PSLVERR", node));
      if (previous[0]) $display("[%0d] node %0d EVENT read %08h, then %08h", ynk_tb_cycle, node,
                              previous, data);
      if (data[0]) records.push_back(data);
      else if (data != 0) begin
        stale++;
        shown++;
        if (shown <= 2)
          e.sb.error($sformatf("EVENT of node %0d reads %08h with bit 0 clear, expected 0%s",
                               node, data, previous[0] ? $sformatf(" after record %08h", previous) : ""));
      end
      previous = data;
    end
  endtask

  // Record value of an event, as EVENT shows it
  function bit [31:0] event_value(int code, bit [23:0] data);
    return {3'd0, data, 4'(code), 1'b1};
  endfunction

  // Hold a target NI to one entry with a grant timeout of one cycle, so that grants are
  // reclaimed while tile requests wait for them
  task start_reclaims(int ctrl, int tile, int index);
    int node = `YNK_NODE_XNI_BASE + ctrl;
    e.reg_write(e.node_reg(node, `YNK_X_QUOTA0), 32'h0000_0001);
    e.reconfigure();
    e.reg_write(e.node_reg(node, `YNK_X_GRANT_TIMEOUT), 32'd1);
    e.knobs(0, 0, 150, 200);
    for (int count = 0; count < 4; count++)
      e.submit(full_line(tile, count % 2, line_at(tile, ctrl, index + count), count));
  endtask

  task stop_reclaims(int ctrl);
    int node = `YNK_NODE_XNI_BASE + ctrl;
    e.reg_write(e.node_reg(node, `YNK_X_GRANT_TIMEOUT), 32'd256);
    e.reg_write(e.node_reg(node, `YNK_X_QUOTA0), 32'h0000_0040);
    e.reconfigure();
    e.knobs(0, 0, 0, 0);
    e.drain(60000);
  endtask

  // EVENT of a tile node and of a target NI node reads 0 once its record has been read over
  // APB or moved into the log by the fault manager
  task event_clear();
    int tile = e.tiles - 1;
    int ctrl = 0;
    int xni = `YNK_NODE_XNI_BASE + ctrl;
    bit [31:0] reject = event_value(`YNK_EVT_MSG_REJECT,
                                    {6'd2, 6'(tile), 6'(tile), `YNK_PORT_L, `YNK_CLS_C_REQ});
    bit [31:0] reclaim = event_value(`YNK_EVT_GRANT_RECLAIM, {6'd0, 6'(tile), 6'd0, 3'd0, 3'd0});
    bit [31:0] records[$];
    bit [31:0] data;
    bit [31:0] lost;
    bit [31:0] count;
    bit slverr;
    log_entry_t entries[$];
    int stale = 0;
    int logged;
    int rounds = 8;
    e.knobs(0, 0, 0, 0);
    quiet_irq();

    // Tile node, records read over APB as each rejected message raises one
    $display("[%0d] tile %0d sends %0d messages to itself while its EVENT is read back to back",
             ynk_tb_cycle, tile, rounds);
    for (int round = 0; round < rounds; round++) begin
      e.send(e.message(tile, `YNK_CLS_C_REQ, tile, 1));
      poll_event(tile, `YNK_R_EVENT, 120, records, stale);
    end
    e.cycles(e.event_wait(1));
    pop_log(entries);
    logged = count_entries(entries, `YNK_EVT_MSG_REJECT, tile);
    e.reg_read(e.node_reg(tile, `YNK_R_EVENT_LOST), lost, slverr);
    $display("[%0d] %0d records read over APB, %0d in the log and %0d lost of %0d events",
             ynk_tb_cycle, records.size(), logged, lost, rounds);
    foreach (records[index]) begin
      if (records[index] != reject)
        e.sb.error($sformatf("tile node record %08h, expected %08h", records[index], reject));
    end
    if (records.size() == 0) e.sb.error("no APB read took a record ahead of the fault manager");
    if (records.size() + logged + lost != rounds)
      e.sb.error($sformatf("%0d records read, %0d logged and %0d lost of %0d events",
                           records.size(), logged, lost, rounds));

    // Tile node, records moved into the log
    $display("[%0d] tile %0d sends %0d messages to itself and the fault manager logs them",
             ynk_tb_cycle, tile, rounds / 2);
    for (int round = 0; round < rounds / 2; round++) begin
      e.send(e.message(tile, `YNK_CLS_C_REQ, tile, 1));
      while (e.traffic_busy()) e.cycles(1);
      e.cycles(e.route_wait(0) + e.event_wait(1));
      e.reg_read(`YNK_G_LOG_COUNT, count, slverr);
      e.reg_read(e.node_reg(tile, `YNK_R_EVENT), data, slverr);
      $display("[%0d] LOG_COUNT %0d, EVENT of tile %0d reads %08h", ynk_tb_cycle, count, tile,
               data);
      if (count != 1) e.sb.error($sformatf("LOG_COUNT %0d after one event, expected 1", count));
      if (data != 0)
        e.sb.error($sformatf("EVENT of tile %0d reads %08h after its record was logged, expected 0",
                             tile, data));
      pop_log(entries);
      if (entries.size() != 1 || entries[0].info[30:24] != tile ||
          {entries[0].data[27:24], entries[0].data[23:0]} != {reject[4:1], reject[28:5]})
        e.sb.error($sformatf("log after one event holds %0d entries, first %s", entries.size(),
                             entries.size() ? show_entry(entries[0]) : "none"));
    end

    // Target NI node, grant reclaims read over APB
    $display("[%0d] target NI %0d reclaims grants while its EVENT is read back to back",
             ynk_tb_cycle, ctrl);
    records.delete();
    start_reclaims(ctrl, tile, 800);
    poll_event(xni, `YNK_X_EVENT, 800, records, stale);
    stop_reclaims(ctrl);
    e.cycles(e.event_wait(1));
    pop_log(entries);
    $display("[%0d] %0d GRANT_RECLAIM records read over APB and %0d logged", ynk_tb_cycle,
             records.size(), count_entries(entries, `YNK_EVT_GRANT_RECLAIM, xni));
    foreach (records[index]) begin
      if (records[index] != reclaim)
        e.sb.error($sformatf("target NI node record %08h, expected %08h", records[index], reclaim));
    end
    if (records.size() == 0) e.sb.error("no APB read took a GRANT_RECLAIM record");

    // Target NI node, records moved into the log
    $display("[%0d] target NI %0d reclaims grants and the fault manager logs them", ynk_tb_cycle,
             ctrl);
    start_reclaims(ctrl, tile, 820);
    e.cycles(800);
    stop_reclaims(ctrl);
    e.cycles(e.event_wait(1));
    pop_log(entries);
    logged = count_entries(entries, `YNK_EVT_GRANT_RECLAIM, xni);
    e.reg_read(e.node_reg(xni, `YNK_X_EVENT), data, slverr);
    $display("[%0d] %0d GRANT_RECLAIM records logged, EVENT of target NI %0d reads %08h",
             ynk_tb_cycle, logged, ctrl, data);
    if (logged == 0) e.sb.error("no GRANT_RECLAIM record reached the log");
    if (data != 0)
      e.sb.error($sformatf("EVENT of target NI %0d reads %08h after its records were logged, expected 0",
                           ctrl, data));
    if (stale != 0) e.sb.error($sformatf("%0d EVENT reads with bit 0 clear were not 0", stale));
    quiet_irq();
  endtask
