// Scoreboard against the reference model

class snoop_record;
  axis_msg msg;
  int receivers[$];
  int delivered;
  int tag = -1;
  bit expect_timeout;

  // Second membership a snoop may be counted with, when a commit can fall between accept and injection
  bit either;
  int other_receivers[$];
  bit got[int];

  // Cycles each member took the snoop and handed its ack to its NI
  longint delivered_at[int];
  longint acked_at[int];

  // A fault may take copies or acks, so the timeout flag is allowed, and copies may arrive cut
  bit may_timeout;
  bit cut[int];

  // Completion as the tile saw it
  longint done_at = -1;
  bit timed_out;
endclass

class scoreboard;
  ref_model model;
  int errors;
  int report_limit = 30;

  // Byte ranges of rejected bursts
  longint unsigned poison_first[$];
  longint unsigned poison_last[$];

  // Expected deliveries
  axis_msg expect_unicast[int][$];
  snoop_record expect_snoop[int][$];
  snoop_record expect_done[int][$];
  axis_msg expect_reject[int][$];
  axis_msg maybe_lost[$];
  axis_msg maybe_rejected[$];

  // Tiles whose traffic a reset may cut, and tiles that hold back snoop acks
  bit lossy[64];
  bit mute[64];
  axis_master ack_port[64];

  // Membership that a snoop accepted now may also be replicated with
  bit use_other;
  bit [63:0] other_members[64];

  // Snoops accepted while a fault is open may time out, and copies of those that did may
  // still arrive
  bit fault_open;
  snoop_record lapsed[$];
  int cut_copies;
  int late_copies;
  int lost_snoops;

  // Acks that a tile NI may reject because a failed link left them no first hop
  bit acks_may_fail;
  axis_msg fragile_acks[$];
  int rejected_acks;

  // Completed snoops in completion order, and where the acks of a late snoop wait
  bit keep_snoops;
  snoop_record done_snoops[$];
  bit trace_acks;
  int traced;
  int trace_limit = 20;

  // Statistics
  int serial;
  int bursts_checked;
  int msgs_sent;
  int msgs_checked;
  longint flits_delivered;
  longint flits_sent;
  int truncated;
  int rejected;
  int rejected_lost;

  // Unicast latency samples, first beat accepted to last beat delivered
  bit keep_latency;
  longint latency_sent[$];
  longint latency[$];

  function new(ref_model model_in);
    model = model_in;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= report_limit) $display("[%0d] ERROR: %s", ynk_tb_cycle, text);
    if (errors == report_limit) $display("[%0d] further errors are counted only", ynk_tb_cycle);
  endfunction

  // Rejected bursts must never reach a controller
  function void poison(axi_burst req);
    longint unsigned first;
    longint unsigned last;
    model.burst_span(req, first, last);
    poison_first.push_back(first);
    poison_last.push_back(last);
  endfunction

  function bit poisoned(longint unsigned first, longint unsigned last);
    foreach (poison_first[index]) begin
      if (first <= poison_last[index] && poison_first[index] <= last) return 1;
    end
    return 0;
  endfunction

  // A reset cut this burst, so its bytes are no longer known
  function void cut_burst(axi_burst req);
    if (req.write) model.forget_write(req);
  endfunction

  function void check_burst(axi_burst req);
    bit [1:0] expected;
    string detail;
    bursts_checked++;
    if (req.write) begin
      expected = model.expect_resp(req, -1);
      if (req.may_fail) begin
        if (req.bresp == `YNK_RESP_OKAY) model.apply_write(req);
        else if (req.bresp == `YNK_RESP_SLVERR) model.forget_write(req);
        else error($sformatf("BRESP %0d on a cut write, %s", req.bresp, req.show()));
        return;
      end
      if (req.bresp != expected)
        error($sformatf("BRESP %0d expected %0d, %s", req.bresp, expected, req.show()));
      if (req.no_model) model.forget_write(req);
      else model.apply_write(req);
      return;
    end
    if (req.rdata.size() != req.len + 1)
      error($sformatf("%0d R beats for %s", req.rdata.size(), req.show()));
    if (model.check_burst(req) != `YNK_RESP_OKAY)
      foreach (req.rdata[beat]) begin
        if (req.rdata[beat] != '0) error($sformatf("rejected read returned data, %s", req.show()));
      end
    foreach (req.rdata[beat]) begin
      expected = model.expect_resp(req, beat);
      if (req.may_fail && req.rresp[beat] inside {`YNK_RESP_OKAY, `YNK_RESP_SLVERR}) begin
        if (req.rresp[beat] != `YNK_RESP_OKAY) continue;
      end else if (req.rresp[beat] != expected) begin
        error($sformatf(
              "RRESP %0d expected %0d on beat %0d, %s", req.rresp[beat], expected, beat, req.show()
              ));
        continue;
      end
      if (req.rresp[beat] == `YNK_RESP_OKAY && !req.no_model && model.check_read_beat(
              req, beat, req.rdata[beat], detail
          ) != 0)
        error($sformatf("read data %s, %s", detail, req.show()));
    end
  endfunction

  // Coherence expectations
  function int pair_key(int src, int dst, int cls);
    return (src * 64 + dst) * 8 + cls;
  endfunction

  function void msg_sent(axis_msg msg);
    int receivers[$];
    msg_kind_e kind = model.route_msg(msg, receivers);
    msg.serial = serial++;
    msgs_sent++;
    flits_sent += msg.flits();
    if (use_other && msg.cls == `YNK_CLS_C_RSP && msg.tuser[`YNK_TUSER_ACK] &&
        msg.tdest < model.tiles && msg.tdest != msg.src &&
        (kind == MSG_ACK) != other_members[msg.src][msg.tdest]) begin
      // An ack handed over around a commit meets either membership, so it may
      // count at its snoop or come back as an error message
      ack_sent(msg);
      maybe_rejected.push_back(msg);
      return;
    end
    case (kind)
      MSG_ACK: begin
        if (acks_may_fail) fragile_acks.push_back(msg);
        ack_sent(msg);
      end
      MSG_REJECT: expect_reject[msg.src].push_back(msg);
      MSG_DELIVER: begin
        if (lossy[msg.src] || lossy[receivers[0]]) maybe_lost.push_back(msg);
        else expect_unicast[pair_key(msg.src, receivers[0], msg.cls)].push_back(msg);
      end
      MSG_SNOOP: begin
        snoop_record record = new();
        int targets[$];
        record.msg = msg;
        record.receivers = receivers;
        record.may_timeout = fault_open;
        targets = receivers;
        if (use_other) begin
          record.either = 1;
          for (int tile = 0; tile < model.tiles; tile++) begin
            if (!other_members[msg.src][tile] || tile == msg.src) continue;
            record.other_receivers.push_back(tile);
            if (!(tile inside {receivers})) targets.push_back(tile);
          end
        end
        foreach (targets[index]) begin
          if (mute[targets[index]]) record.expect_timeout = 1;
          expect_snoop[pair_key(msg.src, targets[index], msg.cls)].push_back(record);
        end
        expect_done[msg.src].push_back(record);
      end
    endcase
  endfunction

  // Same TID, TUSER and kept bytes
  function bit same_msg(axis_msg sent, axis_msg seen, bit check_tid);
    if (check_tid && sent.tid != seen.tid) return 0;
    if (sent.tuser != seen.tuser) return 0;
    if (sent.data.size() != seen.data.size()) return 0;
    foreach (sent.data[beat]) begin
      if (sent.keep[beat] != seen.keep[beat]) return 0;
      for (int lane = 0; lane < DataBytes; lane++) begin
        if (sent.keep[beat][lane] && sent.data[beat][8*lane+:8] != seen.data[beat][8*lane+:8])
          return 0;
      end
    end
    return 1;
  endfunction

  function void msg_recv(int tile, int cls, axis_msg msg);
    msgs_checked++;
    flits_delivered += msg.flits();
    if (msg.header_only() && (msg.data.size() != 1 || msg.data[0] != '0))
      error($sformatf("tile %0d got a header-only message with data, %s", tile, msg.show()));
    if (msg.data.size() > 2) begin
      error($sformatf("tile %0d got a message of %0d beats, %s", tile, msg.data.size(), msg.show()
            ));
      return;
    end
    if (cls == `YNK_CLS_C_SNP) begin
      snoop_arrived(tile, msg);
      return;
    end
    if (cls == `YNK_CLS_C_RSP && msg.tuser[`YNK_TUSER_ACK]) begin
      snoop_done(tile, msg);
      return;
    end
    if (cls == `YNK_CLS_C_RSP && msg.tuser[`YNK_TUSER_ERR]) begin
      reject_seen(tile, msg);
      return;
    end
    unicast_arrived(tile, cls, msg);
  endfunction

  function void unicast_arrived(int tile, int cls, axis_msg msg);
    int key = pair_key(msg.src, tile, cls);
    if (expect_unicast.exists(key) && expect_unicast[key].size() != 0) begin
      if (same_msg(expect_unicast[key][0], msg, 1)) begin
        msg.send_cycle = expect_unicast[key][0].send_cycle;
        if (keep_latency) begin
          latency_sent.push_back(msg.send_cycle);
          latency.push_back(msg.recv_cycle - msg.send_cycle);
        end
        void'(expect_unicast[key].pop_front());
        return;
      end
    end
    foreach (maybe_lost[index]) begin
      if (maybe_lost[index].src == msg.src && maybe_lost[index].tdest == tile &&
          maybe_lost[index].cls == cls && same_msg(
              maybe_lost[index], msg, 1
          )) begin
        maybe_lost.delete(index);
        return;
      end
    end
    if (truncated_seen(tile, cls, msg)) return;

    // A message that may be lost can also arrive cut short, closed with the error flag
    foreach (maybe_lost[index]) begin
      if (msg.tuser[`YNK_TUSER_ERR] && maybe_lost[index].src == msg.src &&
          maybe_lost[index].tdest == tile && maybe_lost[index].cls == cls &&
          maybe_lost[index].tid == msg.tid && msg.data.size() <= maybe_lost[index].data.size()) begin
        maybe_lost.delete(index);
        return;
      end
    end
    if (expect_unicast.exists(key) && expect_unicast[key].size() != 0) begin
      foreach (expect_unicast[key][index]) begin
        if (!same_msg(expect_unicast[key][index], msg, 1)) continue;

        // Report the skipped messages once, then resynchronize
        error($sformatf(
              "tile %0d got %s after %0d earlier messages of its stream were lost or passed",
              tile,
              msg.show(),
              index
              ));
        for (int skip = 0; skip <= index; skip++) void'(expect_unicast[key].pop_front());
        return;
      end
      error($sformatf(
            "tile %0d got %s, expected %s next", tile, msg.show(), expect_unicast[key][0].show()));
    end else begin
      error($sformatf("tile %0d got %s, none expected", tile, msg.show()));
    end
  endfunction

  function void snoop_arrived(int tile, axis_msg msg);
    int key = pair_key(msg.src, tile, `YNK_CLS_C_SNP);
    snoop_record record;
    int tag = int'(msg.tid);
    axis_msg ack;
    while (expect_snoop.exists(key) && expect_snoop[key].size() > 1 && expect_snoop[key][0].either &&
           !same_msg(expect_snoop[key][0].msg, msg, 0)) begin
      void'(expect_snoop[key].pop_front());
    end
    if (!expect_snoop.exists(key) || expect_snoop[key].size() == 0) begin
      if (lapsed_copy(tile, msg)) return;
      error($sformatf("tile %0d got snoop %s, none expected", tile, msg.show()));
      return;
    end
    record = expect_snoop[key][0];
    if (!same_msg(record.msg, msg, 0) && !(record.may_timeout && cut_copy(record.msg, msg)) &&
        lapsed_copy(tile, msg))
      return;
    void'(expect_snoop[key].pop_front());
    if (record.got.exists(tile)) error($sformatf("tile %0d got snoop %s twice", tile, msg.show()));
    record.got[tile] = 1;
    record.delivered_at[tile] = ynk_tb_cycle;

    // A copy cut by a fault is lost to the tile, which does not ack it
    if (record.may_timeout && !same_msg(record.msg, msg, 0) && cut_copy(record.msg, msg)) begin
      record.cut[tile] = 1;
      cut_copies++;
      return;
    end
    if (!same_msg(record.msg, msg, 0))
      error($sformatf("tile %0d got snoop %s, expected %s", tile, msg.show(), record.msg.show()));
    if (tag >= (1 << `YNK_STAG_W)) error($sformatf("snoop tag %0h wider than 12 bits", tag));
    if (record.tag < 0) record.tag = tag;
    else if (record.tag != tag)
      error($sformatf(
            "snoop from %0d reached tile %0d with tag %0h, others saw %0h",
            msg.src,
            tile,
            tag,
            record.tag
            ));
    if (((tag >> 8) & 15) != model.ni_epoch[msg.src] % 16)
      error($sformatf(
            "snoop tag %0h does not carry epoch %0d of tile %0d",
            tag,
            model.ni_epoch[msg.src],
            msg.src
            ));
    record.delivered++;
    if (mute[tile] || ack_port[tile] == null) return;
    ack = new();
    ack.src = tile;
    ack.cls = `YNK_CLS_C_RSP;
    ack.tdest = msg.tdest;
    ack.tid = msg.tid;
    ack.tuser = 16'h8000;
    ack.data.push_back('0);
    ack.keep.push_back('0);
    ack_port[tile].answer(ack);
  endfunction

  function void snoop_done(int tile, axis_msg msg);
    foreach (expect_done[tile][index]) begin
      snoop_record record = expect_done[tile][index];
      if (record.msg.tid != msg.tid) continue;
      if (msg.tdest != tile)
        error($sformatf("completion at tile %0d carries TDEST %0d", tile, msg.tdest));
      if (msg.keep[0] != '0 || msg.data.size() != 1)
        error($sformatf("completion at tile %0d is not header only", tile));
      record.done_at = ynk_tb_cycle;
      record.timed_out = msg.tuser[`YNK_TUSER_ERR];
      if (keep_snoops) done_snoops.push_back(record);
      if (record.may_timeout && !record.expect_timeout && !record.either) begin
        fault_done(record);
        expect_done[tile].delete(index);
        return;
      end
      if (msg.tuser[`YNK_TUSER_ERR] != record.expect_timeout) begin
        string missing = "";
        foreach (record.receivers[member]) begin
          if (!record.got.exists(record.receivers[member]))
            missing = {missing, $sformatf(" %0d", record.receivers[member])};
        end
        error($sformatf(
              "completion of snoop TID %0h at tile %0d has timeout flag %0d, expected %0d, %0d of %0d delivered, not to%s",
              msg.tid,
              tile,
              msg.tuser[`YNK_TUSER_ERR],
              record.expect_timeout,
              record.delivered,
              record.receivers.size(),
              missing
              ));
        show_acks(record);
        if (trace_acks && traced++ < trace_limit) trace_missing(record, "late");
      end
      if (record.either) begin
        settle_either(record);
      end else if (!record.expect_timeout && record.delivered != record.receivers.size())
        error($sformatf(
              "snoop TID %0h of tile %0d completed after %0d of %0d deliveries",
              msg.tid,
              tile,
              record.delivered,
              record.receivers.size()
              ));
      expect_done[tile].delete(index);
      return;
    end
    error($sformatf("tile %0d got a completion for TID %0h, none expected", tile, msg.tid));
  endfunction

  // A snoop that a fault may have cut reaches every member whole, or it times out
  function void fault_done(snoop_record record);
    if (!record.timed_out) begin
      check_whole(record);
      return;
    end
    lost_snoops++;
    lapsed.push_back(record);

    // Check that the fault took a copy or an ack. An ack that reached the snooper's NI 16
    // cycles before the completion was counted in time.
    begin
      int whole_acked = 0;
      foreach (record.receivers[index]) begin
        int member = record.receivers[index];
        if (record.got.exists(member) && !record.cut.exists(member) &&
            ack_reached(record, member, record.done_at - 16))
          whole_acked++;
      end
      if (whole_acked == record.receivers.size())
        error($sformatf("snoop TID %0h of tile %0d timed out with every copy whole and every ack at its NI",
                        record.msg.tid, record.msg.src));
    end
    foreach (expect_snoop[key]) begin
      for (int index = expect_snoop[key].size() - 1; index >= 0; index--)
        if (expect_snoop[key][index] == record) expect_snoop[key].delete(index);
    end
  endfunction

  function void check_whole(snoop_record record);
    int whole = 0;
    foreach (record.receivers[index]) begin
      int member = record.receivers[index];
      if (record.got.exists(member) && !record.cut.exists(member)) whole++;
    end
    if (whole != record.receivers.size())
      error($sformatf("snoop TID %0h of tile %0d completed without the timeout flag after %0d of %0d whole copies",
                      record.msg.tid, record.msg.src, whole, record.receivers.size()));
  endfunction

  // The sent snoop's beats that arrived, then one zero beat with TUSER[14] set
  function bit cut_copy(axis_msg sent, axis_msg seen);
    int last = seen.data.size() - 1;
    if (last < 0 || last >= sent.data.size() || sent.header_only()) return 0;
    if (seen.keep[last] != '0 || seen.data[last] != '0) return 0;
    if (seen.tuser != (last == 0 ? (sent.tuser | 16'h4000) : sent.tuser)) return 0;
    for (int beat = 0; beat < last; beat++) begin
      if (sent.keep[beat] != seen.keep[beat]) return 0;
      for (int lane = 0; lane < DataBytes; lane++) begin
        if (sent.keep[beat][lane] && sent.data[beat][8*lane+:8] != seen.data[beat][8*lane+:8])
          return 0;
      end
    end
    return 1;
  endfunction

  // A copy of a snoop that already completed by its timeout, whole or cut. A whole copy
  // is acked, and its source drops the ack as stale.
  function bit lapsed_copy(int tile, axis_msg msg);
    foreach (lapsed[index]) begin
      snoop_record record = lapsed[index];
      bit whole;
      if (record.msg.src != int'(msg.tdest) || !(tile inside {record.receivers})) continue;
      whole = same_msg(record.msg, msg, 0);
      if (!whole && !cut_copy(record.msg, msg)) continue;
      if (record.tag >= 0 && record.tag != int'(msg.tid)) continue;
      if (record.got.exists(tile)) error($sformatf("tile %0d got snoop %s twice", tile, msg.show()));
      record.got[tile] = 1;
      record.delivered_at[tile] = ynk_tb_cycle;
      late_copies++;
      if (!whole) begin
        record.cut[tile] = 1;
        cut_copies++;
      end else if (!mute[tile] && ack_port[tile] != null) begin
        axis_msg ack = new();
        ack.src = tile;
        ack.cls = `YNK_CLS_C_RSP;
        ack.tdest = msg.tdest;
        ack.tid = msg.tid;
        ack.tuser = 16'h8000;
        ack.data.push_back('0);
        ack.keep.push_back('0);
        ack_port[tile].answer(ack);
      end
      return 1;
    end
    return 0;
  endfunction

  // Members of a snoop, by the membership that its copies match
  function void members_of_record(snoop_record record, output int members[$]);
    members = record.receivers;
    if (!record.either) return;
    foreach (record.got[tile]) begin
      if (!(tile inside {record.receivers})) begin
        members = record.other_receivers;
        return;
      end
    end
  endfunction

  // A member's ack was handed to the snooper's NI after the copy and before a cycle
  function bit ack_reached(snoop_record record, int member, longint limit);
    longint offset = ynk_tb_cycle - ynk_fault_pkg::cycle;
    int key;
    if (record.tag < 0 || !record.delivered_at.exists(member)) return 0;
    key = ynk_fault_pkg::ack_key(model.tile_y(record.msg.src) * 8 + model.tile_x(record.msg.src),
                                 model.tile_y(member) * 8 + model.tile_x(member), record.tag);
    if (!ynk_fault_pkg::ack_seen.exists(key)) return 0;
    return ynk_fault_pkg::ack_seen[key] + offset >= record.delivered_at[member] &&
        ynk_fault_pkg::ack_seen[key] + offset < limit;
  endfunction

  // Where every ack that has not reached the snooper's NI waits
  function void trace_missing(snoop_record record, string what);
    int members[$];
    string waits[4];
    string names[4] = '{"copy not yet delivered to the member",
                        "ack queued in the tile's stream master",
                        "ack offered with TREADY low", "ack accepted by the NI, not seen at the source"};
    int counts[4];
    members_of_record(record, members);
    foreach (members[index]) begin
      int member = members[index];
      axis_master port = ack_port[member];
      int place = -1;
      if (ack_reached(record, member, ynk_tb_cycle + 1)) continue;
      if (!record.got.exists(member)) begin
        waits[0] = {waits[0], $sformatf(" %0d", member)};
        counts[0]++;
        continue;
      end
      if (port != null) begin
        foreach (port.queue[entry]) begin
          if (port.queue[entry].tuser[`YNK_TUSER_ACK] && int'(port.queue[entry].tdest) == record.msg.src &&
              int'(port.queue[entry].tid) == record.tag) begin
            place = entry;
            break;
          end
        end
      end
      if (place == 0 && port.vif.tvalid && !port.vif.tready) begin
        waits[2] = {waits[2], $sformatf(" %0d(since %0d)", member, port.offered_at)};
        counts[2]++;
      end else if (place >= 0) begin
        waits[1] = {waits[1], $sformatf(" %0d(place %0d of %0d)", member, place, port.queue.size())};
        counts[1]++;
      end else if (record.acked_at.exists(member)) begin
        waits[3] = {waits[3], $sformatf(" %0d(at %0d)", member, record.acked_at[member])};
        counts[3]++;
      end else begin
        waits[1] = {waits[1], $sformatf(" %0d(no ack made)", member)};
        counts[1]++;
      end
    end
    $display("[%0d]   %s snoop TID %0h of tile %0d, tag %s, accepted at cycle %0d, acks missing from %0d of %0d members",
             ynk_tb_cycle, what, record.msg.tid, record.msg.src,
             record.tag < 0 ? "not yet seen" : $sformatf("%0h", record.tag), record.msg.send_cycle,
             counts[0] + counts[1] + counts[2] + counts[3], members.size());
    for (int state = 0; state < 4; state++)
      if (counts[state] != 0) $display("[%0d]     %s:%s", ynk_tb_cycle, names[state], waits[state]);
  endfunction

  // Note the ack of a member against its snoop, found by the tag it carries
  function void ack_sent(axis_msg msg);
    if (!expect_done.exists(int'(msg.tdest))) return;
    foreach (expect_done[msg.tdest][index]) begin
      if (expect_done[msg.tdest][index].tag != int'(msg.tid)) continue;
      expect_done[msg.tdest][index].acked_at[msg.src] = ynk_tb_cycle;
      return;
    end
  endfunction

  // Show which members have not acked a snoop and which acked last
  function void show_acks(snoop_record record);
    int late = -1;
    longint last = -1;
    int unacked[$];
    foreach (record.delivered_at[tile]) begin
      if (!record.acked_at.exists(tile)) unacked.push_back(tile);
      else if (record.acked_at[tile] > last) begin
        last = record.acked_at[tile];
        late = tile;
      end
    end
    $display("[%0d]   snoop TID %0h of tile %0d: %0d deliveries from cycle %0d, %0d acks sent, none from %p, last ack from tile %0d at cycle %0d",
             ynk_tb_cycle, record.msg.tid, record.msg.src, record.delivered, record.msg.send_cycle,
             record.acked_at.num(), unacked, late, last);
  endfunction

  // A snoop of either membership must reach exactly one of the two sets
  function void settle_either(snoop_record record);
    bit matches_first = (record.delivered == record.receivers.size());
    bit matches_other = (record.delivered == record.other_receivers.size());
    foreach (record.receivers[index]) if (!record.got.exists(record.receivers[index])) matches_first = 0;
    foreach (record.other_receivers[index]) begin
      if (!record.got.exists(record.other_receivers[index])) matches_other = 0;
    end
    if (!record.expect_timeout && !matches_first && !matches_other)
      error($sformatf(
            "snoop TID %0h of tile %0d reached %0d tiles, neither the old nor the new membership",
            record.msg.tid,
            record.msg.src,
            record.delivered
            ));

    // Drop the copies the other membership would have delivered
    foreach (expect_snoop[key]) begin
      foreach (expect_snoop[key][index]) begin
        if (expect_snoop[key][index] == record) begin
          expect_snoop[key].delete(index);
          break;
        end
      end
    end
  endfunction

  // A message that may be lost can also arrive cut short by a link failure: the beats that
  // arrived, then one zero beat with TUSER[14] set
  function bit truncated_seen(int tile, int cls, axis_msg msg);
    int last = msg.data.size() - 1;
    if (last < 0 || msg.keep[last] != '0 || msg.data[last] != '0) return 0;
    foreach (maybe_lost[index]) begin
      axis_msg sent = maybe_lost[index];
      bit match;
      if (sent.src != msg.src || sent.tdest != tile || sent.cls != cls || sent.tid != msg.tid)
        continue;
      if (last > sent.data.size() || sent.header_only()) continue;
      match = (msg.tuser == (last == 0 ? (sent.tuser | 16'h4000) : sent.tuser));
      for (int beat = 0; beat < last; beat++) begin
        if (sent.keep[beat] != msg.keep[beat]) match = 0;
        for (int lane = 0; lane < DataBytes; lane++) begin
          if (sent.keep[beat][lane] && sent.data[beat][8*lane+:8] != msg.data[beat][8*lane+:8])
            match = 0;
        end
      end
      if (!match) continue;
      truncated++;
      maybe_lost.delete(index);
      return 1;
    end
    return 0;
  endfunction

  function void reject_seen(int tile, axis_msg msg);
    foreach (expect_reject[tile][index]) begin
      axis_msg sent = expect_reject[tile][index];
      if (sent.tid != msg.tid || sent.tdest != msg.tdest) continue;
      if (msg.keep[0] != '0 || msg.data.size() != 1 || msg.tuser != 16'h4000 || msg.data[0] != '0)
        error($sformatf("error message at tile %0d is malformed, %s", tile, msg.show()));
      expect_reject[tile].delete(index);
      rejected++;
      return;
    end
    if (truncated_seen(tile, `YNK_CLS_C_RSP, msg)) return;

    // An ack of either membership may be rejected
    foreach (maybe_rejected[index]) begin
      axis_msg sent = maybe_rejected[index];
      if (sent.src != tile || sent.tid != msg.tid || sent.tdest != msg.tdest) continue;
      if (msg.keep[0] != '0 || msg.data.size() != 1 || msg.tuser != 16'h4000 || msg.data[0] != '0)
        error($sformatf("error message at tile %0d is malformed, %s", tile, msg.show()));
      rejected++;
      maybe_rejected.delete(index);
      return;
    end

    // A message that may be lost can also be rejected when a failed link leaves it no route
    foreach (maybe_lost[index]) begin
      axis_msg sent = maybe_lost[index];
      if (sent.src != tile || sent.tid != msg.tid || sent.tdest != msg.tdest) continue;
      if (msg.keep[0] != '0 || msg.data.size() != 1 || msg.tuser != 16'h4000 || msg.data[0] != '0)
        error($sformatf("error message at tile %0d is malformed, %s", tile, msg.show()));
      rejected_lost++;
      maybe_lost.delete(index);
      return;
    end
    foreach (fragile_acks[index]) begin
      axis_msg sent = fragile_acks[index];
      if (sent.src != tile || sent.tid != msg.tid || sent.tdest != msg.tdest) continue;
      rejected_acks++;
      fragile_acks.delete(index);
      return;
    end
    error($sformatf("tile %0d got an error message, none expected, %s", tile, msg.show()));
  endfunction

  // Mean and 99th percentile of the samples sent inside a window
  function void latency_stats(longint first, longint last, output int count, output real mean,
                              output longint p99);
    longint window[$];
    real sum = 0;
    foreach (latency[index]) begin
      if (latency_sent[index] < first || latency_sent[index] > last) continue;
      window.push_back(latency[index]);
      sum += latency[index];
    end
    count = window.size();
    mean = 0;
    p99 = 0;
    if (count == 0) return;
    window.sort();
    mean = sum / count;
    p99 = window[(count * 99 + 99) / 100 - 1];
  endfunction

  // Messages to or from a reset tile may be sunk
  function void cut_tile(int tile);
    int keys[$];
    foreach (expect_unicast[key]) keys.push_back(key);
    foreach (keys[index]) begin
      int key = keys[index];
      if (key / 512 == tile || (key / 8) % 64 == tile) begin
        axis_msg list[$] = expect_unicast[key];
        foreach (list[entry]) maybe_lost.push_back(list[entry]);
        expect_unicast.delete(key);
      end
    end
  endfunction

  // Expectations still open, lost messages excluded
  function int open_count();
    int count = 0;
    foreach (expect_unicast[key]) count += expect_unicast[key].size();
    foreach (expect_snoop[key]) count += expect_snoop[key].size();
    foreach (expect_done[key]) count += expect_done[key].size();
    foreach (expect_reject[key]) count += expect_reject[key].size();
    return count;
  endfunction

  function void report_open();
    int shown = 0;
    foreach (expect_unicast[key]) begin
      foreach (expect_unicast[key][index]) begin
        if (shown++ < 5) error($sformatf("never delivered: %s", expect_unicast[key][index].show()));
      end
    end
    foreach (expect_snoop[key]) begin
      foreach (expect_snoop[key][index]) begin
        if (shown++ < 10)
          error($sformatf(
                "snoop never delivered to tile %0d: %s",
                (key / 8) % 64,
                expect_snoop[key][index].msg.show()
                ));
      end
    end
    foreach (expect_done[key]) begin
      foreach (expect_done[key][index]) begin
        if (shown++ < 15)
          error($sformatf("snoop never completed: %s", expect_done[key][index].msg.show()));
      end
    end
    foreach (expect_reject[key]) begin
      foreach (expect_reject[key][index]) begin
        if (shown++ < 20)
          error($sformatf("message never rejected: %s", expect_reject[key][index].show()));
      end
    end
  endfunction
endclass
