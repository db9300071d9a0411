// Link layer unit testbench
`include "ynk_defs.vh"

module tb_link;

  localparam int FLIT_WIDTH = 256;
  localparam int RETRY_DEPTH = 8;
  localparam int VC_DEPTH = 5;
  localparam int RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam int LF_W = `YNK_LF_W(FLIT_WIDTH);
  localparam int SB_W = `YNK_SB_W;
  localparam int NUM_VC = `YNK_NUM_VC;
  localparam int CW = `YNK_SB_CREDIT_CW;
  localparam int MSG_W = LF_W - 16;

  typedef logic [RF_W-1:0] rf_t;

  // Clock and reset
  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Configuration and router-side inputs
  logic [`YNK_LC_W-1:0] cfg_link;
  logic tx_fail_in = 1'b0;
  logic rx_fail_in = 1'b0;
  logic hbeat = 1'b0;
  logic hbeat_stuck = 1'b0;
  logic st_valid = 1'b0;
  rf_t st_flit = '0;
  logic credit_valid = 1'b0;
  logic [`YNK_CLS_WIDTH-1:0] credit_vc = '0;

  // DUT outputs
  wire [`YNK_SEQ_W-1:0] tx_free;
  wire [LF_W-1:0] link_tx;
  wire [NUM_VC*CW-1:0] credit_ret;
  wire [NUM_VC-1:0] tx_idle;
  wire tx_failed;
  wire nbr_dead;
  wire lt_valid;
  rf_t lt_flit;
  rf_t sa_flit;
  wire sa_accept;
  wire [SB_W-1:0] sb_rx;
  wire [NUM_VC-1:0] rx_idle;
  wire rx_failed;

  // Channels with directed damage after the noise
  wire [LF_W-1:0] link_channel;
  wire [SB_W-1:0] sb_channel;
  logic [LF_W-1:0] link_flip;
  logic [SB_W-1:0] sb_flip;
  logic cut_link = 1'b0;
  logic cut_sb = 1'b0;
  wire [LF_W-1:0] link_rx = cut_link ? '0 : (link_channel ^ link_flip);
  wire [SB_W-1:0] sb_tx = cut_sb ? '0 : (sb_channel ^ sb_flip);

  ynk_link_tx #(
      .FLIT_WIDTH (FLIT_WIDTH),
      .RETRY_DEPTH(RETRY_DEPTH)
  ) u_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_present(1'b1),
      .cfg_link    (cfg_link),
      .fail_in     (tx_fail_in),
      .s_valid     (st_valid),
      .s_flit      (st_flit),
      .tx_free     (tx_free),
      .m_link      (link_tx),
      .s_sb        (sb_tx),
      .credit_ret  (credit_ret),
      .idle        (tx_idle),
      .link_failed (tx_failed),
      .nbr_dead    (nbr_dead)
  );

  ynk_channel #(
      .WIDTH(LF_W)
  ) u_link_channel (
      .clk   (clk),
      .s_data(link_tx),
      .m_data(link_channel)
  );

  ynk_link_rx #(
      .FLIT_WIDTH(FLIT_WIDTH)
  ) u_rx (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_present(1'b1),
      .cfg_link    (cfg_link),
      .fail_in     (rx_fail_in),
      .hbeat       (hbeat),
      .s_link      (link_rx),
      .m_sb        (sb_rx),
      .lt_valid    (lt_valid),
      .lt_flit     (lt_flit),
      .sa_flit     (sa_flit),
      .sa_accept   (sa_accept),
      .credit_valid(credit_valid),
      .credit_vc   (credit_vc),
      .idle        (rx_idle),
      .link_failed (rx_failed)
  );

  ynk_channel #(
      .WIDTH(SB_W)
  ) u_sb_channel (
      .clk   (clk),
      .s_data(sb_rx),
      .m_data(sb_channel)
  );

  // Reference CRCs, bit-serial
  function automatic logic [15:0] crc16_serial(logic [LF_W-1:0] flit);
    logic [15:0] crc = `YNK_CRC16_INIT;
    for (int i = LF_W - 1; i >= 0; i--) begin
      if (i <= 21 && i >= 6) continue;
      crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ flit[i]) ? `YNK_CRC16_POLY : 16'h0);
    end
    return crc;
  endfunction

  function automatic logic [7:0] crc8_serial(logic [SB_W-1:0] word);
    logic [7:0] crc = `YNK_CRC8_INIT;
    for (int i = 25; i >= 0; i--) begin
      crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ word[i]) ? `YNK_CRC8_POLY : 8'h0);
    end
    return crc;
  endfunction

  // Scoreboard state
  int errors = 0;
  int credit[NUM_VC];
  int credits_granted[NUM_VC];
  int credits_returned[NUM_VC];
  int to_send = 0;
  int send_rate = 100;
  int drain_rate = 100;
  int fixed_class = -1;
  longint unsigned flit_id = 0;
  longint unsigned delivered = 0;
  rf_t expected_q[$];
  rf_t vc_fifo[NUM_VC][$];
  bit check_delivery = 1'b1;

  task automatic error(string text);
    errors++;
    if (errors < 20) $display("  ERROR at cycle %0d: %s", cycle, text);
  endtask

  // Toggle the router heartbeat every half period
  always @(posedge clk) begin
    if ((cycle % (`YNK_HB_PERIOD / 2)) == 0 && !hbeat_stuck) hbeat <= ~hbeat;
  end

  // Upstream router, grant one cycle ahead of ST
  always @(posedge clk) begin
    if (!rst_n) begin
      st_valid <= 1'b0;
      for (int v = 0; v < NUM_VC; v++) credit[v] = VC_DEPTH;
    end else begin
      for (int v = 0; v < NUM_VC; v++) begin
        credit[v] += int'(credit_ret[CW*v+:CW]);
        credits_returned[v] += int'(credit_ret[CW*v+:CW]);
        if (credit[v] > VC_DEPTH) error($sformatf("credit of VC %0d above buffer space", v));
      end
      st_valid <= 1'b0;
      if (to_send > 0 && ($urandom % 100) < send_rate) begin
        int v;
        v = (fixed_class >= 0) ? fixed_class : int'($urandom % NUM_VC);
        if (credit[v] > 0 && int'(tx_free) > int'(st_valid)) begin
          rf_t flit;
          flit = '0;
          flit[`YNK_RF_CLS] = v[2:0];
          flit[`YNK_RF_HEAD] = 1'b1;
          flit[`YNK_RF_TAIL] = 1'b1;
          flit[`YNK_RF_CTRL_W+:64] = flit_id;
          flit[`YNK_RF_CTRL_W+64+:32] = $urandom;
          flit[`YNK_RF_CTRL_W+96+:32] = $urandom;
          flit[`YNK_RF_CTRL_W+224+:32] = $urandom;
          flit_id++;
          credit[v]--;
          to_send--;
          st_valid <= 1'b1;
          st_flit  <= flit;
          expected_q.push_back(flit);
        end
      end
    end
  end

  // Downstream router, one grant per cycle
  always @(posedge clk) begin
    credit_valid <= 1'b0;
    if (!rst_n) begin
      for (int v = 0; v < NUM_VC; v++) vc_fifo[v].delete();
    end else begin
      if (sa_accept) begin
        int v;
        v = int'(sa_flit[`YNK_RF_CLS]);
        if (check_delivery) begin
          if (expected_q.size() == 0) error("flit delivered that was never sent");
          else if (expected_q[0] !== sa_flit)
            error($sformatf(
                  "flit %0d delivered, %0d expected",
                  sa_flit[`YNK_RF_CTRL_W+:64],
                  expected_q[0][`YNK_RF_CTRL_W+:64]
                  ));
          else void'(expected_q.pop_front());
        end
        delivered++;
        if (v >= NUM_VC) error("flit with an unknown class");
        else if (vc_fifo[v].size() >= VC_DEPTH) error($sformatf("VC %0d overflow", v));
        else vc_fifo[v].push_back(sa_flit);
      end
      if (($urandom % 100) < drain_rate) begin
        int start;
        start = int'($urandom % NUM_VC);
        for (int k = 0; k < NUM_VC; k++) begin
          int v;
          v = (start + k) % NUM_VC;
          if (vc_fifo[v].size() > 0) begin
            void'(vc_fifo[v].pop_front());
            credit_valid <= 1'b1;
            credit_vc <= v[2:0];
            credits_granted[v]++;
            break;
          end
        end
      end
    end
  end

  // Independent CRC check of every flit and sideband word sent
  always @(posedge clk) begin
    if (rst_n && (link_tx[`YNK_LF_VALID] || link_tx[`YNK_LF_HB]) && crc16_serial(
            link_tx
        ) != link_tx[`YNK_LF_CRC])
      error("transmitted flit has a wrong CRC-16");
    if (rst_n && sb_rx != '0 && crc8_serial(sb_rx) != sb_rx[`YNK_SB_CRC])
      error("sideband word has a wrong CRC-8");
  end

  // Directed damage, applied to the word on the wire
  typedef enum int {
    ARM_NONE,
    ARM_HEARTBEAT,
    ARM_DATA,
    ARM_REPLAY_LAST,
    ARM_DROP_DATA
  } arm_e;
  arm_e arm = ARM_NONE;
  int flip_bit = 40;
  longint arm_id = -1;
  int arm_skip = 0;
  int hits = 0;
  int wrapped_hits = 0;
  int replay_start = 0;
  logic replay_last_on_wire = 1'b0;
  logic replay_wrapped = 1'b0;
  logic sb_kill = 1'b0;

  // The last flit of a replay is loaded when one entry is left to send
  always @(posedge clk) begin
    if (u_tx.nack_rewind || u_tx.timeout_rewind) replay_start <= int'(u_tx.send_next);
    replay_last_on_wire <= u_tx.pending && !u_tx.failed_reg &&
        (u_tx.send_reg + 4'd1 == u_tx.tail_reg) && !st_valid &&
        !u_tx.nack_rewind && !u_tx.timeout_rewind;
    replay_wrapped <= (u_tx.send_reg[2:0] < replay_start[2:0]);
  end

  wire  wire_data = link_channel[`YNK_LF_VALID] && !link_channel[`YNK_LF_HB];
  wire  wire_heartbeat = link_channel[`YNK_LF_HB];
  logic hit;
  always_comb begin
    hit = 1'b0;
    case (arm)
      ARM_HEARTBEAT: hit = wire_heartbeat;
      ARM_DATA, ARM_DROP_DATA:
      hit = wire_data && (arm_id < 0 || link_channel[`YNK_LF_RF_LSB+`YNK_RF_CTRL_W+:64] == arm_id);
      ARM_REPLAY_LAST: hit = wire_data && replay_last_on_wire;
      default: hit = 1'b0;
    endcase
    link_flip = '0;
    if (hit && arm_skip == 0) link_flip[(arm==ARM_DROP_DATA)?`YNK_LF_VALID : flip_bit] = 1'b1;
    sb_flip = '0;
    if (sb_kill) sb_flip[3] = 1'b1;
  end

  always @(posedge clk) begin
    if (hit && arm_skip > 0) arm_skip--;
    else if (hit) begin
      hits++;
      if (arm == ARM_REPLAY_LAST && replay_wrapped) wrapped_hits++;
      arm <= ARM_NONE;
    end
  end

  // Event counters
  int wire_flits = 0;
  int accepted_seq[$];
  int nack_toggles = 0;
  always @(posedge clk) begin
    if (rst_n && link_tx[`YNK_LF_VALID]) wire_flits++;
    if (rst_n && sa_accept) accepted_seq.push_back(int'(u_rx.rx_seq));
    if (rst_n && u_rx.episode_start && !u_rx.failed_reg) nack_toggles++;
  end
  int nack_rewinds = 0;
  int timeout_rewinds = 0;
  int episodes = 0;
  always @(posedge clk) begin
    if (rst_n && u_tx.nack_rewind) nack_rewinds++;
    if (rst_n && u_tx.timeout_rewind) timeout_rewinds++;
    if (rst_n && u_rx.episode_start && !u_rx.failed_reg) episodes++;
  end

  // Test helpers
  task automatic set_link_cfg(int threshold, int leak, int hb_timeout, int ack_timeout);
    cfg_link = '0;
    cfg_link[`YNK_LC_ERR_THRESH] = threshold[7:0];
    cfg_link[`YNK_LC_LEAK_PERIOD] = leak[7:0];
    cfg_link[`YNK_LC_HB_TIMEOUT] = hb_timeout[7:0];
    cfg_link[`YNK_LC_ACK_TIMEOUT] = ack_timeout[7:0];
    cfg_link[`YNK_LC_AGE_LIMIT] = 8'd64;
    cfg_link[`YNK_LC_STARVE_LIMIT] = 8'd16;
  endtask

  task automatic restart(int flit_period, int sb_period);
    rst_n   = 1'b0;
    to_send = 0;
    expected_q.delete();
    arm = ARM_NONE;
    cut_link = 1'b0;
    cut_sb = 1'b0;
    sb_kill = 1'b0;
    hbeat_stuck = 1'b0;
    tx_fail_in = 1'b0;
    rx_fail_in = 1'b0;
    send_rate = 100;
    drain_rate = 100;
    fixed_class = -1;
    check_delivery = 1'b1;
    u_link_channel.error_period = flit_period;
    u_sb_channel.error_period = sb_period;
    set_link_cfg(8, 64, 64, 32);
    repeat (4) @(posedge clk);
    for (int v = 0; v < NUM_VC; v++) begin
      credits_granted[v]  = 0;
      credits_returned[v] = 0;
    end
    rst_n = 1'b1;
    nack_rewinds = 0;
    timeout_rewinds = 0;
    episodes = 0;
    hits = 0;
    wrapped_hits = 0;
    wire_flits = 0;
    nack_toggles = 0;
    accepted_seq.delete();
    arm_skip = 0;
    arm_id   = -1;
    @(posedge clk);
  endtask

  // Restart with a heartbeat timeout of 20 and run idle for a while
  task automatic restart_idle(int cycles);
    restart(0, 0);
    set_link_cfg(8, 64, 20, 32);
    repeat (cycles) @(posedge clk);
  endtask

  // Restart with a heartbeat timeout of 20 and an end already dead when reset ends
  task automatic restart_dead(bit link_dead, bit sb_dead, bit hbeat_dead);
    restart(0, 0);
    rst_n = 1'b0;
    cut_link = link_dead;
    cut_sb = sb_dead;
    if (hbeat_dead) begin
      hbeat_stuck = 1'b1;
      hbeat = 1'b0;
      sb_kill = 1'b1;
    end
    set_link_cfg(8, 64, 20, 32);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_drained(int limit);
    int waited = 0;
    while ((to_send > 0 || expected_q.size() > 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (to_send > 0 || expected_q.size() > 0)
      error($sformatf("%0d flits not delivered, %0d not sent", expected_q.size(), to_send));
    for (int v = 0; v < NUM_VC; v++)
      while (vc_fifo[v].size() > 0 && waited < limit) begin
        @(posedge clk);
        waited++;
      end
    repeat (20) @(posedge clk);
    for (int v = 0; v < NUM_VC; v++)
      if (credit[v] != VC_DEPTH)
        error($sformatf(
              "VC %0d ends with %0d credits, %0d flits queued, %0d granted, %0d returned",
              v,
              credit[v],
              vc_fifo[v].size(),
              credits_granted[v],
              credits_returned[v]
              ));
    if (tx_idle != {NUM_VC{1'b1}}) error("transmitter not idle after the drain");
  endtask

  // Tests
  `include "ynk_unit_results.svh"

  task automatic finish_test(string name, int errors_before);
    count_test(name, errors - errors_before);
  endtask

  task automatic test_clean_stream();
    int start;
    longint unsigned begin_cycle;
    start = errors;
    $display("test clean_stream: 4000 flits, no errors, random drain");
    restart(0, 0);
    drain_rate = 60;
    to_send = 4000;
    wait_drained(40000);
    if (episodes != 0 || nack_rewinds != 0 || timeout_rewinds != 0)
      error($sformatf(
            "clean link had %0d episodes, %0d nack and %0d timeout rewinds",
            episodes,
            nack_rewinds,
            timeout_rewinds
            ));

    // One VC at full rate
    restart(0, 0);
    fixed_class = `YNK_CLS_M_RSP;
    to_send = 1000;
    begin_cycle = cycle;
    wait_drained(4000);
    $display("  one VC, 1000 flits in %0d cycles", cycle - begin_cycle - 20);
    if (cycle - begin_cycle - 20 > 1000 + 20) error("one VC did not stream at one flit per cycle");
    finish_test("clean_stream", start);
  endtask

  task automatic test_noise();
    int start;
    start = errors;
    $display("test noise: 20000 flits, one flit error in 300, one sideband error in 200");
    restart(300, 200);
    set_link_cfg(0, 64, 64, 32);
    drain_rate = 80;
    to_send = 20000;
    wait_drained(200000);
    $display(
        "  %0d flit errors, %0d sideband errors, %0d episodes, %0d nack and %0d timeout rewinds",
        u_link_channel.flips, u_sb_channel.flips, episodes, nack_rewinds, timeout_rewinds);
    if (u_link_channel.flips == 0 || u_sb_channel.flips == 0) error("no errors were injected");
    finish_test("noise", start);
  endtask

  task automatic test_replay_wrap();
    int start;
    start = errors;
    $display("test replay_wrap: CRC error on the last flit of a replay while the buffer wraps");
    restart(0, 0);
    set_link_cfg(0, 64, 64, 32);
    send_rate = 70;
    to_send   = 6000;
    for (int round = 0; round < 60 && to_send > 0; round++) begin
      flip_bit = 30 + round;
      arm = ARM_DATA;
      wait (arm == ARM_NONE);
      repeat (2) @(posedge clk);
      arm = ARM_REPLAY_LAST;
      repeat (60) @(posedge clk);
      arm = ARM_NONE;
    end
    wait_drained(100000);
    $display("  %0d damaged flits, %0d last replay flits damaged with the buffer wrapped", hits,
             wrapped_hits);
    if (wrapped_hits == 0) error("no replay ended on a wrapped buffer");
    finish_test("replay_wrap", start);
  endtask

  task automatic test_heartbeat_then_stream();
    int start;
    start = errors;
    $display("test heartbeat_then_stream: damaged heartbeat, then a busy stream");
    restart(0, 0);
    repeat (150) @(posedge clk);
    arm = ARM_HEARTBEAT;
    flip_bit = 100;
    wait (arm == ARM_NONE);
    to_send = 2000;
    wait_drained(20000);
    $display("  %0d episodes, %0d nack and %0d timeout rewinds, error count %0d", episodes,
             nack_rewinds, timeout_rewinds, u_rx.err_count_reg);
    if (episodes != 1) error("the damaged heartbeat must open exactly one episode");
    if (nack_rewinds > 1 || timeout_rewinds != 0) error("replays continued after the heartbeat");
    if (u_rx.err_count_reg > 1) error("duplicates were counted as errors");
    finish_test("heartbeat_then_stream", start);
  endtask

  task automatic test_stale_nack();
    int start;
    start = errors;
    $display("test stale_nack: every sideband word of an episode lost");
    restart(0, 0);
    send_rate = 30;
    to_send   = 3000;
    repeat (100) @(posedge clk);
    flip_bit = 77;
    arm = ARM_DATA;
    wait (arm == ARM_NONE);
    sb_kill = 1'b1;
    repeat (70) @(posedge clk);
    // Release with a nonblocking write, so the design and the bound cover
    // points see the same first good word
    sb_kill <= 1'b0;
    wait_drained(40000);
    $display("  %0d episodes, %0d nack and %0d timeout rewinds", episodes, nack_rewinds,
             timeout_rewinds);
    if (timeout_rewinds == 0) error("the ack timeout never fired");
    if (nack_rewinds != 0) error("a stale nack rewound the transmitter");
    finish_test("stale_nack", start);
  endtask

  task automatic test_ack_timeout();
    int start;
    start = errors;
    $display("test ack_timeout: the last flit of a burst vanishes");
    restart(0, 0);
    arm_id = longint'(flit_id) + 19;
    arm = ARM_DROP_DATA;
    to_send = 20;
    wait (arm == ARM_NONE);
    arm_id = -1;
    wait_drained(2000);
    $display("  %0d episodes, %0d nack and %0d timeout rewinds", episodes, nack_rewinds,
             timeout_rewinds);
    if (timeout_rewinds == 0) error("the ack timeout never fired");
    finish_test("ack_timeout", start);
  endtask

  task automatic test_error_threshold();
    int start;
    int fail_at;
    start = errors;
    $display("test error_threshold: four episodes with a threshold of four");
    restart(0, 0);
    set_link_cfg(4, 255, 64, 32);
    check_delivery = 1'b0;
    send_rate = 50;
    to_send = 100000;
    fail_at = -1;
    for (int round = 1; round <= 4; round++) begin
      repeat (60) @(posedge clk);
      if (rx_failed || tx_failed) error($sformatf("failed after %0d episodes", round - 1));
      arm = ARM_DATA;
      wait (arm == ARM_NONE);
    end
    repeat (20) @(posedge clk);
    if (!rx_failed) error("receiver did not fail at the threshold");
    if (!tx_failed) error("transmitter did not follow the FAIL bit");
    if (tx_failed && (tx_free != RETRY_DEPTH[3:0] || tx_idle != {NUM_VC{1'b1}}))
      error("failed transmitter did not empty its retry buffer");
    if (u_link_channel.active && link_tx[`YNK_LF_VALID]) error("failed transmitter still sends");
    finish_test("error_threshold", start);
    to_send = 0;
  endtask

  task automatic test_leak();
    int start;
    start = errors;
    $display("test leak: one error per 200 flits with a threshold of three never fails");
    restart(0, 0);
    set_link_cfg(3, 1, 64, 32);
    to_send = 4000;
    for (int round = 0; round < 15; round++) begin
      repeat (200) @(posedge clk);
      arm = ARM_DATA;
      wait (arm == ARM_NONE);
    end
    wait_drained(40000);
    if (rx_failed || tx_failed) error("link failed although the count leaked away");
    if (episodes != 15) error($sformatf("%0d episodes for 15 errors", episodes));
    finish_test("leak", start);
  endtask

  task automatic test_heartbeat_timeout();
    int start;
    int waited;
    start = errors;
    $display("test heartbeat_timeout: idle link, forward wires cut, then the sideband cut");
    restart_idle(300);
    if (rx_failed || tx_failed) error("idle link with heartbeats failed");
    cut_link = 1'b1;
    waited   = 0;
    while (!rx_failed && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    $display("  receiver failed %0d cycles after the cut, limit %0d", waited, 20 * 4);
    if (!rx_failed || waited < 20 * 4 - `YNK_HB_PERIOD || waited > 20 * 4 + 2)
      error("receiver missed the heartbeat timeout");
    repeat (10) @(posedge clk);
    if (!tx_failed) error("transmitter did not follow the FAIL bit");

    restart_idle(100);
    cut_sb = 1'b1;
    waited = 0;
    while (!tx_failed && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    $display("  transmitter failed %0d cycles after the sideband cut", waited);
    if (!tx_failed || waited < 20 * 4 || waited > 20 * 4 + 2)
      error("transmitter missed the sideband timeout");

    restart_idle(100);
    hbeat_stuck = 1'b1;
    repeat (200) @(posedge clk);
    if (!nbr_dead || !tx_failed) error("stuck router heartbeat not detected");
    finish_test("heartbeat_timeout", start);
  endtask

  // A neighbour whose heartbeat never toggles after reset
  int good_words = 0;
  always @(posedge clk) begin
    if (!rst_n) good_words <= 0;
    else if (sb_tx != '0 && crc8_serial(sb_tx) == sb_tx[`YNK_SB_CRC]) good_words <= good_words + 1;
  end

  task automatic pass_good_words(int count);
    int target;
    target = good_words + count;
    forever begin
      @(negedge clk);
      if (good_words >= target) break;
      sb_kill = !(sb_channel != '0 && crc8_serial(sb_channel) == sb_channel[`YNK_SB_CRC]);
    end
    sb_kill = 1'b1;
  endtask

  task automatic test_dead_from_reset();
    int start;
    int limit;
    start = errors;
    limit = 4 * 20;
    $display("test dead_from_reset: HBEAT held low from reset, %0d good words to nbr_dead", limit);

    // Reset again with the heartbeat stuck low and the sideband damaged
    restart_dead(1'b0, 1'b0, 1'b1);

    // One word short of the timeout
    pass_good_words(limit - 1);
    repeat (8) @(posedge clk);
    if (good_words != limit - 1) error($sformatf("%0d good words passed", good_words));
    if (nbr_dead) error($sformatf("nbr_dead after %0d good words", good_words));

    // The last word of the timeout
    pass_good_words(1);
    repeat (8) @(posedge clk);
    if (good_words != limit) error($sformatf("%0d good words passed", good_words));
    if (!nbr_dead) error($sformatf("no nbr_dead after %0d good words", good_words));
    sb_kill = 1'b0;
    hbeat_stuck = 1'b0;
    finish_test("dead_from_reset", start);
  endtask

  // A nack that names the tail, from a damaged duplicate
  task automatic test_nack_names_tail();
    int start;
    longint first_id;
    start = errors;
    $display("test nack_names_tail: damaged second copy of flit 0 with a 2-cycle ack timeout");
    restart(0, 0);
    set_link_cfg(0, 64, 64, 2);
    fixed_class = `YNK_CLS_C_REQ;
    first_id = longint'(flit_id);
    arm_id = first_id;
    arm_skip = 1;
    flip_bit = 200;
    arm = ARM_DATA;
    to_send = 2;
    wait_drained(2000);
    if (arm != ARM_NONE) error("the second copy of flit 0 was never sent");
    if (episodes != 1) error($sformatf("%0d episodes, one expected", episodes));
    if (u_rx.nack_seq_reg != 4'd2) error($sformatf("NACK_SEQ %0d, 2 expected", u_rx.nack_seq_reg));
    to_send = 1;
    wait_drained(2000);
    if (accepted_seq.size() != 3 || accepted_seq[2] != 2)
      error($sformatf(
            "%0d flits accepted, the third with sequence %0d",
            accepted_seq.size(),
            accepted_seq.size() > 2 ? accepted_seq[2] : -1
            ));
    finish_test("nack_names_tail", start);
  endtask

  // Back-to-back flits with a clean link
  task automatic test_back_to_back();
    int start;
    start = errors;
    $display("test back_to_back: 20 flits on consecutive cycles, no errors");
    restart(0, 0);
    fixed_class = -1;
    for (int v = 0; v < NUM_VC; v++) credit[v] = VC_DEPTH;
    to_send = 20;
    wait_drained(2000);
    if (accepted_seq.size() != 20) error($sformatf("%0d flits accepted", accepted_seq.size()));
    for (int i = 0; i < accepted_seq.size(); i++)
      if (accepted_seq[i] != i % 16)
        error($sformatf("flit %0d accepted with sequence %0d", i, accepted_seq[i]));
    if (episodes != 0 || nack_toggles != 0) error("an episode opened on a clean link");
    if (wire_flits != 20) error($sformatf("%0d flits sent for 20", wire_flits));
    finish_test("back_to_back", start);
  endtask

  // Reset of both ends under traffic, then a flit in the first cycle out of reset
  task automatic test_reset_mid_traffic();
    int  start;
    int  first_index;
    rf_t flit;
    start = errors;
    $display("test reset_mid_traffic: reset in a noisy stream, a flit in the first cycle after");
    restart(200, 200);
    set_link_cfg(0, 64, 64, 32);
    to_send = 100000;
    repeat (400) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b0;
    to_send = 0;
    repeat (3) @(negedge clk);
    expected_q.delete();
    first_index = accepted_seq.size();
    flit = '0;
    flit[`YNK_RF_CLS] = `YNK_CLS_C_RSP;
    flit[`YNK_RF_CTRL_W+:64] = flit_id;
    flit[`YNK_RF_CTRL_W+64+:32] = 32'h0bad_cafe;
    flit_id++;
    rst_n = 1'b1;
    st_valid = 1'b1;
    st_flit = flit;
    credit[`YNK_CLS_C_RSP]--;
    expected_q.push_back(flit);
    @(negedge clk);
    to_send = 3000;
    wait_drained(60000);
    if (accepted_seq.size() <= first_index || accepted_seq[first_index] != 0)
      error("the first flit after reset was not accepted with sequence 0");
    finish_test("reset_mid_traffic", start);
  endtask

  // Good words as each end samples them
  function automatic bit good_flit(logic [LF_W-1:0] flit);
    return (flit[`YNK_LF_VALID] || flit[`YNK_LF_HB]) && crc16_serial(flit) == flit[`YNK_LF_CRC];
  endfunction

  function automatic bit good_sb(logic [SB_W-1:0] word);
    return word != '0 && crc8_serial(word) == word[`YNK_SB_CRC];
  endfunction

  // Cycles from the last good word, or from reset, until the end reports the failure
  task automatic cycles_to_fail(input bit receiver, output int count);
    count = 0;
    do begin
      @(negedge clk);
      count++;
    end while (!(receiver ? rx_failed : tx_failed) && count < 1000);
  endtask

  // Cut one direction in the cycle after a good word has been sampled
  task automatic cut_after_good(input bit receiver);
    do @(negedge clk); while (!(receiver ? good_flit(link_rx) : good_sb(sb_tx)));
    @(negedge clk);
    if (receiver) cut_link = 1'b1;
    else cut_sb = 1'b1;
  endtask

  task automatic test_timeout_symmetry();
    int start;
    int tx_reset;
    int tx_cut;
    int rx_reset;
    int rx_cut;
    start = errors;
    $display("test timeout_symmetry: both ends, after reset and after a cut, time out alike");

    // Sideband dead from reset
    restart_dead(1'b0, 1'b1, 1'b0);
    cycles_to_fail(1'b0, tx_reset);

    // Forward wires dead from reset
    restart_dead(1'b1, 1'b0, 1'b0);
    cycles_to_fail(1'b1, rx_reset);

    // Sideband cut after a good word
    restart_idle(100);
    cut_after_good(1'b0);
    cycles_to_fail(1'b0, tx_cut);

    // Forward wires cut after a heartbeat
    restart_idle(100);
    cut_after_good(1'b1);
    cycles_to_fail(1'b1, rx_cut);

    $display("  transmitter %0d and %0d cycles, receiver %0d and %0d cycles (reset, cut), 4H = %0d",
             tx_reset, tx_cut, rx_reset, rx_cut, 20 * 4);
    // The receiver checks a flit's CRC in SA, a cycle after it arrives, so its count of
    // cycles without a good word starts a cycle after the cut
    if (tx_reset != tx_cut || rx_reset != rx_cut - 1 || tx_cut != rx_reset)
      error("the two ends or the two starts time out after different counts");
    if (tx_cut < 20 * 4 || tx_cut > 20 * 4 + 2) error("timeout outside 4H to 4H + 2 cycles");
    finish_test("timeout_symmetry", start);
  endtask

  // Hold rst_n low for one rising edge, called at a falling edge
  task automatic reset_one_cycle();
    to_send = 0;
    expected_q.delete();
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Check a short clean stream after a reset
  task automatic check_recovery(int count);
    int first_index;
    int episodes_before;
    if (rx_failed || tx_failed || nbr_dead) error("link still failed after the reset");
    first_index = accepted_seq.size();
    episodes_before = episodes;
    check_delivery = 1'b1;
    send_rate = 100;
    to_send = count;
    wait_drained(20 * count);
    if (rx_failed || tx_failed) error("link failed again in the clean stream");
    if (episodes != episodes_before) error("an episode opened in the clean stream");
    if (accepted_seq.size() != first_index + count)
      error($sformatf("%0d flits accepted for %0d", accepted_seq.size() - first_index, count));
    for (int i = first_index; i < accepted_seq.size(); i++)
      if (accepted_seq[i] != (i - first_index) % 16)
        error($sformatf("flit %0d accepted with sequence %0d", i - first_index, accepted_seq[i]));
  endtask

  // One-cycle resets of a failed link in mid-traffic
  task automatic test_reset_after_fail();
    int start;
    int resets;
    start = errors;
    $display("test reset_after_fail: one-cycle reset of a failed link, then 200 clean flits");

    // Fail both ends at the error threshold
    restart(0, 0);
    set_link_cfg(4, 255, 64, 32);
    check_delivery = 1'b0;
    send_rate = 50;
    to_send = 100000;
    flip_bit = 40;
    for (int round = 0; round < 4; round++) begin
      repeat (60) @(posedge clk);
      arm = ARM_DATA;
      wait (arm == ARM_NONE);
    end
    repeat (20) @(posedge clk);
    if (!rx_failed || !tx_failed) error("link did not fail at the threshold");

    // Reset both ends for one edge
    @(negedge clk);
    $display("  reset at cycle %0d with both ends failed", cycle);
    reset_one_cycle();
    check_recovery(200);

    // Reset at each edge at which the receiver has failed and the transmitter not yet
    resets = 0;
    for (int delay = 0; delay < 4; delay++) begin
      restart(0, 0);
      check_delivery = 1'b0;
      send_rate = 50;
      to_send = 100000;
      repeat (100) @(posedge clk);

      // Fail the receiver alone
      @(negedge clk);
      rx_fail_in = 1'b1;
      @(negedge clk);
      rx_fail_in = 1'b0;
      repeat (delay) @(negedge clk);
      if (tx_failed) break;
      if (!rx_failed) error("receiver did not fail on fail_in");
      $display("  reset at cycle %0d, receiver failed since cycle %0d", cycle, cycle - delay - 1);
      reset_one_cycle();
      check_recovery(200);
      resets++;
    end
    if (resets == 0) error("the transmitter failed before a reset could reach the receiver alone");
    finish_test("reset_after_fail", start);
  endtask

  initial begin
    string name;
    set_link_cfg(8, 64, 64, 32);
    if (!$value$plusargs("test=%s", name)) name = "all";
    if (name == "all" || name == "clean_stream") test_clean_stream();
    if (name == "all" || name == "noise") test_noise();
    if (name == "all" || name == "replay_wrap") test_replay_wrap();
    if (name == "all" || name == "heartbeat_then_stream") test_heartbeat_then_stream();
    if (name == "all" || name == "stale_nack") test_stale_nack();
    if (name == "all" || name == "ack_timeout") test_ack_timeout();
    if (name == "all" || name == "error_threshold") test_error_threshold();
    if (name == "all" || name == "leak") test_leak();
    if (name == "all" || name == "heartbeat_timeout") test_heartbeat_timeout();
    if (name == "all" || name == "dead_from_reset") test_dead_from_reset();
    if (name == "all" || name == "nack_names_tail") test_nack_names_tail();
    if (name == "all" || name == "back_to_back") test_back_to_back();
    if (name == "all" || name == "reset_mid_traffic") test_reset_mid_traffic();
    if (name == "all" || name == "timeout_symmetry") test_timeout_symmetry();
    if (name == "all" || name == "reset_after_fail") test_reset_after_fail();
    print_totals();
    $finish;
  end

  // Time-out of the whole run
  initial begin
    #4000000;
    $display("ERROR: simulation time-out");
    print_totals(1'b1);
    $finish;
  end

endmodule
