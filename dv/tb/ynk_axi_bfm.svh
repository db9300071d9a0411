// AXI4 bus-functional models

// Tile-side AXI4 master
class axi_master;
  int tile;
  virtual ynk_axi_if vif;
  scoreboard sb;

  // Knobs, percent of cycles
  int valid_gap = 0;
  int ready_gap = 0;
  int max_outstanding = 64;

  axi_burst pending[$];
  axi_burst aw_q[$];
  axi_burst w_q[$];
  axi_burst ar_q[$];
  axi_burst wr_out[int][$];
  axi_burst rd_out[int][$];
  axi_burst live[$];
  int w_beat;
  int issued;
  int completed;
  longint wait_longest;
  longint wait_total;
  int error_responses;

  function new(int tile_in, virtual ynk_axi_if vif_in, scoreboard sb_in);
    tile = tile_in;
    vif  = vif_in;
    sb   = sb_in;
  endfunction

  function bit busy();
    return pending.size() != 0 || live.size() != 0;
  endfunction

  // Drop every burst, as a tile reset does
  function void clear(bit forget);
    foreach (live[index]) begin
      if (forget) sb.cut_burst(live[index]);
    end
    pending.delete();
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    wr_out.delete();
    rd_out.delete();
    live.delete();
    w_beat = 0;
    vif.awvalid = 1'b0;
    vif.wvalid = 1'b0;
    vif.arvalid = 1'b0;
  endfunction

  // Two bursts conflict when one writes a byte the other touches
  function bit conflicts(axi_burst req);
    longint unsigned first;
    longint unsigned last;
    longint unsigned other_first;
    longint unsigned other_last;
    sb.model.burst_span(req, first, last);
    foreach (live[index]) begin
      if (!req.write && !live[index].write) continue;
      sb.model.burst_span(live[index], other_first, other_last);
      if (first <= other_last && other_first <= last) return 1;
    end
    return 0;
  endfunction

  function bit gap(int percent);
    return percent > 0 && $urandom_range(99) < percent;
  endfunction

  task step(bit in_reset);
    bit aw_done = vif.awvalid && vif.awready;
    bit w_done = vif.wvalid && vif.wready;
    bit b_done = vif.bvalid && vif.bready;
    bit ar_done = vif.arvalid && vif.arready;
    bit r_done = vif.rvalid && vif.rready;

    // Keep requests waiting through a reset so one meets its first cycle
    if (in_reset && (aw_done || w_done || ar_done || b_done || r_done)) begin
      sb.error($sformatf("tile %0d AXI handshake while its NI is in reset", tile));
      aw_done = 0;
      w_done  = 0;
      ar_done = 0;
      b_done  = 0;
      r_done  = 0;
    end

    // Record address handshakes
    if (aw_done) begin
      aw_q[0].addr_cycle = ynk_tb_cycle;
      wr_out[aw_q[0].id].push_back(aw_q[0]);
      void'(aw_q.pop_front());
    end
    if (ar_done) begin
      ar_q[0].addr_cycle = ynk_tb_cycle;
      rd_out[ar_q[0].id].push_back(ar_q[0]);
      void'(ar_q.pop_front());
    end
    if (w_done) begin
      w_beat++;
      if (w_beat > w_q[0].len) begin
        void'(w_q.pop_front());
        w_beat = 0;
      end
    end

    // Match write responses per ID
    if (b_done) begin
      if (!wr_out.exists(vif.bid) || wr_out[vif.bid].size() == 0) begin
        sb.error($sformatf("tile %0d B with ID %0h and no write outstanding", tile, vif.bid));
      end else begin
        axi_burst req = wr_out[vif.bid].pop_front();
        req.bresp = vif.bresp;
        finish(req);
      end
    end

    // Collect read beats per ID
    if (r_done) begin
      if (!rd_out.exists(vif.rid) || rd_out[vif.rid].size() == 0) begin
        sb.error($sformatf("tile %0d R with ID %0h and no read outstanding", tile, vif.rid));
      end else begin
        axi_burst req = rd_out[vif.rid][0];
        req.rdata.push_back(vif.rdata);
        req.rresp.push_back(vif.rresp);
        req.rlast_seen.push_back(vif.rlast);
        if (vif.rlast != (req.rdata.size() == req.len + 1))
          sb.error($sformatf(
                   "tile %0d RLAST wrong on beat %0d of %s", tile, req.rdata.size() - 1, req.show()
                   ));
        if (vif.rlast || req.rdata.size() == req.len + 1) begin
          void'(rd_out[vif.rid].pop_front());
          finish(req);
        end
      end
    end

    // Issue the oldest pending burst when nothing it touches is in flight
    while (pending.size() != 0 && live.size() < max_outstanding &&
           (pending[0].no_wait || !conflicts(
        pending[0]
    ))) begin
      axi_burst req = pending.pop_front();
      live.push_back(req);
      issued++;
      if (req.write) begin
        aw_q.push_back(req);
        w_q.push_back(req);
      end else begin
        ar_q.push_back(req);
      end
      if (!req.no_wait) break;
    end

    // Drive the address and data channels
    if (!vif.awvalid || aw_done) begin
      if (aw_q.size() != 0 && !gap(valid_gap)) drive_aw(aw_q[0]);
      else vif.awvalid <= 1'b0;
    end
    if (!vif.arvalid || ar_done) begin
      if (ar_q.size() != 0 && !gap(valid_gap)) drive_ar(ar_q[0]);
      else vif.arvalid <= 1'b0;
    end
    if (!vif.wvalid || w_done) begin
      if (w_q.size() != 0 && !gap(valid_gap)) begin
        vif.wvalid <= 1'b1;
        vif.wdata  <= w_q[0].wdata[w_beat];
        vif.wstrb  <= w_q[0].wstrb[w_beat];
        vif.wlast  <= (w_beat == w_q[0].len);
      end else begin
        vif.wvalid <= 1'b0;
      end
    end
    vif.bready <= !gap(ready_gap);
    vif.rready <= !gap(ready_gap);
  endtask

  task drive_aw(axi_burst req);
    vif.awvalid <= 1'b1;
    vif.awid <= req.id;
    vif.awaddr <= req.addr[`YNK_ADDR_WIDTH-1:0];
    vif.awlen <= 8'(req.len);
    vif.awsize <= 3'(req.size);
    vif.awburst <= req.burst;
    vif.awlock <= req.lock;
    vif.awcache <= req.cache;
    vif.awprot <= req.prot;
    vif.awqos <= req.qos;
    vif.awregion <= req.region;
  endtask

  task drive_ar(axi_burst req);
    vif.arvalid <= 1'b1;
    vif.arid <= req.id;
    vif.araddr <= req.addr[`YNK_ADDR_WIDTH-1:0];
    vif.arlen <= 8'(req.len);
    vif.arsize <= 3'(req.size);
    vif.arburst <= req.burst;
    vif.arlock <= req.lock;
    vif.arcache <= req.cache;
    vif.arprot <= req.prot;
    vif.arqos <= req.qos;
    vif.arregion <= req.region;
  endtask

  function void idle();
    vif.awvalid = 1'b0;
    vif.wvalid  = 1'b0;
    vif.arvalid = 1'b0;
    vif.bready  = 1'b0;
    vif.rready  = 1'b0;
  endfunction

  function bit response_okay(axi_burst req);
    foreach (req.rresp[beat]) if (req.rresp[beat] != `YNK_RESP_OKAY) return 0;
    return 1;
  endfunction

  function void finish(axi_burst req);
    req.done = 1;
    req.done_cycle = ynk_tb_cycle;
    if (req.done_cycle - req.addr_cycle > wait_longest) wait_longest = req.done_cycle - req.addr_cycle;
    wait_total += req.done_cycle - req.addr_cycle;
    if (req.write && req.bresp != `YNK_RESP_OKAY) error_responses++;
    if (!req.write && !response_okay(req)) error_responses++;
    foreach (live[index]) begin
      if (live[index] == req) begin
        live.delete(index);
        break;
      end
    end
    completed++;
    sb.check_burst(req);
  endfunction
