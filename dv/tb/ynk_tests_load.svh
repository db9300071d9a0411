// Load, reconfiguration and link noise tests

  // Private stimulus stream, so that two phases of a test draw the same choices
  longint unsigned draw_state = 64'h2545_f491_4f6c_dd1d;
  bit feeding;
  bit sink_logged;

  // Per-tile backlog allowed at the end of a load window, in flits
  int backlog_limit = 16;

  // Share of a link that a load capped by its routes may ask of the busiest channel
  real link_margin = 0.5;

  typedef struct {
    longint offered;
    longint accepted;
    longint delivered;
    int backlog_max;
    int backlog_tile;
    int window_backlog_max;
    int samples;
    real latency_mean;
    longint latency_p99;
  } load_result_t;

  function int draw(int range);
    draw_state ^= draw_state << 13;
    draw_state ^= draw_state >> 7;
    draw_state ^= draw_state << 17;
    return int'(draw_state % longint'(range));
  endfunction

  function int run_seed();
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    return seed;
  endfunction

  // Restart the private stream from the run's seed, or from a seed that many above it
  function void reseed(int salt = 0, int offset = 0);
    int seed = run_seed() + offset;
    draw_state = 64'h2545_f491_4f6c_dd1d ^ (longint'(seed) * 64'h9e37_79b9_7f4a_7c15) ^ longint'(salt);
    if (draw_state == 0) draw_state = 1;
  endfunction

  function int tile_at(int x, int y);
    return y * e.mesh_x + x;
  endfunction

  // Tiles that the shadow copies put in a partition, before the commit
  function void next_tiles_of(int part, output int list[$]);
    list.delete();
    for (int tile = 0; tile < e.tiles; tile++) begin
      bit [31:0] value = e.model.shadow[tile][`YNK_R_PART];
      if (value[`YNK_PART_ID] == part && value[`YNK_PART_MEMBER]) list.push_back(tile);
    end
  endfunction

  function bit [63:0] next_members(int tile);
    return {e.model.shadow[tile][`YNK_R_MEMBER_HI], e.model.shadow[tile][`YNK_R_MEMBER_LO]} &
        e.model.tile_mask();
  endfunction

  function longint unsigned next_region(int tile);
    return {e.model.shadow[tile][`YNK_R_WIN_BASE_HI], e.model.shadow[tile][`YNK_R_WIN_BASE_LO]} +
        ((longint'(tile) + 1) << 20);
  endfunction

  // Start the sequence and wait for it to end, then follow it in the model
  task reconf_run(output bit aborted, output int spent, output longint waited);
    bit [31:0] status;
    bit [31:0] cycles_reg;
    bit slverr;
    longint start;
    string outcome;
    e.reg_write(`YNK_G_RECONF_CMD, 1);
    start = ynk_tb_cycle;
    do begin
      e.reg_read(`YNK_G_STATUS, status, slverr);
    end while (status[1] && ynk_tb_cycle - start < 12000);
    waited = ynk_tb_cycle - start;
    e.reg_read(`YNK_G_RECONF_CYCLES, cycles_reg, slverr);
    spent = int'(cycles_reg);
    aborted = status[2];
    outcome = aborted ? "aborted" : "committed";
    $display("[%0d] reconfiguration %s after %0d cycles by RECONF_CYCLES, %0d seen over APB",
             ynk_tb_cycle, outcome, spent, waited);
    if (status[1]) begin
      e.sb.error("reconfiguration still busy after 12000 cycles");
      return;
    end
    if (aborted) e.model.glob[`YNK_G_STATUS] |= 32'h4;
    else e.model.commit();
    if (status[7:4] != 4'(e.model.config_epoch))
      e.sb.error($sformatf(
                 "configuration epoch %0d, expected %0d", status[7:4], e.model.config_epoch));
  endtask

  // Pop the whole log, and find the abort record of node 127, whose step is checked when given.
  // Records that a background reader has already taken are searched too.
  task check_abort_logged(int step = 0);
    log_entry_t entries[$];
    bit found = 0;
    pop_log(entries);
    for (int index = log_seen.size() - 1; index >= 0; index--) entries.push_front(log_seen[index]);
    foreach (entries[index]) begin
      bit [31:0] data = entries[index].data;
      bit [31:0] info = entries[index].info;
      if (data[27:24] == `YNK_EVT_SINK) sink_logged = 1;
      if (data[27:24] != `YNK_EVT_RECONF_ABORT) begin
        $display("[%0d] log entry %0d: event %0d from node %0d, data %06h", ynk_tb_cycle, index,
                 data[27:24], info[30:24], data[23:0]);
        continue;
      end
      found = 1;
      $display("[%0d] abort logged by node %0d, detail %0d", ynk_tb_cycle, info[30:24],
               data[`YNK_ED_DETAIL]);
      if (info[30:24] != 7'h7f) e.sb.error($sformatf("abort logged by node %0d, not 127", info[30:24]));
      if (step > 0 && data[`YNK_ED_DETAIL] != step - 1)
        e.sb.error($sformatf("abort detail %0d, expected step %0d minus one", data[`YNK_ED_DETAIL],
                             step));
    end
    if (!found) e.sb.error("aborted reconfiguration left no RECONF_ABORT record in the log");
  endtask

  // Full line at a tile's own line index, reads and writes mixed
  function axi_burst line_burst(int tile, longint unsigned base, int index);
    axi_burst req = e.burst(
        tile, draw(2), base + (longint'(index % 2048) << 6), 1, 5, `YNK_BURST_INCR, draw(4)
    );
    return req;
  endfunction

  // Coherence message to a random partner, header only or one or two data beats
  function axis_msg random_message(int tile, int partner);
    int beats = draw(3);
    int cls = draw(2) ? `YNK_CLS_C_REQ : `YNK_CLS_C_RSP;
    return e.message(tile, cls, partner, beats == 0 ? 1 : beats, beats == 0);
  endfunction

  // Flits a tile has been offered and its NI has not yet started to take
  function int backlog_of(int tile);
    int flits = 0;
    for (int cls = 0; cls < 3; cls++) begin
      foreach (e.stream_tx[tile][cls].queue[index]) begin
        if (e.stream_tx[tile][cls].queue[index].send_cycle == 0)
          flits += e.stream_tx[tile][cls].queue[index].flits();
      end
    end
    foreach (e.master[tile].pending[index]) begin
      if (e.master[tile].pending[index].addr_cycle == 0)
        flits += e.master[tile].pending[index].write ? 3 : 1;
    end
    return flits;
  endfunction

  // Load of the requirement, or +load_rate in thousandths of a flit per node per cycle
  function real target_rate();
    int per_mille;
    if ($value$plusargs("load_rate=%d", per_mille)) return per_mille / 1000.0;
    return 0.3;
  endfunction

  // Cap a load so that the busiest channel of the test's routes carries at most link_margin
  // flits per cycle. The run script takes that channel from the configuration checker and
  // passes its flits per cycle for each flit offered per node, in thousandths.
  function real capped_rate(string what, real target);
    int peak;
    string where;
    real cap;
    real rate = target;
    if (!$value$plusargs("peak_link=%d", peak) || peak <= 0) begin
      e.sb.error($sformatf("%s needs +peak_link from the configuration checker", what));
      return target;
    end
    if (!$value$plusargs("peak_at=%s", where)) where = "unnamed";
    cap = $floor(1000.0 * link_margin * 1000.0 / peak) / 1000.0;
    if (cap < rate) rate = cap;
    $display("[%0d] %s: busiest channel %s carries %.3f flits per cycle per flit offered per node, so %.2f of a link allows %.3f",
             ynk_tb_cycle, what, where, peak / 1000.0, link_margin, cap);
    $display("[%0d] %s: offering %.3f flits per node per cycle (target %.3f, %.3f on that channel)",
             ynk_tb_cycle, what, rate, target, rate * peak / 1000.0);
    return rate;
  endfunction

  // Offer a load from every tile to uniformly random other tiles, a share of the draws as
  // line requests, over a warm-up and a measured window
  task offer_load(int warmup, int window, int memory_percent, real rate,
                  output load_result_t result);
    real credit[64];
    longint start;
    longint finish;
    longint delivered_before;
    axis_msg msgs[$];
    axi_burst reqs[$];
    result = '{default: 0};
    reseed();
    e.sb.keep_latency = 1;
    $display("[%0d] offering %.3f flits per node per cycle, %0d cycles of warm-up and %0d measured",
             ynk_tb_cycle, rate, warmup, window);
    for (int cycle = 0; cycle < warmup + window; cycle++) begin
      if (cycle == warmup) begin
        start = ynk_tb_cycle;
        delivered_before = e.sb.flits_delivered;
      end
      for (int tile = 0; tile < e.tiles; tile++) begin
        credit[tile] += rate;
        while (credit[tile] > 0.0) begin
          int flits;
          if (draw(100) < memory_percent) begin
            axi_burst req = e.burst(tile, draw(2), e.region(tile) + (longint'(draw(1024)) << 6), 1,
                                    5, `YNK_BURST_INCR, draw(4));
            flits = req.write ? 3 : 1;
            reqs.push_back(req);
            e.submit(req);
          end else begin
            axis_msg msg = random_message(tile, (tile + 1 + draw(e.tiles - 1)) % e.tiles);
            flits = msg.flits();
            msgs.push_back(msg);
            e.send(msg);
          end
          credit[tile] -= flits;
          if (cycle >= warmup) result.offered += flits;
        end
      end

      // Sample the backlog now and then
      if (cycle >= warmup && cycle % 256 == 0) begin
        for (int tile = 0; tile < e.tiles; tile++) begin
          int backlog = backlog_of(tile);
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

    // Backlog left at the end of the window, printed as a map when over the limit
    for (int tile = 0; tile < e.tiles; tile++) begin
      int backlog = backlog_of(tile);
      if (backlog > result.backlog_max) begin
        result.backlog_max  = backlog;
        result.backlog_tile = tile;
      end
    end
    if (result.backlog_max > backlog_limit) begin
      for (int y = e.mesh_y - 1; y >= 0; y--) begin
        string row = "";
        for (int x = 0; x < e.mesh_x; x++) row = {row, $sformatf(" %6d", backlog_of(tile_at(x, y)))};
        $display("  backlog row %0d:%s", y, row);
      end
    end

    // Accepted means taken by its NI inside the window
    foreach (reqs[index]) begin
      if (reqs[index].addr_cycle > start && reqs[index].addr_cycle <= finish)
        result.accepted += reqs[index].write ? 3 : 1;
    end
    foreach (msgs[index]) begin
      if (msgs[index].send_cycle > start && msgs[index].send_cycle <= finish)
        result.accepted += msgs[index].flits();
    end
    e.sb.latency_stats(start + 1, finish, result.samples, result.latency_mean, result.latency_p99);
  endtask

  // Every offered flit taken, and the backlog bounded independently of the window
  function void check_load(string what, int window, real wanted, load_result_t result,
                            int nodes = 0);
    int count = nodes ? nodes : e.tiles;
    real rate = real'(result.offered) / (window * count);
    $display("[%0d] %s: offered %.4f, accepted %.4f, delivered %.4f flits per node per cycle",
             ynk_tb_cycle, what, rate, real'(result.accepted) / (window * count),
             real'(result.delivered) / (window * count));
    $display("[%0d] %s: backlog at the end %0d flits (tile %0d), largest sampled %0d, limit %0d",
             ynk_tb_cycle, what, result.backlog_max, result.backlog_tile, result.window_backlog_max,
             backlog_limit);
    $display("[%0d] %s: latency of %0d messages, mean %.1f cycles, 99th percentile %0d cycles",
             ynk_tb_cycle, what, result.samples, result.latency_mean, result.latency_p99);
    if (rate < wanted - 3.0 / window)
      e.sb.error($sformatf("offered load %.4f below %.3f", rate, wanted));
    if (result.backlog_max > backlog_limit)
      e.sb.error($sformatf(
                 "tile %0d still holds %0d offered flits at the end of the window, limit %0d",
                 result.backlog_tile,
                 result.backlog_max,
                 backlog_limit
                 ));
  endfunction

  // Windows of the load tests, the requirement's on the full mesh
  function void load_windows(output int warmup, output int window);
    warmup = 1000;
    window = 10000;
    if (!$value$plusargs("load_window=%d", window)) window = 10000;
  endfunction

  // Uniform random coherence load of 0.3 flits per node per cycle
  task uniform();
    int warmup;
    int window;
    load_result_t result;
    real rate = target_rate();
    load_windows(warmup, window);
    e.knobs(0, 0, 0, 0);
    offer_load(warmup, window, 0, rate, result);
    check_load("uniform", window, rate, result);
    e.drain(80000);
  endtask

  // A fifth of the draws as line requests to the edge controllers. Every request ends in
  // column 0 or the last column, so the load is capped by the busiest edge-column link.
  task mixed_load();
    int warmup;
    int window;
    real rate = capped_rate("mixed_load", target_rate());
    load_result_t result;
    load_windows(warmup, window);
    e.knobs(0, 0, 0, 0);
    offer_load(warmup, window, 20, rate, result);
    check_load("mixed_load", window, rate, result);
    e.drain(80000);
  endtask

  // Flits delivered to and completed by a set of tiles
  function longint flits_of(int list[$]);
    longint total = 0;
    foreach (list[index]) begin
      int tile = list[index];
      total += e.stream_rx[tile][`YNK_CLS_C_REQ].received + e.stream_rx[tile][`YNK_CLS_C_REQ].beats;
      total += 4 * e.master[tile].completed;
    end
    return total;
  endfunction

  // Keep a tile's stream of one class holding a few messages to a destination
  function void top_up(int tile, int cls, int dst, int depth);
    if (e.stream_tx[tile][cls].queue.size() < depth) e.send(e.message(tile, cls, dst, 2));
  endfunction

  // Private stream of each source in the saturation load, so that a source makes the same
  // choices in every phase of a seed however the network times its messages
  longint unsigned source_state[64];
  int source_round[64][$];

  function int source_draw(int tile, int range);
    source_state[tile] ^= source_state[tile] << 13;
    source_state[tile] ^= source_state[tile] >> 7;
    source_state[tile] ^= source_state[tile] << 17;
    return int'(source_state[tile] % longint'(range));
  endfunction

  // Seed every source from the run's seed and the tile number, with no round under way
  function void reseed_sources(int salt, int offset);
    reseed(salt, offset);
    for (int tile = 0; tile < 64; tile++) begin
      source_state[tile] = draw_state ^ ((longint'(tile) + 1) * 64'hbf58_476d_1ce4_e5b9);
      if (source_state[tile] == 0) source_state[tile] = 1;
      repeat (8) void'(source_draw(tile, 2));
      source_round[tile].delete();
    end
  endfunction

  // Next destination of a source. Every round visits each other member once in a fresh
  // shuffle, so the share of traffic on each path is the same for every seed.
  function int next_partner(int tile, int members[$]);
    if (source_round[tile].size() == 0) begin
      foreach (members[index]) begin
        if (members[index] != tile) source_round[tile].push_back(members[index]);
      end
      for (int index = source_round[tile].size() - 1; index > 0; index--) begin
        int other = source_draw(tile, index + 1);
        int held = source_round[tile][index];
        source_round[tile][index] = source_round[tile][other];
        source_round[tile][other] = held;
      end
    end
    return source_round[tile].pop_front();
  endfunction

  // Keep every quiet tile saturated, and the hot partition too when asked. A source counts as
  // saturated when its stream holds a message and asserts TVALID in every cycle of the window.
  task saturate(int quiet[$], int hot[$], int hot_spot, bit memory, bit load_hot, int window,
                output real rate, output real batches[$]);
    int warmup = 500;
    int line_index[64];
    bit write_first[64];
    longint start_flits;
    longint start_hot;
    longint stalls = 0;
    longint offers = 0;
    longint idle = 0;
    int idle_tile = -1;
    longint quiet_offers = 0;
    longint quiet_idle = 0;
    int quiet_idle_tile = -1;
    int spot[$] = '{hot_spot};
    real hot_rate;
    int batch = 1000;
    longint batch_flits;
    string traffic = memory ? "coherence and memory traffic" : "coherence traffic";
    string neighbour = load_hot ? "hot" : "idle";
    void'($value$plusargs("iso_warmup=%d", warmup));
    void'($value$plusargs("iso_batch=%d", batch));
    if (batch < 1) batch = 1;
    batches.delete();
    reseed_sources(memory, 0);
    e.own_streams(run_seed());
    $display("[%0d] partition 0 saturated with %s, partition 1 %s, window %0d cycles, seed %0d",
             ynk_tb_cycle, traffic, neighbour, window, run_seed());
    for (int cycle = 0; cycle < warmup + window; cycle++) begin
      if (cycle == warmup) begin
        start_flits = flits_of(quiet);
        start_hot   = flits_of(spot);
        batch_flits = start_flits;
      end

      // Report each batch of the window
      if (cycle > warmup && (cycle - warmup) % batch == 0) begin
        longint now = flits_of(quiet);
        batches.push_back(real'(now - batch_flits) / (batch * quiet.size()));
        batch_flits = now;
        $display("[%0d] batch %0d: %.5f flits per tile per cycle", ynk_tb_cycle, batches.size(),
                 batches[$]);
      end

      // Quiet sources, checked for an empty queue before the top-up, with line requests in
      // pairs of one read and one write
      foreach (quiet[index]) begin
        int tile = quiet[index];
        axis_master stream = e.stream_tx[tile][`YNK_CLS_C_REQ];
        if (cycle >= warmup) begin
          quiet_offers++;
          if (stream.queue.size() == 0 || !stream.vif.tvalid) begin
            quiet_idle++;
            quiet_idle_tile = tile;
          end
        end
        if (stream.queue.size() < 4)
          e.send(e.message(tile, `YNK_CLS_C_REQ, next_partner(tile, quiet), 2));
        if (memory && e.master[tile].pending.size() < 2 && e.master[tile].live.size() < 16) begin
          if (line_index[tile] % 2 == 0) write_first[tile] = source_draw(tile, 2);
          e.submit(e.burst(tile, write_first[tile] ^ line_index[tile][0],
                           e.region(tile) + (longint'(line_index[tile] % 2048) << 6), 1, 5,
                           `YNK_BURST_INCR, source_draw(tile, 4)));
          line_index[tile]++;
        end
      end

      // Hot sources, checked for an empty queue before the top-up
      if (load_hot) begin
        foreach (hot[index]) begin
          if (hot[index] == hot_spot) continue;
          for (int cls = `YNK_CLS_C_REQ; cls <= `YNK_CLS_C_RSP; cls += 2) begin
            axis_master stream = e.stream_tx[hot[index]][cls];
            if (cycle >= warmup) begin
              offers++;
              if (stream.queue.size() == 0 || !stream.vif.tvalid) begin
                idle++;
                idle_tile = hot[index];
              end
              if (stream.vif.tvalid && !stream.vif.tready) stalls++;
            end
            top_up(hot[index], cls, hot_spot, 4);
          end
        end
      end
      e.cycles(1);
    end
    if (window % batch == 0 && batches.size() < window / batch) begin
      batches.push_back(real'(flits_of(quiet) - batch_flits) / (batch * quiet.size()));
      $display("[%0d] batch %0d: %.5f flits per tile per cycle", ynk_tb_cycle, batches.size(),
               batches[$]);
    end
    rate = real'(flits_of(quiet) - start_flits) / (window * quiet.size());
    hot_rate = real'(flits_of(spot) - start_hot) / window;
    $display("[%0d] partition 0 throughput %.5f flits per tile per cycle", ynk_tb_cycle, rate);
    $display("[%0d] partition 0 streams without a message offered in %0d of %0d stream cycles",
             ynk_tb_cycle, quiet_idle, quiet_offers);
    if (quiet_idle != 0)
      e.sb.error($sformatf("a C_REQ stream of tile %0d in partition 0 ran empty in the window",
                           quiet_idle_tile));
    batch_error(batches, batch);
    if (load_hot) begin
      $display("[%0d] hot spot takes %.3f C_REQ flits per cycle, hot streams wait on TREADY %.1f%%",
               ynk_tb_cycle, hot_rate, offers ? 100.0 * stalls / offers : 0.0);
      $display("[%0d] partition 1 streams without a message offered in %0d of %0d stream cycles",
               ynk_tb_cycle, idle, offers);
      if (idle != 0)
        e.sb.error($sformatf("a hot stream of tile %0d ran empty in the window", idle_tile));
    end
    e.drain(80000);
  endtask

  // Relative standard error of a window figure from its batches, with the lag-1 correlation of
  // the batches standing in for the correlation time of the closed loop
  function real window_error(real batches[$], output real deviation, output real correlation);
    real mean = 0.0;
    real variance = 0.0;
    real covariance = 0.0;
    int count = batches.size();
    deviation = 0.0;
    correlation = 0.0;
    if (count < 4) return 1.0;
    foreach (batches[index]) mean += batches[index] / count;
    if (mean <= 0.0) return 1.0;
    foreach (batches[index]) begin
      variance += (batches[index] - mean) * (batches[index] - mean) / (count - 1);
      if (index > 0) covariance += (batches[index] - mean) * (batches[index-1] - mean) / (count - 1);
    end
    correlation = variance > 0.0 ? covariance / variance : 0.0;
    if (correlation < 0.0) correlation = 0.0;
    if (correlation > 0.95) correlation = 0.95;
    deviation = $sqrt(variance) / mean;
    return $sqrt(variance / count * (1.0 + correlation) / (1.0 - correlation)) / mean;
  endfunction

  function void batch_error(real batches[$], int batch);
    real deviation;
    real correlation;
    real error = window_error(batches, deviation, correlation);
    if (batches.size() < 4) return;
    $display("[%0d] %0d batches of %0d cycles: deviation %.2f%% per batch, lag-1 correlation %.2f, standard error of the window figure %.2f%%",
             ynk_tb_cycle, batches.size(), batch, 100.0 * deviation, correlation, 100.0 * error);
  endfunction

  // Standard error of the change from the batches of the idle and hot phases of one seed
  function real change_error(real idle[$], real loaded[$], real rate);
    real mean = 0.0;
    real variance = 0.0;
    int count = idle.size() < loaded.size() ? idle.size() : loaded.size();
    if (count < 4 || rate <= 0.0) return 0.0;
    for (int index = 0; index < count; index++) mean += (loaded[index] - idle[index]) / count;
    for (int index = 0; index < count; index++)
      variance += (loaded[index] - idle[index] - mean) * (loaded[index] - idle[index] - mean) /
          (count - 1);
    return $sqrt(variance / count) / rate;
  endfunction

  // Start a phase from reset with the case loaded again, so that the phases compared begin in
  // one state and no arbiter keeps the state that the last phase left.
  task restart(bit commit = 1, bit changed_only = 0);
    e.reset_all(10);
    e.model.reset_regs();
    e.wait_init();
    e.load_case(case_path, commit, changed_only);
    e.knobs(0, 0, 0, 0);
  endtask

  function void raise_limit(longint cycles);
    if (ynk_tb_cycle + cycles > ynk_tb_limit) ynk_tb_limit = ynk_tb_cycle + cycles;
  endfunction

  // Bursts that ended with an error response since the counts were taken
  function int error_bursts(int counts[64]);
    int count = 0;
    for (int tile = 0; tile < e.tiles; tile++) count += e.master[tile].error_responses - counts[tile];
    return count;
  endfunction

  // Partition 0 at saturation, its neighbour idle and then hot. Both phases start from rst_n
  // with the case loaded again and draw the same stimulus from the run's seed, so the change
  // is the interference alone. Other seeds run as separate invocations.
  task isolation();
    int quiet[$];
    int hot[$];
    int hot_spot = (e.mesh_y > 4) ? tile_at(e.mesh_x - 1, 5) : tile_at(e.mesh_x - 1, e.mesh_y - 1);
    int window = 20000;
    string traffic = "both";
    bit first = 1;
    real alone;
    real loaded;
    real idle_batches[$];
    real hot_batches[$];
    real change;
    real change_se;
    int errors_before[64];
    int error_count;
    string what;
    string sign;
    string summary[$];
    if (!need_case()) return;
    void'($value$plusargs("iso_window=%d", window));
    void'($value$plusargs("iso_traffic=%s", traffic));
    if (!(traffic inside {"both", "coherence", "memory"})) begin
      e.sb.error($sformatf("+iso_traffic=%s, expected both, coherence or memory", traffic));
      return;
    end

    restart(1, 1);
    tiles_of(0, 64, quiet);
    tiles_of(1, 64, hot);
    if (quiet.size() < 2 || hot.size() < 2 || !(hot_spot inside {hot})) begin
      e.sb.error("the case does not give two partitions with the hot spot in partition 1");
      return;
    end
    $display("[%0d] %0d tiles in partition 0, %0d tiles of partition 1 sending to tile %0d, seed %0d",
             ynk_tb_cycle, quiet.size(), hot.size() - 1, hot_spot, run_seed());
    for (int memory = 0; memory < 2; memory++) begin
      if (traffic == (memory ? "coherence" : "memory")) continue;
      what = memory ? "coherence and memory" : "coherence only";
      for (int tile = 0; tile < e.tiles; tile++) errors_before[tile] = e.master[tile].error_responses;

      // Run the idle and the hot phase of the seed, each raising the cycle limit by its window
      // and 30,000 cycles of reload, warm-up and drain
      if (!first) restart(1, 1);
      first = 0;
      raise_limit(window + 30000);
      saturate(quiet, hot, hot_spot, memory, 0, window, alone, idle_batches);
      restart(1, 1);
      raise_limit(window + 30000);
      saturate(quiet, hot, hot_spot, memory, 1, window, loaded, hot_batches);

      // Compare the two phases of the seed
      change = (loaded - alone) / alone;
      change_se = change_error(idle_batches, hot_batches, alone);
      sign = change < 0.0 ? "" : "+";
      error_count = error_bursts(errors_before);
      $display("[%0d] %s: alone %.5f, neighbour hot %.5f, change %s%.2f%%, limit 3%%",
               ynk_tb_cycle, what, alone, loaded, sign, 100.0 * change);
      $display("[%0d] %s: standard error of the change %.2f%% from the batches of both phases, %0d bursts with an error response",
               ynk_tb_cycle, what, 100.0 * change_se, error_count);
      summary.push_back($sformatf(
                        "seed %0d, %s, %0d-cycle windows: alone %.5f, hot %.5f flits per tile per cycle, change %s%.2f%% (standard error %.2f%%)",
                        run_seed(), what, window, alone, loaded, sign, 100.0 * change,
                        100.0 * change_se));
      if (change > 0.03 || change < -0.03)
        e.sb.error($sformatf("partition 0 throughput changed by %.2f%% with its neighbour hot",
                             100.0 * change));
      if (error_count != 0)
        e.sb.error($sformatf("%0d bursts ended with an error response in a fault-free run",
                             error_count));
    end

    // Repeat the figures of both loads together
    foreach (summary[index]) $display("[%0d] isolation, %s", ynk_tb_cycle, summary[index]);
  endtask

  // Coherence rate of the reconfiguration load. Line requests make a sixteenth of its flits, and
  // the whole is capped by the busiest channel of the new configuration's routes, because the
  // partitions of the case cannot carry 0.3 flits per member everywhere.
  function real reconf_rate(string what);
    return capped_rate(what, target_rate() * 16.0 / 15.0) * 15.0 / 16.0;
  endfunction

  // Uniform load over the partners that both configurations allow, a line request from every
  // tile each 100 cycles at 0.3 (more seldom at a lower rate) and a few snoops. The snoops of
  // every mesh size fall near the command, so that some are in flight or held by the stops.
  task feed_uniform(real rate);
    int snoop_period = (e.tiles > 16) ? 2000 : (e.tiles > 4) ? 500 : 100;
    int line_period = int'(30.0 / rate);
    real credit[64];
    int line_index[64];
    int cycle = 0;
    while (feeding) begin
      for (int tile = 0; tile < e.tiles; tile++) begin
        bit [63:0] members = next_members(tile) & e.model.members_of(tile);
        if (!members[tile]) continue;
        credit[tile] += rate;
        while (credit[tile] > 0.0) begin
          int partner = draw(e.tiles);
          axis_msg msg;
          for (int step = 0; step < e.tiles && (!members[partner] || partner == tile); step++)
            partner = (partner + 1) % e.tiles;
          if (partner == tile) break;
          msg = random_message(tile, partner);
          credit[tile] -= msg.flits();
          e.send(msg);
        end
        if ((cycle + 3 * tile) % line_period == 0 && e.master[tile].live.size() < 16)
          e.submit(line_burst(tile, next_region(tile), line_index[tile]++));
        if ((cycle + 7 * tile) % snoop_period == 0)
          e.send(e.message(tile, `YNK_CLS_C_SNP, 0, 1 + draw(2)));
      end
      e.cycles(1);
      cycle++;
    end
  endtask

  // The isolation load across a repartition into the case's two partitions
  task feed_hot(int quiet[$], int hot[$], int hot_spot);
    while (feeding) begin
      foreach (quiet[index]) begin
        int tile = quiet[index];
        int dst = quiet[draw(quiet.size())];
        if (dst == tile) dst = quiet[(index+1)%quiet.size()];
        top_up(tile, `YNK_CLS_C_REQ, dst, 4);
      end
      foreach (hot[index]) begin
        if (hot[index] == hot_spot) continue;
        top_up(hot[index], `YNK_CLS_C_REQ, hot_spot, 4);
        top_up(hot[index], `YNK_CLS_C_RSP, hot_spot, 4);
      end
      e.cycles(1);
    end
  endtask

  // Command a repartition under the running load and check its commit time
  task reconf_under_load(string load);
    bit aborted;
    int spent;
    longint waited;
    int moved[$];
    next_tiles_of(1, moved);
    reconf_run(aborted, spent, waited);
    if (aborted) begin
      e.sb.error($sformatf("reconfiguration under %s aborted", load));
      check_abort_logged();
    end else if (spent > 2000 || spent == 0)
      e.sb.error($sformatf(
                 "reconfiguration under %s committed %0d cycles after the command by RECONF_CYCLES, limit 2000",
                 load,
                 spent
                 ));
    $display("[%0d] under %s the reconfiguration took %0d cycles by RECONF_CYCLES, limit 2000",
             ynk_tb_cycle, load, spent);
    e.reg_check(e.node_reg(moved[0], `YNK_R_PART + (1 << `YNK_REG_ACTIVE_BIT)));

    // Traffic goes on in the new partitions, then everything must arrive once
    e.cycles(400);
    feeding = 0;
    $display("[%0d] 400 cycles of traffic in the new partitions sent, draining", ynk_tb_cycle);
    e.drain(80000);
    $display("[%0d] drained", ynk_tb_cycle);
    e.sb.use_other = 0;
  endtask

  // Accept snoops around a commit with either membership
  function void allow_either();
    for (int tile = 0; tile < e.tiles; tile++) e.sb.other_members[tile] = next_members(tile);
    e.sb.use_other = 1;
  endfunction

  // Tiles that the case moves, tiles that stay, and the hot spot among the moved ones
  function bit moving_tiles(output int moved[$], output int stay[$], output int hot_spot);
    next_tiles_of(1, moved);
    next_tiles_of(0, stay);
    hot_spot = (e.mesh_y > 4) ? tile_at(e.mesh_x - 1, 5) : moved[moved.size()-1];
    if (moved.size() < 2 || stay.size() < 2) e.sb.error("the case has too small a partition 0 or 1");
    return moved.size() >= 2 && stay.size() >= 2;
  endfunction

  // A repartition that moves tiles between partitions, first under uniform load with memory
  // traffic from every tile, then under the isolation test's hot spot
  task reconf_load();
    int moved[$];
    int stay[$];
    int hot_spot;
    real rate;
    if (!need_case()) return;
    e.load_case(case_path, 0);
    if (!moving_tiles(moved, stay, hot_spot)) return;

    // Uniform load
    rate = reconf_rate("reconf_load");
    reseed();
    allow_either();
    e.knobs(0, 0, 0, 4);
    feeding = 1;
    fork
      feed_uniform(rate);
    join_none
    $display("[%0d] uniform load with memory traffic for %0d cycles before the command",
             ynk_tb_cycle, 1000);
    e.cycles(1000);
    reconf_under_load("uniform load with memory traffic");

    // Hot spot in the moving tiles, every other tile saturated
    restart(0);
    reseed(1);
    allow_either();
    feeding = 1;
    fork
      feed_hot(stay, moved, hot_spot);
    join_none
    $display("[%0d] hot spot at tile %0d for %0d cycles before the command", ynk_tb_cycle, hot_spot,
             1000);
    e.cycles(1000);
    reconf_under_load("hot-spot saturation");
  endtask

  // A sequence aborted by its drain timeout under uniform load, then one that commits
  task reconf_abort();
    int moved[$];
    int stay[$];
    int hot_spot;
    bit [31:0] timeout_reset;
    bit slverr;
    bit aborted;
    int spent;
    longint waited;
    real rate;
    if (!need_case()) return;
    e.load_case(case_path, 0);
    if (!moving_tiles(moved, stay, hot_spot)) return;
    rate = reconf_rate("reconf_abort");
    reseed();
    allow_either();
    e.knobs(0, 0, 0, 4);
    feeding = 1;
    fork
      feed_uniform(rate);
    join_none
    e.cycles(1000);

    // No step can finish inside 12 cycles
    e.reg_read(`YNK_G_DRAIN_TIMEOUT, timeout_reset, slverr);
    e.reg_write(`YNK_G_DRAIN_TIMEOUT, 12);
    reconf_run(aborted, spent, waited);
    if (!aborted) e.sb.error("reconfiguration with a 12-cycle drain timeout did not abort");
    else check_abort_logged(1);
    e.reg_check(e.node_reg(moved[0], `YNK_R_PART + (1 << `YNK_REG_ACTIVE_BIT)));
    e.cycles(400);

    // Restore the reset value and commit
    e.reg_write(`YNK_G_DRAIN_TIMEOUT, timeout_reset);
    reconf_under_load("uniform load after an abort");
  endtask

  // A tile that stops taking C_REQ blocks the sequence until its drain exclude bit is set
  task reconf_exclude();
    int victim = (e.tiles > 4) ? tile_at(5, 2) : tile_at(1, 1);
    int list[$];
    bit aborted;
    int spent;
    longint waited;
    bit found;
    pick_tiles(list, 8);
    list = list.find(item) with (item != victim);
    e.knobs(0, 0, 0, 4);

    // Requests pile up in front of the stalled tile
    e.stream_rx[victim][`YNK_CLS_C_REQ].stall = 1;
    e.sb.lossy[victim] = 1;
    foreach (list[index]) begin
      for (int count = 0; count < 6; count++) e.send(e.message(list[index], `YNK_CLS_C_REQ, victim, 2));
    end
    background(list, 6, 0);
    e.cycles(300);

    // Change a shadow register of every node, so a commit shows in the active copies
    for (int node = 0; node < e.tiles; node++) begin
      e.reg_write(e.node_reg(node, `YNK_R_TIMEOUTS), 32'h0120_0400);
    end
    reconf_run(aborted, spent, waited);
    if (!aborted) e.sb.error($sformatf("reconfiguration committed past stalled tile %0d", victim));
    else check_abort_logged(1);
    e.reg_check(e.node_reg(victim, `YNK_R_TIMEOUTS + (1 << `YNK_REG_ACTIVE_BIT)));

    // Exclude the tile, and the sequence must then commit
    e.reg_write(e.node_reg(victim, `YNK_R_NODE_CTRL), 1);
    reconf_run(aborted, spent, waited);
    if (aborted) begin
      e.sb.error("reconfiguration aborted with the stalled tile excluded");
      check_abort_logged();
    end
    e.reg_check(e.node_reg(victim, `YNK_R_TIMEOUTS + (1 << `YNK_REG_ACTIVE_BIT)));
    e.reg_check(e.node_reg(list[0], `YNK_R_TIMEOUTS + (1 << `YNK_REG_ACTIVE_BIT)));
    e.find_event(`YNK_EVT_SINK, found);
    if (!found && !sink_logged) e.sb.error("the excluded tile's L port logged no SINK event");

    // Back in service, the tile gets new requests again
    e.reg_write(e.node_reg(victim, `YNK_R_NODE_CTRL), 0);
    e.stream_rx[victim][`YNK_CLS_C_REQ].stall = 0;
    e.drain(40000);
    e.sb.lossy[victim] = 0;
    foreach (list[index]) e.send(e.message(list[index], `YNK_CLS_C_REQ, victim, 2));
    e.drain(20000);
  endtask

  // Drain exclude of a target NI with a read response waiting at its controller
  task xni_exclude();
    int tile = e.tiles - 1;
    int ctrl = 0;
    int node = `YNK_NODE_XNI_BASE + ctrl;
    longint unsigned held_line = line_at(tile, ctrl, 660);
    axi_burst held = full_line(tile, 0, held_line, 1);
    axi_burst sunk = full_line(tile, 0, line_at(tile, ctrl, 661), 2);
    axi_burst after = full_line(tile, 0, line_at(tile, ctrl, 662), 3);
    int seen;
    bit found;

    // Shorten the entry timeout to 4,096 cycles, so that the sunk read ends in the test
    for (int other = 0; other < e.tiles; other++) begin
      e.reg_write(e.node_reg(other, `YNK_R_TIMEOUTS), 32'h0100_0100);
    end
    e.reconfigure();

    // Hold a read at the controller
    e.memory[ctrl].hold_line[held_line>>6] = 1;
    seen = e.memory[ctrl].addr_log.size();
    e.submit(held);
    wait_controller(ctrl, seen + 1);

    // Exclude the target NI, then let the controller answer
    e.reg_write(e.node_reg(node, `YNK_X_NODE_CTRL), 1);
    $display("[%0d] target NI %0d excluded with a read at its controller", ynk_tb_cycle, ctrl);
    e.memory[ctrl].hold_line.delete(held_line >> 6);

    // Send a read that the M port must sink
    sunk.may_fail = 1;
    seen = e.memory[ctrl].addr_log.size();
    e.submit(sunk);
    e.cycles(300);
    if (held.done) e.sb.error("held read answered while its target NI was excluded");
    if (e.memory[ctrl].addr_log.size() != seen)
      e.sb.error("a request reached the controller of the excluded target NI");

    // Clear the bit, and the held answer must leave
    e.reg_write(e.node_reg(node, `YNK_X_NODE_CTRL), 0);
    $display("[%0d] target NI %0d back in service", ynk_tb_cycle, ctrl);
    e.submit(after);
    e.drain(20000);
    if (!held.done || held.rresp[0] != `YNK_RESP_OKAY)
      e.sb.error($sformatf("held read done %0d with response %0d, OKAY expected after the exclusion",
                           held.done, held.rresp.size() ? held.rresp[0] : 0));
    if (!sunk.done || sunk.rresp[0] != `YNK_RESP_SLVERR)
      e.sb.error("sunk read did not end with SLVERR at its entry timeout");
    e.find_event(`YNK_EVT_SINK, found);
    if (!found) e.sb.error("the excluded target NI's M port logged no SINK event");
  endtask

  // A write and a read held after RETRY, then their tile moves to a window without them
  task retry_repartition();
    int ctrl = 0;
    int holder = 0;
    int mover = (e.mesh_y > 4) ? tile_at(5, 5) : tile_at(1, 1);
    longint unsigned held_line = line_at(holder, ctrl, 700);
    longint unsigned moved_line = line_at(holder, ctrl, 701);
    axi_burst first;
    axi_burst write;
    axi_burst read;
    int seen;
    int moved[$];
    if (!need_case()) return;

    // One entry of controller 0 for partition 0, and a short grant timeout
    e.reg_write(e.node_reg(`YNK_NODE_XNI_BASE + ctrl, `YNK_X_QUOTA0), 32'h0000_0001);
    e.reg_write(e.node_reg(`YNK_NODE_XNI_BASE + ctrl, `YNK_X_GRANT_TIMEOUT), 64);
    e.reconfigure();
    e.knobs(0, 0, 0, 0);

    // The holder's write takes the entry and its response is held at the controller
    e.memory[ctrl].hold_line[held_line>>6] = 1;
    seen  = e.memory[ctrl].addr_log.size();
    first = full_line(holder, 1, held_line, 1);
    e.submit(first);
    wait_controller(ctrl, seen + 1);

    // The mover's requests are refused and held in its NI
    write = full_line(mover, 1, moved_line, 2);
    read  = full_line(mover, 0, moved_line + (64 << e.model.ctrl_bits), 3);
    e.sb.poison(write);
    e.sb.poison(read);
    e.submit(write);
    e.submit(read);
    e.cycles(300);
    if (write.done || read.done || e.memory[ctrl].addr_log.size() != seen + 1)
      e.sb.error("the mover's requests were not held after RETRY");

    // Move the tile to partition 1, whose window leaves the lines out
    e.load_case(case_path, 0);
    next_tiles_of(1, moved);
    if (!(mover inside {moved})) e.sb.error($sformatf("tile %0d is not in partition 1 of the case", mover));
    e.reconfigure();
    $display("[%0d] tile %0d now in partition %0d, window %0h to %0h", ynk_tb_cycle, mover,
             e.model.part_of(mover), e.model.win_base(mover), e.model.win_limit(mover));

    // The freed entry is granted, and each resend must end in DECERR unsent
    e.memory[ctrl].hold_line.delete(held_line >> 6);
    e.drain(20000);
    if (!write.done || !read.done) e.sb.error("held requests never completed after the move");
    else begin
      $display("[%0d] held write answered %0d, held read %0d, DECERR is %0d", ynk_tb_cycle,
               write.bresp, read.rresp[0], `YNK_RESP_DECERR);
    end
  endtask

  // Snoops from two tiles at once in opposite directions, many times, with back-pressure
  task bcast_pairs(int pairs[$]);
    e.knobs(30, 50, 0, 0);
    for (int round = 0; round < 24; round++) begin
      foreach (pairs[index]) begin
        bit header_only = (round % 5 == 4);
        e.send(e.message(pairs[index], `YNK_CLS_C_SNP, 0, header_only ? 1 : 2, header_only));
      end
    end
    e.drain(60000);
  endtask

  task bcast_opposing();
    int pairs[$];
    pairs.push_back(tile_at(e.mesh_x / 2 - 1, 0));
    pairs.push_back(tile_at(e.mesh_x / 2, 0));
    if (e.mesh_y > 2) begin
      pairs.push_back(tile_at(e.mesh_x - 2, e.mesh_y / 2 - 1));
      pairs.push_back(tile_at(e.mesh_x - 2, e.mesh_y / 2));
    end
    bcast_pairs(pairs);
  endtask

  task bcast_cross();
    int pairs[$];
    pairs.push_back(tile_at(0, 0));
    pairs.push_back(tile_at(e.mesh_x - 1, 0));
    bcast_pairs(pairs);
  endtask

  // Uniform random load with bit errors on every link
  task uniform_noise();
    int warmup;
    int window;
    load_result_t result;
    bit [31:0] status;
    bit slverr;
    real rate = target_rate();
    load_windows(warmup, window);
    e.knobs(0, 0, 0, 0);
    offer_load(warmup, window, 0, rate, result);
    check_load("uniform with link noise", window, rate, result);
    e.drain(80000);

    // Noise must have reached the links, and no link may have failed
`ifdef YNK_TB_NOISE
    $display("[%0d] %0d of %0d flits and %0d of %0d sideband words damaged", ynk_tb_cycle,
             ynk_channel_stats_pkg::flit_flips, ynk_channel_stats_pkg::flit_words,
             ynk_channel_stats_pkg::sb_flips, ynk_channel_stats_pkg::sb_words);
    $display("[%0d] %0d replays resent %0d flits", ynk_tb_cycle, ynk_channel_stats_pkg::replays,
             ynk_channel_stats_pkg::replayed_flits);
    if (ynk_channel_stats_pkg::flit_flips == 0 || ynk_channel_stats_pkg::sb_flips == 0)
      e.sb.error("no bit errors were injected, set +ynk_flit_err and +ynk_sb_err");
    if (ynk_channel_stats_pkg::flit_flips >= 4 && ynk_channel_stats_pkg::replays == 0)
      e.sb.error("flits were damaged but nothing was replayed");
`else
    e.sb.error("this test needs the noisy channel build (run.sh with NOISE=1)");
`endif
    for (int node = 0; node < e.tiles; node++) begin
      e.reg_read(e.node_reg(node, `YNK_R_STATUS), status, slverr);
      if (status[3:0] != 0)
        e.sb.error($sformatf("node %0d reports failed links %04b", node, status[3:0]));
    end
  endtask

  // Wait limit of a controller that refuses every first send. Each entry is busy for a GRANT
  // round trip, the mean latency and two beats per request, so by Little's law the open
  // requests wait one pass of open x busy / entries on average. The limit is five passes, one
  // and another for each of the four grants that a tile can lose to the miss levels. A crossing
  // takes 3 cycles per hop and 8 in the NIs, as in the 50-cycle latency target at 14 hops.
  function int late_limit(int ctrl, int open, int entries, int latency_min, int latency_max);
    real trip_mean = 0.0;
    real trip_max = 0.0;
    real cycle;
    real pass;
    for (int tile = 0; tile < e.tiles; tile++) begin
      real trip = 2.0 * (3.0 * e.model.hops(tile, ctrl) + 8.0);
      trip_mean += trip / e.tiles;
      if (trip > trip_max) trip_max = trip;
    end
    cycle = trip_mean + (latency_min + latency_max) / 2.0 + 2.0;
    pass = open * cycle / entries + trip_max;
    $display("[%0d] %0d requests open, %0d entries each busy %.1f cycles a request (round trip %.1f, farthest %.0f), so a pass over them takes %.0f cycles",
             ynk_tb_cycle, open, entries, cycle, trip_mean, trip_max, pass);
    $display("[%0d] wait limit %0d cycles, five passes", ynk_tb_cycle, int'(5.0 * pass));
    return int'(5.0 * pass);
  endfunction

  // A tile reset between two writes of one line with different IDs. The first write's response
  // is held at the controller, so the second must wait at the target NI behind it.
  task same_line_reset();
    int tile = 0;
    int ctrl = e.ctrls - 1;
    longint unsigned line = line_at(tile, ctrl, 800);
    axi_burst first = full_line(tile, 1, line, 1);
    axi_burst second = full_line(tile, 1, line, 2);
    axi_burst check = full_line(tile, 0, line, 3);
    int seen;
    int waited = 0;
    bit wrong;
    longint released_at;
    e.knobs(0, 0, 0, 0);

    // The first write reaches the controller and its response is held
    e.memory[ctrl].hold_line[line>>6] = 1;
    seen = e.memory[ctrl].addr_log.size();
    e.submit(first);
    wait_controller(ctrl, seen + 1);

    // Reset the tile, and offer the second write in the first cycle after the reset
    @(negedge e.ctl.clk);
    e.ctl.tile_rst_n[tile] = 1'b0;
    cut_tile(tile);
    e.cycles(8);
    e.submit(second);
    @(negedge e.ctl.clk);
    e.ctl.tile_rst_n[tile] = 1'b1;
    released_at = ynk_tb_cycle + 1;
    e.sb.lossy[tile] = 0;

    // The second write must not reach the controller while the first is outstanding
    while (waited < 400 && e.memory[ctrl].addr_log.size() == seen + 1) begin
      e.cycles(1);
      waited++;
    end
    if (e.memory[ctrl].addr_log.size() != seen + 1)
      e.sb.error($sformatf(
                 "the second write of line %0h reached controller %0d while the first was held there",
                 line,
                 ctrl
                 ));
    if (second.addr_cycle == 0) e.sb.error("the second write was not accepted after the reset");
    else
      $display("[%0d] second write accepted %0d cycles after the reset ended and held at the target NI",
               ynk_tb_cycle, second.addr_cycle - released_at);

    // The controller answers the first write late, then takes the second
    e.memory[ctrl].hold_line.delete(line >> 6);
    e.drain(5000);
    if (!second.done || second.bresp != `YNK_RESP_OKAY)
      e.sb.error("the second write did not complete with OKAY");

    // The line ends with the second write's data
    for (int beat = 0; beat < 2; beat++) begin
      for (int lane = 0; lane < DataBytes; lane++) begin
        byte_t value = e.memory[ctrl].read_byte(line + 32 * beat + lane);
        if (value != second.wdata[beat][8*lane+:8]) wrong = 1;
      end
    end
    if (wrong) e.sb.error($sformatf("line %0h at controller %0d does not hold the second write", line, ctrl));
    e.submit(check);
    e.drain(5000);
    if (!same_line_data(check, second.wdata))
      e.sb.error($sformatf("line %0h read back without the second write's data", line));
  endtask

  // Every tile keeps 4 line requests open at one controller that admits 4, with a grant
  // timeout of 16 cycles, shorter than any GRANT round trip, and a controller latency of 20 to
  // 40 cycles, so the target NI refuses most first sends and its first grants expire before
  // their resends arrive. Every request must end with OKAY, no entry timeout may be logged, and
  // no request may wait longer than the limit that late_limit gives for this load.
  task grant_late();
    int ctrl = e.ctrls / 2;
    int node = `YNK_NODE_XNI_BASE + ctrl;
    int window = 20000;
    int live_limit = 4;
    int wait_limit;
    int line_index[64];
    int done_before = e.sb.bursts_checked;
    longint start = ynk_tb_cycle;
    longint longest = 0;
    int slowest = 0;
    void'($value$plusargs("late_window=%d", window));
    reseed(13);

    // Set the quota and the grant timeout of the controller
    e.reg_write(e.node_reg(node, `YNK_X_QUOTA0), 32'h0000_0004);
    e.reconfigure();
    e.reg_write(e.node_reg(node, `YNK_X_GRANT_TIMEOUT), 32'd16);
    e.knobs(0, 0, 20, 40);
    start_log_reader();
    $display("[%0d] every tile keeps %0d line requests open at controller %0d, quota 4, grant timeout 16, for %0d cycles",
             ynk_tb_cycle, live_limit, ctrl, window);
    wait_limit = late_limit(ctrl, e.tiles * live_limit, 4, 20, 40);

    // Keep every tile at its limit
    for (int cycle = 0; cycle < window; cycle++) begin
      for (int tile = 0; tile < e.tiles; tile++) begin
        if (e.master[tile].pending.size() < 2 && e.master[tile].live.size() < live_limit) begin
          e.submit(e.burst(tile, draw(2), line_at(tile, ctrl, line_index[tile] % 512), 1, 5,
                           `YNK_BURST_INCR, draw(4)));
          line_index[tile]++;
        end
      end
      if (cycle % 4096 == 4095)
        $display("[%0d] %0d of %0d cycles offered, %0d bursts checked", ynk_tb_cycle, cycle + 1,
                 window, e.sb.bursts_checked - done_before);
      e.cycles(1);
    end
    e.drain(80000);
    $display("[%0d] %0d bursts checked in %0d cycles", ynk_tb_cycle, e.sb.bursts_checked - done_before,
             ynk_tb_cycle - start);

    // Check the longest wait and the log, then restore the controller
    for (int tile = 0; tile < e.tiles; tile++) begin
      if (e.master[tile].wait_longest > longest) begin
        longest = e.master[tile].wait_longest;
        slowest = tile;
      end
    end
    report_waits();
    if (longest > wait_limit)
      e.sb.error($sformatf("a request of tile %0d waited %0d cycles, limit %0d", slowest, longest,
                           wait_limit));
    check_clean_log();
    e.reg_write(e.node_reg(node, `YNK_X_GRANT_TIMEOUT), 32'd256);
    e.reg_write(e.node_reg(node, `YNK_X_QUOTA0), 32'h0000_0040);
    e.reconfigure();
  endtask