endclass

// Controller-side AXI4 slave with a sparse memory
class axi_memory;
  int ctrl;
  virtual ynk_axi_if vif;
  scoreboard sb;

  // Knobs
  int ready_gap = 0;
  int valid_gap = 0;
  int latency_min = 0;
  int latency_max = 0;

  // Response order, latency and gaps come from the simulator's generator while this is 0
  longint unsigned own_state = 0;

  bit [7:0] store[longint unsigned];
  bit hold_line[longint unsigned];

  typedef struct {
    bit write;
    int id;
    longint unsigned addr;
    int len;
    int size;
    longint addr_cycle;
    longint ready_cycle;
    int beats_in;
    bit [1:0] resp;
  } access_t;

  access_t aw_wait[$];
  access_t b_ready_q[$];
  access_t r_q[$];
  int r_index;
  int r_beat;
  int b_index;
  bit id_busy[int];
  beat_t w_data[$];
  keep_t w_strb[$];
  bit w_last[$];

  // Completed accesses for ordering and latency checks
  access_t done_log[$];
  access_t addr_log[$];

  function new(int ctrl_in, virtual ynk_axi_if vif_in, scoreboard sb_in);
    ctrl = ctrl_in;
    vif = vif_in;
    sb = sb_in;
    r_index = -1;
    b_index = -1;
  endfunction

  function void idle();
    vif.awready = 1'b0;
    vif.wready  = 1'b0;
    vif.arready = 1'b0;
    vif.bvalid  = 1'b0;
    vif.rvalid  = 1'b0;
  endfunction

  function bit busy();
    return aw_wait.size() != 0 || b_ready_q.size() != 0 || r_q.size() != 0;
  endfunction

  function void clear();
    aw_wait.delete();
    b_ready_q.delete();
    r_q.delete();
    id_busy.delete();
    w_data.delete();
    w_strb.delete();
    w_last.delete();
    r_index = -1;
    r_beat  = 0;
    b_index = -1;
  endfunction

  // Draw below a range from the controller's own stream, once a test has seeded it
  function int below(int range);
    if (own_state == 0) return $urandom_range(range - 1);
    own_state ^= own_state << 13;
    own_state ^= own_state >> 7;
    own_state ^= own_state << 17;
    return int'(own_state % longint'(range));
  endfunction

  function bit gap(int percent);
    return percent > 0 && below(100) < percent;
  endfunction

  function byte_t read_byte(longint unsigned addr);
    return store.exists(addr) ? store[addr] : init_byte(addr);
  endfunction

  function bit [1:0] line_resp(longint unsigned addr);
    longint unsigned line = addr >> 6;
    return sb.model.err_line.exists(line) ? sb.model.err_line[line] : `YNK_RESP_OKAY;
  endfunction

  // Every request from a target NI is one INCR burst inside one line
  function void check_request(access_t req, int burst);
    longint unsigned nb = 1 << req.size;
    longint unsigned last = (req.addr / nb) * nb + nb * (req.len + 1) - 1;
    string what = $sformatf(
        "controller %0d %s id %0d addr %0h len %0d size %0d burst %0d",
        ctrl,
        req.write ? "AW" : "AR",
        req.id,
        req.addr,
        req.len,
        req.size,
        burst
    );
    if (sb.model.ctrl_of(req.addr) != ctrl) sb.error({what, ": address of another controller"});
    if (burst != `YNK_BURST_INCR) sb.error({what, ": burst is not INCR"});
    if (req.size > 5) sb.error({what, ": size above the bus width"});
    if ((req.addr >> 6) != (last >> 6)) sb.error({what, ": burst leaves its line"});
    if (req.id >= `YNK_XNI_ENTRIES) sb.error({what, ": ID beyond the entry count"});
    if (id_busy.exists(req.id)) sb.error({what, ": ID already outstanding"});
    if (sb.poisoned(req.addr, last)) sb.error({what, ": part of a rejected burst was forwarded"});
    id_busy[req.id] = 1;
  endfunction

  function longint draw_ready(longint start);
    return start + latency_min +
        ((latency_max > latency_min) ? below(latency_max - latency_min + 1) : 0);
  endfunction

  function bit held(access_t req);
    return hold_line.exists(req.addr >> 6);
  endfunction

  // Oldest response whose time has come, and first for its ID
  function int pick(ref access_t candidates[$]);
    int choices[$];
    bit seen[int];
    foreach (candidates[index]) begin
      if (seen.exists(candidates[index].id)) continue;
      seen[candidates[index].id] = 1;
      if (candidates[index].ready_cycle <= ynk_tb_cycle && !held(candidates[index]))
        choices.push_back(index);
    end
    if (choices.size() == 0) return -1;
    return choices[below(choices.size())];
  endfunction

  task step(bit in_reset);
    bit aw_done = vif.awvalid && vif.awready;
    bit w_done = vif.wvalid && vif.wready;
    bit b_done = vif.bvalid && vif.bready;
    bit ar_done = vif.arvalid && vif.arready;
    bit r_done = vif.rvalid && vif.rready;

    if (in_reset) begin
      clear();
      vif.awready <= 1'b0;
      vif.wready  <= 1'b0;
      vif.arready <= 1'b0;
      vif.bvalid  <= 1'b0;
      vif.rvalid  <= 1'b0;
      return;
    end

    // Accept requests
    if (aw_done) begin
      access_t req;
      req.write = 1;
      req.id = int'(vif.awid);
      req.addr = vif.awaddr;
      req.len = vif.awlen;
      req.size = vif.awsize;
      req.addr_cycle = ynk_tb_cycle;
      check_request(req, vif.awburst);
      aw_wait.push_back(req);
      addr_log.push_back(req);
    end
    if (ar_done) begin
      access_t req;
      req.write = 0;
      req.id = int'(vif.arid);
      req.addr = vif.araddr;
      req.len = vif.arlen;
      req.size = vif.arsize;
      req.addr_cycle = ynk_tb_cycle;
      req.ready_cycle = draw_ready(ynk_tb_cycle);
      check_request(req, vif.arburst);
      req.resp = line_resp(req.addr);
      r_q.push_back(req);
      addr_log.push_back(req);
    end
    if (w_done) begin
      w_data.push_back(vif.wdata);
      w_strb.push_back(vif.wstrb);
      w_last.push_back(vif.wlast);
    end

    // Store write beats in address order
    while (aw_wait.size() != 0 && w_data.size() != 0) begin
      access_t req = aw_wait[0];
      longint unsigned nb = 1 << req.size;
      longint unsigned beat_addr = (req.beats_in == 0) ? req.addr :
          (req.addr / nb) * nb + req.beats_in * nb;
      longint unsigned bus_base = (beat_addr / DataBytes) * DataBytes;
      int low = int'(beat_addr - bus_base);
      int high = int'((beat_addr / nb) * nb + nb - 1 - bus_base);
      beat_t data = w_data.pop_front();
      keep_t strb = w_strb.pop_front();
      bit last = w_last.pop_front();
      for (int lane = 0; lane < DataBytes; lane++) begin
        if (!strb[lane]) continue;
        if (lane < low || lane > high)
          sb.error($sformatf(
                   "controller %0d write strobe on lane %0d outside the beat at %0h",
                   ctrl,
                   lane,
                   beat_addr
                   ));
        else if (line_resp(beat_addr) == `YNK_RESP_OKAY) store[bus_base+lane] = data[8*lane+:8];
      end
      if (last != (req.beats_in == req.len))
        sb.error($sformatf(
                 "controller %0d WLAST wrong on beat %0d of id %0d", ctrl, req.beats_in, req.id));
      req.beats_in++;
      aw_wait[0] = req;
      if (req.beats_in > req.len) begin
        req.ready_cycle = draw_ready(ynk_tb_cycle);
        req.resp = line_resp(req.addr);
        b_ready_q.push_back(req);
        void'(aw_wait.pop_front());
      end
    end

    // Retire the response channels
    if (b_done) begin
      access_t req = b_ready_q[b_index];
      req.ready_cycle = ynk_tb_cycle;
      done_log.push_back(req);
      id_busy.delete(req.id);
      b_ready_q.delete(b_index);
      b_index = -1;
    end
    if (r_done) begin
      r_beat++;
      if (r_beat > r_q[r_index].len) begin
        access_t req = r_q[r_index];
        req.ready_cycle = ynk_tb_cycle;
        done_log.push_back(req);
        id_busy.delete(req.id);
        r_q.delete(r_index);
        r_index = -1;
        r_beat  = 0;
      end
    end

    // Drive write responses
    if (!vif.bvalid || b_done) begin
      b_index = gap(valid_gap) ? -1 : pick(b_ready_q);
      if (b_index >= 0) begin
        vif.bvalid <= 1'b1;
        vif.bid <= `YNK_AXI_ID_WIDTH'(b_ready_q[b_index].id);
        vif.bresp <= b_ready_q[b_index].resp;
      end else begin
        vif.bvalid <= 1'b0;
      end
    end

    // Drive read data, one burst at a time
    if (!vif.rvalid || r_done) begin
      if (r_index < 0 && !gap(valid_gap)) r_index = pick(r_q);
      if (r_index >= 0 && !gap(valid_gap)) drive_r(r_q[r_index]);
      else vif.rvalid <= 1'b0;
    end

    vif.awready <= !gap(ready_gap);
    vif.wready  <= !gap(ready_gap);
    vif.arready <= !gap(ready_gap);
  endtask

  task drive_r(access_t req);
    longint unsigned nb = 1 << req.size;
    longint unsigned beat_addr = (r_beat == 0) ? req.addr : (req.addr / nb) * nb + r_beat * nb;
    longint unsigned bus_base = (beat_addr / DataBytes) * DataBytes;
    beat_t data;
    for (int lane = 0; lane < DataBytes; lane++) data[8*lane+:8] = read_byte(bus_base + lane);
    if (req.resp != `YNK_RESP_OKAY) data = {8{$urandom()}};
    vif.rvalid <= 1'b1;
    vif.rid <= `YNK_AXI_ID_WIDTH'(req.id);
    vif.rdata <= data;
    vif.rresp <= req.resp;
    vif.rlast <= (r_beat == req.len);
  endtask
endclass
