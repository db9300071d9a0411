// Router directed and random tests

  // First-valid monitors for the latency checks
  int l_in_cycle = -1;
  int out_first[NP];
  int out_count[NP];
  int out_last[NP];
  int out_gap_max[NP];
  always @(posedge clk) begin
    if (s_l_valid && l_in_cycle < 0) l_in_cycle = cycle;
    for (int d = 0; d < NM; d++) begin
      if (dut_m_link[d*LF_W+`YNK_LF_VALID]) begin
        if (out_first[d] < 0) out_first[d] = cycle;
        else if (cycle - out_last[d] > out_gap_max[d]) out_gap_max[d] = cycle - out_last[d];
        out_last[d] = cycle;
        out_count[d]++;
      end
    end
    if (m_l_valid) begin
      if (out_first[PL] < 0) out_first[PL] = cycle;
      out_count[PL]++;
    end
  end

  task automatic arm_monitors();
    l_in_cycle = -1;
    for (int o = 0; o < NP; o++) begin
      out_first[o] = -1;
      out_count[o] = 0;
      out_last[o] = 0;
      out_gap_max[o] = 0;
    end
  endtask

  // Two cycles from the L input register to an output register
  task automatic test_latency();
    reset_all();
    arm_monitors();
    send_packet(PL, `YNK_CLS_M_REQ, 1, 3'd7, 3'd3, 1'b1, 4'd0, 1'b0, `YNK_PORT_E);
    repeat (10) @(posedge clk);
    if (out_first[1] - l_in_cycle != 2) begin
      $display("ERROR: L to E took %0d cycles, 2 expected", out_first[1] - l_in_cycle);
      errors++;
    end
    arm_monitors();
    send_packet(PL, `YNK_CLS_C_REQ, 1, 3'd3, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_L);
    repeat (10) @(posedge clk);
    if (out_first[PL] - l_in_cycle != 2) begin
      $display("ERROR: L to L took %0d cycles, 2 expected", out_first[PL] - l_in_cycle);
      errors++;
    end
    finish_test("latency_l_to_output");
  endtask

  // One VC streams a flit per cycle on five credits
  task automatic test_stream(input int src);
    int n = 40;
    reset_all();
    arm_monitors();
    for (int i = 0; i < n; i++)
      send_packet(src, `YNK_CLS_M_REQ, 1, 3'd7, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E);
    repeat (3 * n + 40) @(posedge clk);
    // Five credits cover the credit loop, fewer leave gaps
    if (out_count[1] != n || (VC_DEPTH >= 5 && out_gap_max[1] > 1)) begin
      $display("ERROR: stream from %0d: %0d flits, largest gap %0d", src, out_count[1],
               out_gap_max[1]);
      errors++;
    end
    finish_test($sformatf("stream_one_vc_from_%0d", src));
  endtask

  // Every input, every unicast class, both networks
  task automatic test_routing();
    reset_all();
    for (int k = 0; k < 30; k++) for (int s = 0; s < NP; s++) random_packet(s);
    finish_test("routing_lbdr_both_networks");
  endtask

  // Snoops follow the tree and reach L when the tile is a member
  task automatic test_broadcast();
    reset_all();
    for (int k = 0; k < 6; k++) begin
      send_packet(PL, `YNK_CLS_C_SNP, 1 + k % 2, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd0);
      send_packet(3, `YNK_CLS_C_SNP, 1 + k % 3, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd0, 3'd2, 3'd3);
      send_packet(1, `YNK_CLS_C_SNP, 2, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd0, 3'd4, 3'd3);
      send_packet(0, `YNK_CLS_C_REQ, 3, 3'd3, 3'd0, 1'b0, 4'd0, 1'b0, `YNK_PORT_S);
    end
    finish_test("broadcast_tree");

    // Tree edges into another partition or over a cleared C bit are trimmed
    reset_all();
    check_details = 1'b1;
    nbr_export[0*RX_W+30+:4] = 4'd2;
    cfg_route[15+2] = 1'b0;
    for (int k = 0; k < 4; k++) begin
      send_packet(3, `YNK_CLS_C_SNP, 2, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd0, 3'd2, 3'd3);
      send_packet(PL, `YNK_CLS_C_SNP, 1, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd0);
    end
    finish_test("broadcast_trimmed");
    configure_default();
  endtask

  // Trimmed snoop sets log PART_DROP (detail 4 x 8 + LA_PORT) or CONN_DROP
  // (3 x 8 + LA_PORT) once per head, also when no port is left
  task automatic test_snoop_trim_events();
    logic [RX_W-1:0] nb;
    int copies;

    // Space the emptied snoops so that every event finds its slot free
    localparam int GAP = 12;

    // Tree port E leads into partition 1, the rest of the set remains
    reset_all();
    configure_default();
    check_details = 1'b1;
    drain_pct = 25;
    nbr_export[`YNK_DIR_E*RX_W+30+:4] = 4'd1;
    for (int k = 0; k < 6; k++) begin
      send_packet(PL, `YNK_CLS_C_SNP, 1 + k % 3, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd7);
      send_packet(`YNK_PORT_W, `YNK_CLS_C_SNP, 1 + k % 2, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd7,
                  3'd2, 3'd3);
    end
    finish_test("snoop_trim_part_detail", 40000);

    // Tree port W has its DOM C bit clear, the rest of the set remains
    reset_all();
    configure_default();
    check_details = 1'b1;
    drain_pct = 25;
    cfg_route[15+`YNK_DIR_W] = 1'b0;
    for (int k = 0; k < 6; k++) begin
      send_packet(PL, `YNK_CLS_C_SNP, 1 + k % 3, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd7);
      send_packet(`YNK_PORT_E, `YNK_CLS_C_SNP, 1 + k % 2, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd7,
                  3'd4, 3'd3);
    end
    finish_test("snoop_trim_conn_detail", 40000);

    // Tree port E only, into partition 1, and no member copy: the set empties
    reset_all();
    configure_default();
    check_details = 1'b1;
    cfg_route[`YNK_RX_TREE] = 4'b0010;
    cfg_route[`YNK_RX_MEMBER] = 1'b0;
    nbr_export[`YNK_DIR_E*RX_W+30+:4] = 4'd1;
    for (int k = 0; k < 3; k++) begin
      send_packet(PL, `YNK_CLS_C_SNP, 1 + k, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd7);
      repeat (GAP) @(posedge clk);
      send_packet(`YNK_PORT_W, `YNK_CLS_C_SNP, 1 + k, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd7, 3'd2,
                  3'd3);
      repeat (GAP) @(posedge clk);
      send_packet(`YNK_PORT_N, `YNK_CLS_C_SNP, 1, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd0, 3'd3, 3'd4);
      repeat (GAP) @(posedge clk);
    end
    copies = 0;
    for (int o = 0; o < NP; o++)
      for (int v = 0; v < NV; v++) for (int s = 0; s < NP; s++) copies += exp_q[o][v][s].size();
    if (exp_events[`YNK_EVT_PART_DROP] != 9 || copies != 0) begin
      $display("ERROR: reference expects 9 partition drops and no copies, %0d copies due", copies);
      errors++;
    end
    finish_test("snoop_trim_emptied_part");

    // Tree port W only, with its DOM C bit clear: the set empties
    reset_all();
    configure_default();
    check_details = 1'b1;
    cfg_route[`YNK_RX_TREE] = 4'b1000;
    cfg_route[`YNK_RX_MEMBER] = 1'b0;
    cfg_route[15+`YNK_DIR_W] = 1'b0;
    for (int k = 0; k < 3; k++) begin
      send_packet(PL, `YNK_CLS_C_SNP, 1 + k, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd7);
      repeat (GAP) @(posedge clk);
      send_packet(`YNK_PORT_E, `YNK_CLS_C_SNP, 1 + k, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd7, 3'd4,
                  3'd3);
      repeat (GAP) @(posedge clk);
      send_packet(`YNK_PORT_S, `YNK_CLS_C_SNP, 2, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd2, 3'd3, 3'd2);
      repeat (GAP) @(posedge clk);
    end
    if (exp_events[`YNK_EVT_CONN_DROP] != 9) begin
      $display("ERROR: reference expects 9 connectivity drops");
      errors++;
    end
    finish_test("snoop_trim_emptied_conn");

    // Both kinds of trim on one head log PART_DROP
    reset_all();
    configure_default();
    check_details = 1'b1;
    cfg_route[`YNK_RX_TREE] = 4'b1010;
    cfg_route[15+`YNK_DIR_W] = 1'b0;
    nbr_export[`YNK_DIR_E*RX_W+30+:4] = 4'd1;
    for (int k = 0; k < 3; k++) begin
      send_packet(PL, `YNK_CLS_C_SNP, 1 + k, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd7);
      repeat (GAP) @(posedge clk);
      send_packet(`YNK_PORT_N, `YNK_CLS_C_SNP, 2, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd7, 3'd3, 3'd4);
      repeat (GAP) @(posedge clk);
    end
    if (exp_events[`YNK_EVT_PART_DROP] != 6 || exp_events[`YNK_EVT_CONN_DROP] != 0) begin
      $display("ERROR: reference expects 6 partition drops");
      errors++;
    end
    finish_test("snoop_trim_both_part_first");

    // A set that is empty before any trim logs nothing, even when the input
    // port is a tree port into another partition
    reset_all();
    configure_default();
    check_details = 1'b1;
    cfg_route[`YNK_RX_MEMBER] = 1'b0;
    cfg_route[`YNK_RX_TREE] = 4'b1000;
    nb = nbr_export[`YNK_DIR_W*RX_W+:RX_W];
    nb[`YNK_RX_PART] = 4'd1;
    nbr_export[`YNK_DIR_W*RX_W+:RX_W] = nb;
    for (int k = 0; k < 3; k++) begin
      send_packet(`YNK_PORT_W, `YNK_CLS_C_SNP, 1 + k, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd7, 3'd2,
                  3'd3);
    end
    finish_test("snoop_empty_set_silent_input");

    reset_all();
    configure_default();
    check_details = 1'b1;
    cfg_route[`YNK_RX_MEMBER] = 1'b0;
    cfg_route[`YNK_RX_TREE] = 4'b0000;
    for (int k = 0; k < 3; k++) begin
      send_packet(PL, `YNK_CLS_C_SNP, 1 + k, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd7);
      send_packet(`YNK_PORT_E, `YNK_CLS_C_SNP, 2, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd7, 3'd4, 3'd3);
    end
    if (exp_events.sum() != 0) begin
      $display("ERROR: reference expects no event");
      errors++;
    end
    finish_test("snoop_empty_set_silent_tree");
    configure_default();
  endtask

  // Partition, connectivity, no-port and U-turn drops
  task automatic test_drops();
    reset_all();
    nbr_export[0*RX_W+30+:4] = 4'd1;
    cfg_route[2] = 1'b0;
    cfg_route[15+2] = 1'b0;
    cfg_route[39+2] = 1'b0;
    nbr_export[1*RX_W+:4] = 4'b0000;
    nbr_export[1*RX_W+15+:4] = 4'b0000;
    nbr_export[1*RX_W+39+:4] = 4'b0000;
    for (int k = 0; k < 3; k++) begin
      send_packet(PL, `YNK_CLS_C_REQ, 3, 3'd3, 3'd7, 1'b0, 4'd0, 1'b0, `YNK_PORT_N);
      send_packet(PL, `YNK_CLS_M_REQ, 2, 3'd3, 3'd7, 1'b0, 4'd0, 1'b0, `YNK_PORT_N);
      send_packet(3, `YNK_CLS_C_RSP, 3, 3'd3, 3'd0, 1'b0, 4'd0, 1'b0, `YNK_PORT_S);
      send_packet(3, `YNK_CLS_M_RSP, 2, 3'd6, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E);
      send_packet(3, `YNK_CLS_M_RSP, 2, 3'd4, 3'd3, 1'b1, 4'd0, 1'b0, `YNK_PORT_E);
      send_packet(2, `YNK_CLS_M_REQ, 2, 3'd3, 3'd0, 1'b0, 4'd0, 1'b0, `YNK_PORT_S);
      send_packet(PM, `YNK_CLS_M_RSP, 1, 3'd3, 3'd3, 1'b0, 4'd0, 1'b0, 3'd6);
    end
    finish_test("drops_logged");
    configure_default();
  endtask

  // Heads for N with the own N connectivity bit clear in every bundle
  task automatic test_drops_north();
    logic [14:0] bundle;
    reset_all();
    bundle = cfg_route[`YNK_RX_MEM];
    cfg_route[`YNK_RX_MEM] = {bundle[14:1], 1'b0};
    bundle = cfg_route[`YNK_RX_DOM];
    cfg_route[`YNK_RX_DOM] = {bundle[14:1], 1'b0};
    bundle = cfg_route[`YNK_RX_MRSP];
    cfg_route[`YNK_RX_MRSP] = {bundle[14:1], 1'b0};
    for (int k = 0; k < 3; k++) begin
      send_packet(PL, `YNK_CLS_C_REQ, 3, 3'd3, 3'd6, 1'b0, 4'd0, 1'b0, `YNK_PORT_N);
      send_packet(PL, `YNK_CLS_M_REQ, 2, 3'd3, 3'd7, 1'b1, 4'd0, 1'b0, `YNK_PORT_N);
      send_packet(2, `YNK_CLS_C_RSP, 2, 3'd3, 3'd5, 1'b0, 4'd0, 1'b0, `YNK_PORT_N, 3'd3, 3'd0);
      send_packet(1, `YNK_CLS_M_RSP, 1, 3'd3, 3'd7, 1'b0, 4'd0, 1'b0, `YNK_PORT_N, 3'd7, 3'd3);
      send_packet(3, `YNK_CLS_M_REQ, 3, 3'd3, 3'd4, 1'b0, 4'd0, 1'b0, `YNK_PORT_N, 3'd0, 3'd3);
      send_packet(PM, `YNK_CLS_M_RSP, 2, 3'd3, 3'd6, 1'b0, 4'd0, 1'b0, `YNK_PORT_N);
    end

    // The other ports still carry traffic
    send_packet(PL, `YNK_CLS_M_REQ, 2, 3'd7, 3'd3, 1'b1, 4'd0, 1'b0, `YNK_PORT_E);
    send_packet(2, `YNK_CLS_C_REQ, 1, 3'd3, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_L, 3'd3, 3'd0);
    if (exp_events[`YNK_EVT_CONN_DROP] != 18) begin
      $display("ERROR: reference expects %0d drops, 18 sent", exp_events[`YNK_EVT_CONN_DROP]);
      errors++;
    end
    finish_test("drops_north_conn_clear");
    configure_default();
  endtask

  // Random traffic with slow consumers on every port
  task automatic test_backpressure();
    reset_all();
    drain_pct = 15;
    for (int k = 0; k < 40; k++) for (int s = 0; s < NP; s++) random_packet(s);
    finish_test("backpressure_all_ports", 40000);
  endtask

  // Random traffic, fixed seed, with bit errors on the links
  task automatic test_random(input int seed, input bit with_errors);
    int n;
    reset_all();
    void'($urandom(seed));
    inject_pct = $urandom_range(30, 100);
    drain_pct = $urandom_range(30, 100);
    n = 150;
    for (int k = 0; k < n; k++) begin
      for (int s = 0; s < NP; s++) begin
        if ($urandom_range(0, 9) == 0)
          send_packet(s, `YNK_CLS_C_SNP, $urandom_range(1, 3), 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd0,
                      (s == PL || s == PM) ? OWN_X : 3'd0, (s == PL || s == PM) ? OWN_Y : 3'd0);
        else random_packet(s);
      end
    end
    fork
      begin
        while (with_errors && pending_flits() > 0) begin
          @(posedge clk);
          in_error <= '0;
          out_error <= '0;
          if ($urandom_range(0, 149) == 0) begin
            in_error[$urandom_range(0, NM-1)*LF_W+$urandom_range(2, LF_W-1)] <= 1'b1;
            injected_errors++;
          end
          if ($urandom_range(0, 149) == 0) begin
            out_error[$urandom_range(0, NM-1)*LF_W+$urandom_range(2, LF_W-1)] <= 1'b1;
            injected_errors++;
          end
        end
        in_error <= '0;
        out_error <= '0;
      end
    join_none
    finish_test($sformatf("random_seed_%0d%s", seed, with_errors ? "_bit_errors" : ""), 60000);
    if (link_failed != 0) begin
      $display("ERROR: link failed during random traffic (%b)", link_failed);
      errors++;
      failed++;
    end
  endtask

  // NI reset with a partial packet in flight, sink until the reset ends
  task automatic test_ni_reset(input int port);
    flit_t head;
    flit_t body;
    flit_t tail;
    logic [3:0] next;
    logic [2:0] own_port;
    own_port = (port == PL) ? `YNK_PORT_L : `YNK_PORT_M;
    reset_all();
    packet_id++;
    head = make_flit(port, `YNK_CLS_M_RSP, 1, 0, 3'd7, 3'd3, 1'b1, OWN_X, OWN_Y, 4'd0, 1'b0,
                     `YNK_PORT_E, 0);
    body = make_flit(port, `YNK_CLS_M_RSP, 0, 0, 3'd7, 3'd3, 1'b1, OWN_X, OWN_Y, 4'd0, 1'b0,
                     `YNK_PORT_E, 1);
    next = ref_lbdr(OWN_X + 1, OWN_Y, 3'd7, 3'd3, 1'b1, nbr_export[1*RX_W+:15]);
    tail = head;
    tail[RF_W-1:`YNK_RF_CTRL_W] = '0;
    tail[`YNK_RF_HEAD] = 1'b0;
    tail[`YNK_RF_TAIL] = 1'b1;
    tail[`YNK_RF_ERR] = 1'b1;
    src_q[port].push_back(head);
    src_q[port].push_back(body);
    head[`YNK_RF_LA_PORT] = next[2:0];
    body[`YNK_RF_LA_PORT] = next[2:0];
    tail[`YNK_RF_LA_PORT] = next[2:0];
    exp_q[1][`YNK_CLS_M_RSP][port].push_back(head);
    exp_q[1][`YNK_CLS_M_RSP][port].push_back(body);
    exp_q[1][`YNK_CLS_M_RSP][port].push_back(tail);

    // Packets for the NI during its reset go to the sink
    repeat (8) @(posedge clk);
    if (port == PL) l_ni_reset <= 1'b1;
    else mp_ni_reset <= 1'b1;
    @(posedge clk);
    for (int k = 0; k < 6; k++) begin
      send_packet(3, `YNK_CLS_M_REQ, 1 + k % 3, OWN_X, OWN_Y, port == PM, 4'd0, 1'b0, own_port,
                  3'd0, 3'd3, 1'b0);
      exp_events[`YNK_EVT_SINK]++;
    end
    repeat (80) @(posedge clk);
    if (!(port == PL ? l_ni_rx_empty : mp_ni_rx_empty)) begin
      $display("ERROR: input %0d not empty during the NI reset", port);
      errors++;
    end
    for (int v = 0; v < NV; v++) begin
      credit[port][v] = VC_DEPTH;
      buffered[port][v] = 0;
    end
    l_ni_reset  <= 1'b0;
    mp_ni_reset <= 1'b0;

    // Traffic both ways from the first cycle after the reset
    for (int k = 0; k < 5; k++) begin
      send_packet(3, `YNK_CLS_M_REQ, 2, OWN_X, OWN_Y, port == PM, 4'd0, 1'b0, own_port, 3'd0,
                  3'd3);
      send_packet(port, `YNK_CLS_M_RSP, 3, 3'd7, 3'd3, 1'b1, 4'd0, 1'b0, `YNK_PORT_E);
    end
    finish_test($sformatf("ni_reset_partial_packet_%s", port == PL ? "l" : "m"));
  endtask

  // Drain exclude forces idle and makes L sink
  task automatic test_drain_exclude();
    reset_all();
    cfg_drain_exclude = 1'b1;
    for (int k = 0; k < 4; k++) begin
      send_packet(1, `YNK_CLS_M_RSP, 2, OWN_X, OWN_Y, 1'b0, 4'd0, 1'b0, `YNK_PORT_L, 3'd4, 3'd3,
                  1'b0);
      exp_events[`YNK_EVT_SINK]++;
    end
    @(posedge clk);
    if (idle !== {NV{1'b1}}) begin
      $display("ERROR: idle not forced by drain exclude");
      errors++;
    end
    finish_test("drain_exclude_sink");
    cfg_drain_exclude = 1'b0;
  endtask

  // Opposing broadcasts of three flits under backpressure
  task automatic test_opposing_broadcasts();
    reset_all();
    drain_pct = 40;
    for (int k = 0; k < 20; k++) begin
      send_packet(3, `YNK_CLS_C_SNP, 3, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd0, 3'd0, 3'd3);
      send_packet(1, `YNK_CLS_C_SNP, 3, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd0, 3'd7, 3'd3);
      send_packet(0, `YNK_CLS_C_SNP, 2, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd0, 3'd3, 3'd7);
    end
    finish_test("opposing_broadcasts", 20000);
  endtask

  // A link fails in mid-packet: packets for it are dropped, partial ones closed
  task automatic test_link_failure();
    int closed;
    reset_all();
    check_on = 1'b0;
    events_free = 1'b1;
    failed_port = 1;
    drain_pct = 60;
    for (int k = 0; k < 20; k++) begin
      send_packet(3, `YNK_CLS_M_REQ, 3, 3'd7, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E);
      send_packet(PL, `YNK_CLS_M_RSP, 3, 3'd7, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E);
      send_packet(1, `YNK_CLS_M_RSP, 3, 3'd0, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_W);
    end
    repeat (25) @(posedge clk);
    nbr_fail[1] <= 1'b1;
    repeat (300) @(posedge clk);
    if (link_failed != 4'b0010 || got_events[`YNK_EVT_LINK_FAIL] != 1) begin
      $display("ERROR: link failure not seen (%b, %0d events)", link_failed,
               got_events[`YNK_EVT_LINK_FAIL]);
      errors++;
    end
    for (int o = 0; o < NP; o++)
      for (int v = 0; v < NV; v++) for (int s = 0; s < NP; s++) exp_q[o][v][s].delete();
    src_q[1].delete();
    check_on = 1'b1;

    // Every packet that reached a healthy output was closed, by its own tail or an error tail
    for (int o = 0; o < NP; o++)
      for (int v = 0; v < NV; v++)
        if (o != 1 && owner_src[o][v] >= 0) begin
          $display("ERROR: packet left open at port %0d class %0d", o, v);
          errors++;
        end

    // Traffic that avoids the failed link still flows
    for (int k = 0; k < 10; k++) begin
      send_packet(PL, `YNK_CLS_C_REQ, 2, 3'd0, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_W);
      send_packet(3, `YNK_CLS_M_RSP, 3, OWN_X, OWN_Y, 1'b0, 4'd0, 1'b0, `YNK_PORT_L, 3'd0, 3'd3);
    end
    finish_test("link_failure_mid_packet");
  endtask

  // A link fails with a partial packet of every class open on it
  task automatic test_link_failure_classes();
    flit_t heads[$];
    flit_t datas[$];
    flit_t tails[$];
    reset_all();
    check_on = 1'b0;
    events_free = 1'b1;
    failed_port = 1;

    // Queue one three-flit packet per class, then send the heads, the data
    // flits and the tails in that order
    send_packet(1, `YNK_CLS_C_REQ, 3, 3'd0, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_W);
    send_packet(1, `YNK_CLS_C_SNP, 3, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd0, 3'd7, 3'd3);
    send_packet(1, `YNK_CLS_C_RSP, 3, 3'd0, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_W);
    send_packet(1, `YNK_CLS_M_REQ, 3, 3'd0, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_W);
    send_packet(1, `YNK_CLS_M_RSP, 3, 3'd0, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_W);
    foreach (src_q[1][index]) begin
      if (index % 3 == 0) heads.push_back(src_q[1][index]);
      else if (index % 3 == 1) datas.push_back(src_q[1][index]);
      else tails.push_back(src_q[1][index]);
    end
    src_q[1] = {heads, datas, tails};

    // Fail the upstream end once the heads and some data flits are out
    wait (src_q[1].size() <= 7);
    nbr_fail[1] <= 1'b1;
    repeat (300) @(posedge clk);
    if (link_failed != 4'b0010 || got_events[`YNK_EVT_LINK_FAIL] != 1) begin
      $display("ERROR: link failure not seen (%b, %0d events)", link_failed,
               got_events[`YNK_EVT_LINK_FAIL]);
      errors++;
    end
    for (int o = 0; o < NP; o++)
      for (int v = 0; v < NV; v++) for (int s = 0; s < NP; s++) exp_q[o][v][s].delete();
    src_q[1].delete();
    check_on = 1'b1;

    // Every partial packet was closed with an error tail
    for (int o = 0; o < NP; o++)
      for (int v = 0; v < NV; v++)
        if (o != 1 && owner_src[o][v] >= 0) begin
          $display("ERROR: packet left open at port %0d class %0d", o, v);
          errors++;
        end
    finish_test("link_failure_every_class");
  endtask

  // Global reset in mid-traffic, then traffic from the first cycle after it
  task automatic test_reset_mid_traffic();
    reset_all();
    for (int k = 0; k < 20; k++) for (int s = 0; s < NP; s++) random_packet(s);
    repeat (60) @(posedge clk);
    reset_all();
    if (idle !== {NV{1'b1}} || l_ni_rx_empty !== 1'b1 || m_l_valid !== 1'b0) begin
      $display("ERROR: router not clean after reset");
      errors++;
    end
    for (int k = 0; k < 20; k++) for (int s = 0; s < NP; s++) random_packet(s);
    finish_test("reset_mid_traffic");
  endtask

  // M_RSP heads look ahead on the M_RSP bundle, M_REQ heads on the memory bundle.
  // The neighbour east of (3,3) holds XY as its memory bundle and YX as its M_RSP
  // bundle, so at (4,3) a packet for (6,6) turns E under XY and N under YX, and one
  // for (7,1) turns E under XY and S under YX.
  task automatic test_mrsp_bundle();
    logic [RX_W-1:0] nb;
    logic [2:0] want_req[2] = '{`YNK_PORT_E, `YNK_PORT_E};
    logic [2:0] want_rsp[2] = '{`YNK_PORT_N, `YNK_PORT_S};
    logic [2:0] dest_x[2] = '{3'd6, 3'd7};
    logic [2:0] dest_y[2] = '{3'd6, 3'd1};

    // Give the east neighbour and this router a YX bundle for M_RSP
    reset_all();
    cfg_route[`YNK_RX_MRSP] = yx_bundle(4'b1111);
    nb = nbr_export[`YNK_DIR_E*RX_W+:RX_W];
    nb[`YNK_RX_MRSP] = yx_bundle(4'b1111);
    nbr_export[`YNK_DIR_E*RX_W+:RX_W] = nb;
    #0;
    if (rt_export[`YNK_RX_MRSP] !== yx_bundle(4'b1111)) begin
      $display("ERROR: M_RSP bundle exported as %h", rt_export[`YNK_RX_MRSP]);
      errors++;
    end

    // Send both classes to the same tiles from the west input
    for (int k = 0; k < 2; k++) begin
      send_packet(3, `YNK_CLS_M_REQ, 2, dest_x[k], dest_y[k], 1'b1, 4'd0, 1'b0, `YNK_PORT_E);
      send_packet(3, `YNK_CLS_M_RSP, 3, dest_x[k], dest_y[k], 1'b0, 4'd0, 1'b0, `YNK_PORT_E);
      if (exp_q[`YNK_PORT_E][`YNK_CLS_M_REQ][3][2*k][`YNK_RF_LA_PORT] !== want_req[k] ||
          exp_q[`YNK_PORT_E][`YNK_CLS_M_RSP][3][3*k][`YNK_RF_LA_PORT] !== want_rsp[k]) begin
        $display("ERROR: reference lookahead for (%0d,%0d) disagrees with the hand calculation",
                 dest_x[k], dest_y[k]);
        errors++;
      end
    end
    finish_test("mrsp_bundle_lookahead");

    // Clear E in the own M_RSP bundle only: M_RSP is dropped, M_REQ still leaves
    reset_all();
    cfg_route[`YNK_RX_MRSP] = yx_bundle(4'b1101);
    send_packet(3, `YNK_CLS_M_REQ, 1, 3'd6, 3'd6, 1'b1, 4'd0, 1'b0, `YNK_PORT_E);
    send_packet(3, `YNK_CLS_M_RSP, 2, 3'd6, 3'd6, 1'b0, 4'd0, 1'b0, `YNK_PORT_E);
    if (exp_events[`YNK_EVT_CONN_DROP] != 1 ||
        exp_q[`YNK_PORT_E][`YNK_CLS_M_RSP][3].size() != 0 ||
        exp_q[`YNK_PORT_E][`YNK_CLS_M_REQ][3].size() != 1) begin
      $display("ERROR: reference does not drop M_RSP on its own clear C bit");
      errors++;
    end
    finish_test("mrsp_bundle_own_conn");
    configure_default();
  endtask

  // Tree routing around (3,3), number 10 with its parent to the south:
  //   (3,4) number 11, (4,3) number 16, (2,3) number 20 are its children,
  //   (3,2) number 5 holds 10..22 behind N, 6..9 behind W and 23..30 behind E.
  task automatic configure_tree(input bit root_south = 1'b0);
    logic [RX_W-1:0] base;
    base = make_export(4'd0, 1'b1, 4'b1111, 4'b1111);
    cfg_route = with_tree(base, 1'b1, `YNK_PORT_S, 6'd10,
                          {span(20, 22), NO_SPAN, span(16, 19), span(11, 15)});
    nbr_export[`YNK_DIR_N*RX_W+:RX_W] = with_tree(
        base, 1'b1, `YNK_PORT_S, 6'd11, {NO_SPAN, NO_SPAN, span(14, 15), span(12, 13)});
    nbr_export[`YNK_DIR_E*RX_W+:RX_W] = with_tree(
        base, 1'b1, `YNK_PORT_W, 6'd16, {NO_SPAN, NO_SPAN, span(17, 18), span(19, 19)});
    nbr_export[`YNK_DIR_S*RX_W+:RX_W] = with_tree(
        base, 1'b1, root_south ? `YNK_PORT_NONE : `YNK_PORT_S, 6'd5,
        {span(6, 9), NO_SPAN, span(23, 30), span(10, 22)});
    nbr_export[`YNK_DIR_W*RX_W+:RX_W] = with_tree(
        base, 1'b1, `YNK_PORT_E, 6'd20, {span(22, 22), NO_SPAN, NO_SPAN, span(21, 21)});
  endtask

  // Port of this router for a tree number, from the reference
  function automatic logic [3:0] tree_here(input logic [5:0] n);
    logic [14:0] dom;
    dom = cfg_route[`YNK_RX_DOM];
    return ref_tree(n, cfg_route, dom[3:0]);
  endfunction

  // One tree-routed unicast from src to number n, skipped where the tree would U-turn
  task automatic tree_packet(input int src, input logic [5:0] n, input int cls, input int len,
                             input bit own_coords = 1'b0);
    logic [3:0] here;
    logic [2:0] dx, dy;
    here = tree_here(n);
    if (!here[3] || here[2:0] == src || (src == PL && here[2:0] == PL && !own_coords)) return;
    dx = (n == cfg_route[63:58] || own_coords) ? OWN_X : 3'(n % 8);
    dy = (n == cfg_route[63:58] || own_coords) ? OWN_Y : 3'd7;
    send_packet(src, cls, len, dx, dy, 1'b0, 4'd0, 1'b0, here[2:0], OWN_X, OWN_Y, 1'b1, n);
  endtask

  // Every number from every input, both unicast classes
  task automatic test_tree_routes();
    int sent;
    reset_all();
    configure_tree();
    for (int n = 0; n < 42; n++) begin
      for (int src = 0; src <= PL; src++) begin
        tree_packet(src, 6'(n), (n + src) % 2 ? `YNK_CLS_C_RSP : `YNK_CLS_C_REQ, 1 + (n + src) % 3);
      end
    end

    // Hand-computed lookaheads: into the E range, up through the parent, down at S
    sent = exp_q[`YNK_PORT_E][`YNK_CLS_C_REQ][`YNK_PORT_N].size();
    send_packet(`YNK_PORT_N, `YNK_CLS_C_REQ, 1, 3'd6, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E, OWN_X,
                OWN_Y, 1'b1, 6'd19);
    send_packet(`YNK_PORT_N, `YNK_CLS_C_REQ, 1, 3'd0, 3'd0, 1'b0, 4'd0, 1'b0, `YNK_PORT_S, OWN_X,
                OWN_Y, 1'b1, 6'd40);
    send_packet(`YNK_PORT_N, `YNK_CLS_C_REQ, 1, 3'd0, 3'd0, 1'b0, 4'd0, 1'b0, `YNK_PORT_S, OWN_X,
                OWN_Y, 1'b1, 6'd7);
    if (exp_q[`YNK_PORT_E][`YNK_CLS_C_REQ][`YNK_PORT_N][sent][`YNK_RF_LA_PORT] !== `YNK_PORT_N ||
        exp_q[`YNK_PORT_S][`YNK_CLS_C_REQ][`YNK_PORT_N][$-1][`YNK_RF_LA_PORT] !== `YNK_PORT_S ||
        exp_q[`YNK_PORT_S][`YNK_CLS_C_REQ][`YNK_PORT_N][$][`YNK_RF_LA_PORT] !== `YNK_PORT_W) begin
      $display("ERROR: reference tree lookahead disagrees with the hand calculation");
      errors++;
    end
    finish_test("tree_ranges_parent_and_eject");
    configure_default();
  endtask

  // A head for the own number ejects only with the own coordinates, else DEST_DROP
  task automatic test_tree_dest();
    reset_all();
    configure_tree();
    for (int src = 0; src <= PL; src++) begin
      send_packet(src, `YNK_CLS_C_REQ, 3, 3'd3, 3'd4, 1'b0, 4'd0, 1'b0, `YNK_PORT_L, OWN_X, OWN_Y,
                  1'b1, 6'd10);
      send_packet(src, `YNK_CLS_C_RSP, 2, OWN_X, OWN_Y, 1'b0, 4'd0, 1'b0, `YNK_PORT_L, OWN_X,
                  OWN_Y, 1'b1, 6'd10);
      send_packet(src, `YNK_CLS_C_RSP, 1, 3'd0, OWN_Y, 1'b0, 4'd0, 1'b0, `YNK_PORT_L, OWN_X, OWN_Y,
                  1'b1, 6'd10);
      send_packet(src, `YNK_CLS_M_REQ, 2, OWN_X, OWN_Y, 1'b0, 4'd0, 1'b0, `YNK_PORT_L, OWN_X,
                  OWN_Y, 1'b1, 6'd33);
    end
    if (exp_events[`YNK_EVT_DEST_DROP] != 10) begin
      $display("ERROR: reference expects %0d DEST_DROP, 10 sent", exp_events[`YNK_EVT_DEST_DROP]);
      errors++;
    end
    finish_test("tree_dest_mismatch_dropped");

    // Under LBDR the same heads eject whatever their coordinates
    configure_default();
    reset_all();
    for (int src = 0; src < NM; src++)
      send_packet(src, `YNK_CLS_C_REQ, 2, 3'd3, 3'd4, 1'b0, 4'd0, 1'b0, `YNK_PORT_L, OWN_X, OWN_Y,
                  1'b1, 6'd10);
    finish_test("tree_dest_lbdr_unchecked");
    configure_default();
  endtask

  // The root drops a number outside every range; corners, partitions and failed links
  task automatic test_tree_corners();
    logic [RX_W-1:0] nb;
    reset_all();
    configure_tree(1'b1);
    for (int k = 0; k < 3; k++) begin
      tree_packet(`YNK_PORT_N, 6'd40, `YNK_CLS_C_REQ, 2);
      tree_packet(`YNK_PORT_E, 6'd2, `YNK_CLS_C_RSP, 1);
      tree_packet(`YNK_PORT_W, 6'd8, `YNK_CLS_C_REQ, 3);
      tree_packet(PL, 6'd27, `YNK_CLS_C_RSP, 2);
    end
    if (exp_events[`YNK_EVT_NOPORT_DROP] != 6) begin
      $display("ERROR: reference expects %0d root drops, 6 sent", exp_events[`YNK_EVT_NOPORT_DROP]);
      errors++;
    end
    finish_test("tree_root_no_range");

    // East child at a partition corner: N link failed there, then another partition
    reset_all();
    configure_tree();
    nb = nbr_export[`YNK_DIR_E*RX_W+:RX_W];
    nb[15+`YNK_DIR_N] = 1'b0;
    nbr_export[`YNK_DIR_E*RX_W+:RX_W] = nb;
    for (int k = 0; k < 3; k++) begin
      tree_packet(`YNK_PORT_W, 6'd19, `YNK_CLS_C_REQ, 2);
      tree_packet(`YNK_PORT_S, 6'd17, `YNK_CLS_C_RSP, 2);
      tree_packet(PL, 6'd16, `YNK_CLS_C_REQ, 1);
      send_packet(PL, `YNK_CLS_M_REQ, 2, 3'd4, 3'd7, 1'b0, 4'd0, 1'b0, `YNK_PORT_E);
    end
    finish_test("tree_corner_child_link_failed");

    reset_all();
    configure_tree();
    nbr_export[`YNK_DIR_E*RX_W+30+:4] = 4'd3;
    cfg_route[15+`YNK_DIR_N] = 1'b0;
    for (int k = 0; k < 3; k++) begin
      tree_packet(`YNK_PORT_W, 6'd18, `YNK_CLS_C_REQ, 2);
      send_packet(`YNK_PORT_S, `YNK_CLS_C_RSP, 3, 3'd3, 3'd6, 1'b0, 4'd0, 1'b0, `YNK_PORT_N, OWN_X,
                  OWN_Y, 1'b1, 6'd13);
      tree_packet(`YNK_PORT_S, 6'd21, `YNK_CLS_C_REQ, 1);
      send_packet(`YNK_PORT_W, `YNK_CLS_M_RSP, 1, 3'd7, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E, 3'd0,
                  3'd3);
    end
    if (exp_events[`YNK_EVT_PART_DROP] != 3 || exp_events[`YNK_EVT_CONN_DROP] != 3) begin
      $display("ERROR: reference expects 3 partition and 3 connectivity drops");
      errors++;
    end
    finish_test("tree_corner_partition_and_own_conn");
    configure_default();
  endtask

  // Tree routing with children below the south ports, root at (3,2) numbered 0:
  //   (3,2) holds 1..4 behind W, 5..17 behind N and 18..21 behind S,
  //   (3,3) number 5 holds 6..8 behind N, 9..12 behind E and 13..17 behind W,
  //   (4,3) number 9 holds 10..11 behind S and 12 behind E,
  //   (3,4) number 6 holds 7 behind N and 8 behind E,
  //   (2,3) number 13 holds 14..15 behind W and 16..17 behind N.
  task automatic configure_tree_south();
    logic [RX_W-1:0] base;
    base = make_export(4'd0, 1'b1, 4'b1111, 4'b1111);
    cfg_route = with_tree(base, 1'b1, `YNK_PORT_S, 6'd5,
                          {span(13, 17), NO_SPAN, span(9, 12), span(6, 8)});
    nbr_export[`YNK_DIR_N*RX_W+:RX_W] = with_tree(
        base, 1'b1, `YNK_PORT_S, 6'd6, {NO_SPAN, NO_SPAN, span(8, 8), span(7, 7)});
    nbr_export[`YNK_DIR_E*RX_W+:RX_W] = with_tree(
        base, 1'b1, `YNK_PORT_W, 6'd9, {NO_SPAN, span(10, 11), span(12, 12), NO_SPAN});
    nbr_export[`YNK_DIR_S*RX_W+:RX_W] = with_tree(
        base, 1'b1, `YNK_PORT_NONE, 6'd0, {span(1, 4), span(18, 21), NO_SPAN, span(5, 17)});
    nbr_export[`YNK_DIR_W*RX_W+:RX_W] = with_tree(
        base, 1'b1, `YNK_PORT_E, 6'd13, {span(14, 15), NO_SPAN, NO_SPAN, span(16, 17)});
  endtask

  // Lookahead of the last packet queued for one output, input and class
  function automatic logic [2:0] last_la(input int o, input int cls, input int src);
    if (exp_q[o][cls][src].size() == 0) return 3'd6;
    return exp_q[o][cls][src][$][`YNK_RF_LA_PORT];
  endfunction

  // Every number from every input, then hand-computed descents through S and W
  task automatic test_tree_south();
    logic [RX_W-1:0] nb;
    logic [2:0] seen[5];
    logic [2:0] want[5] = '{`YNK_PORT_S, `YNK_PORT_S, `YNK_PORT_W, `YNK_PORT_W, `YNK_PORT_L};
    reset_all();
    configure_tree_south();
    for (int n = 0; n < 24; n++) begin
      for (int src = 0; src <= PL; src++) begin
        tree_packet(src, 6'(n), (n + src) % 2 ? `YNK_CLS_C_RSP : `YNK_CLS_C_REQ, 1 + (n + src) % 3);
      end
    end

    // 10 leaves E and descends S at (4,3); 19 climbs S and descends S at the root;
    // 3 climbs S and descends W at the root; 14 leaves W and descends W at (2,3);
    // 0 climbs S and ejects at the root
    send_packet(`YNK_PORT_N, `YNK_CLS_C_REQ, 1, 3'd4, 3'd2, 1'b0, 4'd0, 1'b0, `YNK_PORT_E, OWN_X,
                OWN_Y, 1'b1, 6'd10);
    seen[0] = last_la(`YNK_PORT_E, `YNK_CLS_C_REQ, `YNK_PORT_N);
    send_packet(`YNK_PORT_N, `YNK_CLS_C_REQ, 2, 3'd3, 3'd1, 1'b0, 4'd0, 1'b0, `YNK_PORT_S, OWN_X,
                OWN_Y, 1'b1, 6'd19);
    seen[1] = last_la(`YNK_PORT_S, `YNK_CLS_C_REQ, `YNK_PORT_N);
    send_packet(PL, `YNK_CLS_C_RSP, 1, 3'd2, 3'd2, 1'b0, 4'd0, 1'b0, `YNK_PORT_S, OWN_X, OWN_Y,
                1'b1, 6'd3);
    seen[2] = last_la(`YNK_PORT_S, `YNK_CLS_C_RSP, PL);
    send_packet(`YNK_PORT_E, `YNK_CLS_C_RSP, 3, 3'd1, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_W, OWN_X,
                OWN_Y, 1'b1, 6'd14);
    seen[3] = last_la(`YNK_PORT_W, `YNK_CLS_C_RSP, `YNK_PORT_E);
    send_packet(`YNK_PORT_W, `YNK_CLS_C_REQ, 1, 3'd3, 3'd2, 1'b0, 4'd0, 1'b0, `YNK_PORT_S, OWN_X,
                OWN_Y, 1'b1, 6'd0);
    seen[4] = last_la(`YNK_PORT_S, `YNK_CLS_C_REQ, `YNK_PORT_W);
    foreach (want[k])
      if (seen[k] !== want[k]) begin
        $display("ERROR: reference tree lookahead %0d is %0d, hand calculation %0d", k, seen[k],
                 want[k]);
        errors++;
      end
    finish_test("tree_south_ranges");

    // The S link of (4,3) failed: a head for its S range has no port there
    reset_all();
    configure_tree_south();
    nb = nbr_export[`YNK_DIR_E*RX_W+:RX_W];
    nb[15+`YNK_DIR_S] = 1'b0;
    nbr_export[`YNK_DIR_E*RX_W+:RX_W] = nb;
    for (int k = 0; k < 3; k++) begin
      tree_packet(`YNK_PORT_W, 6'd11, `YNK_CLS_C_REQ, 2);
      tree_packet(PL, 6'd10, `YNK_CLS_C_RSP, 1);
      tree_packet(`YNK_PORT_N, 6'd12, `YNK_CLS_C_REQ, 3);
    end
    if (exp_events[`YNK_EVT_NOPORT_DROP] != 6) begin
      $display("ERROR: reference expects %0d drops below a failed S link, 6 sent",
               exp_events[`YNK_EVT_NOPORT_DROP]);
      errors++;
    end
    finish_test("tree_south_child_link_failed");
    configure_default();
  endtask

  // LBDR, then tree routing, then LBDR again on one router without a reset
  task automatic test_tree_switch();
    reset_all();
    for (int k = 0; k < 10; k++) for (int s = 0; s < NP; s++) random_packet(s);
    while (pending_flits() > 0) @(posedge clk);
    repeat (10) @(posedge clk);
    configure_tree();
    for (int k = 0; k < 40; k++) begin
      tree_packet($urandom_range(0, PL), 6'($urandom_range(0, 41)),
                  $urandom_range(0, 1) ? `YNK_CLS_C_RSP : `YNK_CLS_C_REQ, $urandom_range(1, 3));
    end
    while (pending_flits() > 0) @(posedge clk);
    repeat (10) @(posedge clk);
    configure_default();
    for (int k = 0; k < 10; k++) for (int s = 0; s < NP; s++) random_packet(s);
    finish_test("tree_mode_switch");
  endtask

  // Tree traffic beside memory traffic, slow consumers, fixed seed
  task automatic test_tree_random(input int seed);
    reset_all();
    void'($urandom(seed));
    configure_tree();
    inject_pct = $urandom_range(40, 100);
    drain_pct = $urandom_range(20, 60);
    for (int k = 0; k < 400; k++) begin
      automatic int src = $urandom_range(0, PL);
      if ($urandom_range(0, 2) == 0) begin
        automatic int cls = $urandom_range(0, 1) ? `YNK_CLS_M_RSP : `YNK_CLS_M_REQ;
        automatic logic [2:0] dx = 3'($urandom_range(0, 7));
        automatic logic [2:0] dy = 3'($urandom_range(0, 7));
        automatic logic [2:0] la = la_here(cls, dx, dy, 1'b0);
        if (la != src && la != `YNK_PORT_L) send_packet(src, cls, $urandom_range(1, 3), dx, dy,
                                                        1'b0, 4'd0, 1'b0, la);
      end else begin
        tree_packet(src, 6'($urandom_range(0, 41)),
                    $urandom_range(0, 1) ? `YNK_CLS_C_RSP : `YNK_CLS_C_REQ, $urandom_range(1, 3));
      end
    end
    finish_test($sformatf("tree_random_seed_%0d", seed), 60000);
    configure_default();
  endtask

  // Back-to-back packets of one class and length stream at a flit per cycle
  task automatic test_stream_packets(input int src, input int cls, input int len);
    int n = 20;
    reset_all();
    arm_monitors();
    for (int i = 0; i < n; i++)
      send_packet(src, cls, len, 3'd7, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E);
    repeat (3 * n * len + 40) @(posedge clk);
    if (out_count[1] != n * len || (VC_DEPTH >= 5 && out_gap_max[1] > 1)) begin
      $display("ERROR: %0d-flit stream of class %0d from %0d: %0d flits, largest gap %0d", len,
               cls, src, out_count[1], out_gap_max[1]);
      errors++;
    end
    finish_test($sformatf("stream_%0d_flit_class_%0d_from_%0d", len, cls, src));
  endtask

  // A packet dropped at the partition boundary, then at once more heads to the same port
  task automatic test_drop_then_head();
    reset_all();
    nbr_export[1*RX_W+30+:4] = 4'd1;
    for (int k = 0; k < 4; k++) begin
      for (int s = 3; s <= PL; s += PL - 3) begin
        send_packet(s, `YNK_CLS_C_REQ, 3, 3'd7, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E);
        send_packet(s, `YNK_CLS_C_REQ, 3, 3'd3, 3'd7, 1'b0, 4'd0, 1'b0, `YNK_PORT_N);
        send_packet(s, `YNK_CLS_M_REQ, 3, 3'd7, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E);
        send_packet(s, `YNK_CLS_C_REQ, 1, 3'd7, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E);
      end
    end
    finish_test("partition_drop_then_head");
    configure_default();
  endtask

  // A lone flit from W fails its CRC on arrival and is replayed
  task automatic test_crc_lone_flit();
    reset_all();
    for (int k = 0; k < 4; k++) begin
      send_packet(3, `YNK_CLS_C_RSP, 1, 3'd7, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E);
      fork
        begin
          do @(negedge clk);
          while (!(up_link[3*LF_W+`YNK_LF_VALID] && !up_link[3*LF_W+`YNK_LF_HB]));
          in_error[3*LF_W+`YNK_LF_RF_LSB+40] = 1'b1;
          injected_errors++;
          @(negedge clk);
          in_error = '0;
        end
      join
      repeat (40) @(posedge clk);
    end
    finish_test("crc_error_lone_flit");
  endtask

  // Crossing broadcasts while copies wait for slow ports
  task automatic test_broadcast_stalled_copies();
    reset_all();
    drain_pct = 8;
    for (int k = 0; k < 12; k++) begin
      send_packet(3, `YNK_CLS_C_SNP, 3, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd0, 3'd0, 3'd3);
      send_packet(1, `YNK_CLS_C_SNP, 3, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd0, 3'd7, 3'd3);
      send_packet(PL, `YNK_CLS_C_SNP, 2, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd0, OWN_X, OWN_Y);
      send_packet(0, `YNK_CLS_C_SNP, 1, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd0, 3'd3, 3'd7);
    end
    finish_test("broadcast_stalled_copies", 40000);
  endtask

  // Acks from L must pass a snoop head from L that waits for port N. The
  // first snoop leaves N fewer credits than a whole packet, and N is not
  // drained, so the second snoop cannot acquire its set.
  task automatic test_ack_behind_snoop();
    localparam int PKT = (VC_DEPTH < 3) ? VC_DEPTH : 3;
    localparam int NUM_ACKS = 60;
    int first_len;
    int waited;
    reset_all();
    first_len = VC_DEPTH - PKT + 1;
    drain_hold[`YNK_PORT_N] = 1'b1;
    arm_monitors();

    // Queue both snoops, then the acks behind them
    send_packet(PL, `YNK_CLS_C_SNP, first_len, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd0);
    send_packet(PL, `YNK_CLS_C_SNP, 1, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd0);
    for (int k = 0; k < NUM_ACKS; k++) begin
      send_packet(PL, `YNK_CLS_C_RSP, 1, 3'd7, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E);
    end

    // Count the acks on E while N is held
    waited = 0;
    while (out_count[`YNK_PORT_E] < first_len + NUM_ACKS && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    $display("  %0d of %0d acks left on E in %0d cycles with the snoop head waiting",
             out_count[`YNK_PORT_E] - first_len, NUM_ACKS, waited);
    if (waited > 4 * NUM_ACKS) begin
      $display("ERROR %0d: acks held behind a snoop head that cannot acquire", cycle);
      errors++;
    end

    // Release N and let the snoop go
    drain_hold = '0;
    finish_test("ack_behind_blocked_snoop", 20000);
  endtask

  // A snoop whose packet is all in its VC sends its copies on the ports that
  // have room while port N has fewer credits than a packet
  task automatic test_snoop_branches();
    localparam int PKT = (VC_DEPTH < 3) ? VC_DEPTH : 3;
    int first_len;
    int waited;
    bit sent;
    reset_all();
    first_len = VC_DEPTH - PKT + 1;
    drain_hold[`YNK_PORT_N] = 1'b1;
    arm_monitors();

    // Fill N, then send a whole-packet snoop behind the first one
    send_packet(PL, `YNK_CLS_C_SNP, first_len, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd0);
    send_packet(PL, `YNK_CLS_C_SNP, PKT, 3'd0, 3'd0, 1'b0, 4'd0, 1'b1, 3'd0);

    // Wait for the E, S and W copies while N is held
    waited = 0;
    sent = 0;
    while (!sent && waited < 200) begin
      @(posedge clk);
      waited++;
      sent = out_count[`YNK_PORT_E] == first_len + PKT && out_count[`YNK_PORT_S] == first_len + PKT &&
          out_count[`YNK_PORT_W] == first_len + PKT;
    end
    $display("  E, S and W copies %0s in %0d cycles with N held", sent ? "sent" : "not sent", waited);
    if (!sent) begin
      $display("ERROR %0d: snoop branches waited for the held port", cycle);
      errors++;
    end
    if (out_count[`YNK_PORT_N] != first_len) begin
      $display("ERROR %0d: %0d flits on N, expected %0d", cycle, out_count[`YNK_PORT_N], first_len);
      errors++;
    end

    // Release N and let the last branch go
    drain_hold = '0;
    finish_test("snoop_branches_pass_held_port", 20000);
  endtask

  // Sustained load on E through a long run of damaged flits and replays. The
  // error threshold is raised so that the link stays up.
  task automatic test_nack_episode_load();
    reset_all();
    cfg_link[`YNK_LC_ERR_THRESH] = 8'd255;
    for (int k = 0; k < 30; k++) begin
      send_packet(3, `YNK_CLS_M_REQ, 3, 3'd7, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E);
      send_packet(PL, `YNK_CLS_C_REQ, 3, 3'd7, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E);
      send_packet(2, `YNK_CLS_M_RSP, 1, 3'd7, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E);
    end
    fork
      begin
        int count = 0;
        while (pending_flits() > 0 && count < 400) begin
          @(posedge clk);
          count++;
          out_error <= '0;
          if (count % 9 == 0) begin
            out_error[1*LF_W+`YNK_LF_RF_LSB+7] <= 1'b1;
            injected_errors++;
          end
        end
        out_error <= '0;
      end
    join_none
    finish_test("nack_episode_sustained_load", 40000);
    if (link_failed != 0) begin
      $display("ERROR: link failed during the nack episode (%b)", link_failed);
      errors++;
      failed++;
    end
    cfg_link[`YNK_LC_ERR_THRESH] = 8'd8;
  endtask

  // Stamp of an M_REQ head injected the given number of ticks ago
  function automatic int stamp_aged(input int ticks);
    return ((net_cycles >> `YNK_TICK_SHIFT) - ticks) & ((1 << `YNK_STAMP_W) - 1);
  endfunction

  // M_REQ heads from N, L and W meet at E after its credits are used up. Heads
  // of different grades must leave oldest first, and heads of one grade in turn.
  task automatic test_mreq_age(input bit equal);
    localparam int PER_SOURCE = (VC_DEPTH < 3) ? VC_DEPTH : 3;
    int sources[3] = '{0, PL, 3};
    int ages[3];
    int order[$];
    int waited;
    string name;
    name = equal ? "mreq_equal_grades_in_turn" : "mreq_older_heads_first";
    reset_all();
    cfg_link[`YNK_LC_AGE_LIMIT] = 8'd255;
    drain_hold[`YNK_PORT_E] = 1'b1;

    // Use up the credits of E with packets from M
    for (int k = 0; k < VC_DEPTH; k++) begin
      send_packet(PM, `YNK_CLS_M_REQ, 1, 3'd7, 3'd3, 1'b1, 4'd0, 1'b0, `YNK_PORT_E, OWN_X, OWN_Y,
                  1'b1, 6'd0, stamp_aged(0));
    end
    repeat (30) @(posedge clk);
    head_log[`YNK_PORT_E].delete();

    // Queue heads 40, 4 and 0 ticks old, or all 40 ticks old
    ages = equal ? '{40, 40, 40} : '{40, 4, 0};
    for (int k = 0; k < PER_SOURCE; k++) begin
      for (int s = 0; s < 3; s++) begin
        send_packet(sources[s], `YNK_CLS_M_REQ, 1, 3'd7, 3'd3, 1'b1, 4'd0, 1'b0, `YNK_PORT_E,
                    OWN_X, OWN_Y, 1'b1, 6'd0, stamp_aged(ages[s]));
      end
    end
    repeat (40) @(posedge clk);
    if (head_log[`YNK_PORT_E].size() != 0) begin
      $display("ERROR %0d: %0d heads left E without a credit", cycle, head_log[`YNK_PORT_E].size());
      errors++;
    end

    // Release E and read the order of the heads
    drain_hold = '0;
    waited = 0;
    while (pending_flits() > 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    order = head_log[`YNK_PORT_E];
    $display("  heads on E by input: %p", order);
    if (order.size() != 3 * PER_SOURCE) begin
      $display("ERROR: %0d heads seen on E, %0d expected", order.size(), 3 * PER_SOURCE);
      errors++;
    end else if (!equal) begin
      for (int i = 0; i < 3 * PER_SOURCE; i++) begin
        if (order[i] != sources[i/PER_SOURCE]) begin
          $display("ERROR: head %0d on E came from input %0d, input %0d expected", i, order[i],
                   sources[i/PER_SOURCE]);
          errors++;
        end
      end
    end else begin
      for (int round = 0; round < PER_SOURCE; round++) begin
        int seen[int];
        for (int i = 0; i < 3; i++) seen[order[3*round+i]] = 1;
        if (seen.size() != 3) begin
          $display("ERROR: round %0d on E served inputs %0d, %0d and %0d, not each of N, L and W once",
                   round, order[3*round], order[3*round+1], order[3*round+2]);
          errors++;
        end
      end
    end
    cfg_link[`YNK_LC_AGE_LIMIT] = 8'd64;
    finish_test(name);
  endtask

  // Flits of other classes on E ahead of each M_RSP flit, counted from the
  // start of the watch for the first one
  bit rsp_watch = 1'b0;
  int rsp_seen = 0;
  int rsp_gap = 0;
  int rsp_gap_max = 0;
  always @(posedge clk) begin
    if (rsp_watch && arrive_now[`YNK_PORT_E]) begin
      if (arrive_flit[`YNK_PORT_E][`YNK_RF_CLS] == `YNK_CLS_M_RSP) begin
        if (rsp_gap > rsp_gap_max) rsp_gap_max = rsp_gap;
        rsp_gap = 0;
        rsp_seen++;
      end else begin
        rsp_gap++;
      end
    end
  end

  // Old single-flit M_REQ packets from N, S, W and L and single-flit responses
  // from M all leave by E. A single flit never holds the output VC, so every
  // request head stays eligible. A response head may wait for the age limit,
  // and then for at most one packet of every other input in round-robin order.
  task automatic test_mrsp_behind_old_requests();
    localparam int AGE_LIMIT = 16;
    localparam int REQUEST_FLITS = 1;
    localparam int REQUESTS = 60;
    localparam int RESPONSES = 20;
    int sources[4] = '{0, 2, 3, PL};
    int bound;
    reset_all();
    cfg_link[`YNK_LC_AGE_LIMIT] = 8'(AGE_LIMIT);
    bound = AGE_LIMIT + $size(sources) * REQUEST_FLITS;
    rsp_seen = 0;
    rsp_gap = 0;
    rsp_gap_max = 0;
    rsp_watch = 1'b1;

    // Queue the requests 40 ticks old and the responses
    for (int k = 0; k < REQUESTS; k++) begin
      foreach (sources[s]) begin
        send_packet(sources[s], `YNK_CLS_M_REQ, REQUEST_FLITS, 3'd7, 3'd3, 1'b1, 4'd0, 1'b0,
                    `YNK_PORT_E, OWN_X, OWN_Y, 1'b1, 6'd0, stamp_aged(40));
      end
    end
    for (int k = 0; k < RESPONSES; k++) begin
      send_packet(PM, `YNK_CLS_M_RSP, 1, 3'd7, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E);
    end

    // Wait for the responses and check the longest gap
    while (rsp_seen < RESPONSES && pending_flits() > 0) @(posedge clk);
    rsp_watch = 1'b0;
    $display("  %0d responses on E, at most %0d other flits ahead of one, bound %0d", rsp_seen,
             rsp_gap_max, bound);
    if (rsp_seen != RESPONSES || rsp_gap_max > bound) begin
      $display("ERROR: a response head waited for %0d grants on E, bound %0d", rsp_gap_max, bound);
      errors++;
    end
    cfg_link[`YNK_LC_AGE_LIMIT] = 8'd64;
    finish_test("mrsp_behind_old_requests");
  endtask

  // Snoop lengths: a whole snoop fits its VC, a filler leaves less room than one
  localparam int SNOOP_LEN = (VC_DEPTH < 3) ? VC_DEPTH : 3;
  localparam int FILL_LEN = VC_DEPTH - SNOOP_LEN + 1;

  function automatic string port_name(input int port);
    case (port)
      `YNK_PORT_N: return "N";
      `YNK_PORT_E: return "E";
      `YNK_PORT_S: return "S";
      `YNK_PORT_W: return "W";
      PL: return "L";
      default: return "M";
    endcase
  endfunction

  // Report the snoop length where a three-flit snoop would not fit its VC
  task automatic note_snoop_length();
    if (VC_DEPTH < 3)
      $display("  VC_DEPTH %0d: snoops of %0d flits, which fit their VCs whole", VC_DEPTH,
               SNOOP_LEN);
  endtask

  // Stamp of a head sent the given number of ticks ago, and the age of a stamp now
  function automatic int tick_stamp(input int ticks);
    return (int'(net_tick) - ticks) & ((1 << `YNK_STAMP_W) - 1);
  endfunction

  function automatic int stamp_age(input int stamp);
    return (int'(net_tick) - stamp) & ((1 << `YNK_STAMP_W) - 1);
  endfunction

  // Queue a snoop from one input, sourced by the neighbour on that side
  task automatic send_snoop(input int src, input int len, input int stamp);
    logic [2:0] sx;
    logic [2:0] sy;
    sx = (src < NM) ? nbr_x(src) : OWN_X;
    sy = (src < NM) ? nbr_y(src) : OWN_Y;
    send_packet(src, `YNK_CLS_C_SNP, len, sx, sy, 1'b0, 4'd0, 1'b1, 3'd0, sx, sy, 1'b1, 6'd0,
                stamp);
  endtask

  // Wait until at most the given number of flits of one stream are due at an output
  task automatic wait_due(input int o, input int cls, input int src, input int left,
                          input int limit, output int waited);
    waited = 0;
    while (exp_q[o][cls][src].size() > left && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic wait_drained(input int limit);
    int waited = 0;
    while (pending_flits() > 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic check_heads(input string what, input int got[$], input int want[$]);
    string got_text = "";
    string want_text = "";
    bit same;
    foreach (got[i]) got_text = {got_text, " ", port_name(got[i])};
    foreach (want[i]) want_text = {want_text, " ", port_name(want[i])};
    $display("  %s:%s, expected%s", what, got_text, want_text);
    same = got.size() == want.size();
    foreach (want[i]) if (same && got[i] != want[i]) same = 1'b0;
    if (!same) begin
      $display("ERROR %0d: %s out of order", cycle, what);
      errors++;
    end
  endtask

  // Use up the snoop credits of every output. The filler from L takes the mesh
  // ports, and the one from E then takes L and waits for the mesh ports.
  task automatic fill_snoop_ports();
    int waited;
    drain_hold = '1;
    send_snoop(PL, FILL_LEN, tick_stamp(0));
    for (int o = 0; o < NM; o++) wait_due(o, `YNK_CLS_C_SNP, PL, 0, 200, waited);
    send_snoop(`YNK_PORT_E, FILL_LEN, tick_stamp(0));
    wait_due(PL, `YNK_CLS_C_SNP, `YNK_PORT_E, 0, 200, waited);
  endtask

  // Free E alone while the heads wait, and compare the order of its snoop heads
  task automatic release_east(input int sources[$], input int want[$], input string what);
    int waited;
    head_log[`YNK_PORT_E].delete();
    drain_hold[`YNK_PORT_E] = 1'b0;
    foreach (sources[i]) wait_due(`YNK_PORT_E, `YNK_CLS_C_SNP, sources[i], 0, 400, waited);
    check_heads(what, head_log[`YNK_PORT_E], want);
    drain_hold = '0;
    wait_drained(4000);
  endtask

  // Snoop heads of different ages wait behind full ports, then E gets room
  task automatic snoop_age_round(input int sources[$], input int ages[$]);
    int want[$];
    bit taken[$];
    int best;
    int start_received;
    string what;
    fill_snoop_ports();
    start_received = received;
    foreach (sources[i]) send_snoop(sources[i], SNOOP_LEN, tick_stamp(ages[i]));
    repeat (40) @(posedge clk);
    if (received != start_received) begin
      $display("ERROR %0d: %0d snoop flits left without room", cycle, received - start_received);
      errors++;
    end

    // Order the inputs oldest first
    what = "heads on E, ages";
    foreach (sources[i]) begin
      taken.push_back(1'b0);
      what = {what, $sformatf(" %s %0d", port_name(sources[i]), ages[i])};
    end
    repeat (sources.size()) begin
      best = -1;
      foreach (sources[i]) if (!taken[i] && (best < 0 || ages[i] > ages[best])) best = i;
      taken[best] = 1'b1;
      want.push_back(sources[best]);
    end
    release_east(sources, want, what);
  endtask

  task automatic test_snoop_age_oldest();
    reset_all();
    note_snoop_length();
    snoop_age_round('{`YNK_PORT_N, `YNK_PORT_S, `YNK_PORT_W, PL}, '{12, 3, 40, 25});
    snoop_age_round('{`YNK_PORT_N, `YNK_PORT_S, `YNK_PORT_W, PL}, '{40, 25, 3, 12});
    finish_test("snoop_age_oldest");
  endtask

  // Equal stamps take E in the order of the last acquisitions. Every set is E
  // alone here (tree port E, tile not a member), so the order on E is the
  // order of all acquisitions.
  task automatic test_snoop_age_tie();
    localparam int ROUNDS = 3;
    int primed[$] = '{`YNK_PORT_S, PL, `YNK_PORT_N, `YNK_PORT_W};
    int queued[$] = '{`YNK_PORT_N, `YNK_PORT_W, `YNK_PORT_S, PL};
    int want[$];
    int stamp;
    int waited;
    reset_all();
    note_snoop_length();
    cfg_route[`YNK_RX_TREE] = 4'b0010;
    cfg_route[`YNK_RX_MEMBER] = 1'b0;

    // Acquire E once from each input in turn, the last one using up its credits
    foreach (primed[i]) begin
      if (i == primed.size() - 1) drain_hold[`YNK_PORT_E] = 1'b1;
      send_snoop(primed[i], (i == primed.size() - 1) ? FILL_LEN : SNOOP_LEN, tick_stamp(5));
      wait_due(`YNK_PORT_E, `YNK_CLS_C_SNP, primed[i], 0, 300, waited);
    end

    // Queue rounds of equal stamps, then free E
    stamp = tick_stamp(5);
    for (int round = 0; round < ROUNDS; round++) begin
      foreach (queued[i]) send_snoop(queued[i], SNOOP_LEN, stamp);
      foreach (primed[i]) want.push_back(primed[i]);
    end
    repeat (40) @(posedge clk);
    head_log[`YNK_PORT_E].delete();
    drain_hold = '0;
    wait_drained(4000);
    check_heads($sformatf("heads on E, %0d rounds of equal stamps after S, L, N, W", ROUNDS),
                head_log[`YNK_PORT_E], want);
    finish_test("snoop_age_tie");
    configure_default();
  endtask

  // A head stalled past the wrap of its stamp reads young, and still takes E
  // once no older head asks
  task automatic test_snoop_age_wrap();
    localparam int WRAP_TICKS = 1 << `YNK_STAMP_W;
    localparam int WRAPPED_AGE = 3;
    int stamp;
    int start;
    int start_received;
    reset_all();
    note_snoop_length();
    fill_snoop_ports();
    start_received = received;
    stamp = tick_stamp(0);
    send_snoop(`YNK_PORT_W, SNOOP_LEN, stamp);

    // Stall the head from W for more than the stamp range
    start = cycle;
    repeat (WRAP_TICKS << `YNK_TICK_SHIFT) @(posedge clk);
    while (stamp_age(stamp) != WRAPPED_AGE) @(posedge clk);
    $display("  head from W stalled %0d cycles, its stamp reads %0d ticks old", cycle - start,
             stamp_age(stamp));
    if (received != start_received) begin
      $display("ERROR %0d: %0d snoop flits left without room", cycle, received - start_received);
      errors++;
    end

    // Queue heads 20, 10 and 0 ticks old and free E
    send_snoop(`YNK_PORT_N, SNOOP_LEN, tick_stamp(20));
    send_snoop(PL, SNOOP_LEN, tick_stamp(10));
    send_snoop(`YNK_PORT_S, SNOOP_LEN, tick_stamp(0));
    repeat (40) @(posedge clk);
    release_east('{`YNK_PORT_N, PL, `YNK_PORT_W, `YNK_PORT_S},
                 '{`YNK_PORT_N, PL, `YNK_PORT_W, `YNK_PORT_S},
                 "heads on E, ages N 20, L 10, W wrapped to 3, S 0");
    finish_test("snoop_age_wrap");
  endtask

  // Old heads that cannot take a port never hold back young heads that can
  task automatic test_snoop_age_blocked();
    flit_t held[$];
    int waited;
    reset_all();
    note_snoop_length();

    // Stand in for the neighbour on N, whose snoop VC stays full until the
    // young head from N has left this router (the tree edge of two routers)
    drain_hold[`YNK_PORT_N] = 1'b1;
    send_snoop(PL, FILL_LEN, tick_stamp(0));
    wait_due(`YNK_PORT_N, `YNK_CLS_C_SNP, PL, 0, 200, waited);

    // Send an old snoop from W, which takes E, S and L and waits for N
    send_snoop(`YNK_PORT_W, SNOOP_LEN, tick_stamp(40));
    wait_due(`YNK_PORT_E, `YNK_CLS_C_SNP, `YNK_PORT_W, 0, 200, waited);
    wait_due(`YNK_PORT_S, `YNK_CLS_C_SNP, `YNK_PORT_W, 0, 200, waited);
    wait_due(PL, `YNK_CLS_C_SNP, `YNK_PORT_W, 0, 200, waited);

    // Send a young snoop from N and wait for it to leave its VC
    send_snoop(`YNK_PORT_N, SNOOP_LEN, tick_stamp(1));
    waited = 0;
    while ((src_q[`YNK_PORT_N].size() > 0 || credit[`YNK_PORT_N][`YNK_CLS_C_SNP] != VC_DEPTH ||
            exp_q[`YNK_PORT_E][`YNK_CLS_C_SNP][`YNK_PORT_N].size() > 0 ||
            exp_q[`YNK_PORT_S][`YNK_CLS_C_SNP][`YNK_PORT_N].size() > 0 ||
            exp_q[`YNK_PORT_W][`YNK_CLS_C_SNP][`YNK_PORT_N].size() > 0 ||
            exp_q[PL][`YNK_CLS_C_SNP][`YNK_PORT_N].size() > 0) && waited < 300) begin
      @(posedge clk);
      waited++;
    end
    $display("  no credits: young head from N left in %0d cycles, old head from W waiting for N",
             waited);
    if (waited >= 300) begin
      $display("ERROR %0d: young snoop from N held behind the old head from W", cycle);
      errors++;
    end
    if (exp_q[`YNK_PORT_N][`YNK_CLS_C_SNP][`YNK_PORT_W].size() != SNOOP_LEN) begin
      $display("ERROR %0d: old snoop from W sent on N without room", cycle);
      errors++;
    end
    drain_hold = '0;
    wait_drained(2000);

    // Let a snoop from S own N, E, W and L while its body waits upstream
    send_snoop(`YNK_PORT_S, 3, tick_stamp(0));
    while (src_q[`YNK_PORT_S].size() > 1) held.push_front(src_q[`YNK_PORT_S].pop_back());
    wait_due(`YNK_PORT_N, `YNK_CLS_C_SNP, `YNK_PORT_S, 2, 200, waited);
    wait_due(`YNK_PORT_E, `YNK_CLS_C_SNP, `YNK_PORT_S, 2, 200, waited);
    wait_due(`YNK_PORT_W, `YNK_CLS_C_SNP, `YNK_PORT_S, 2, 200, waited);
    wait_due(PL, `YNK_CLS_C_SNP, `YNK_PORT_S, 2, 200, waited);

    // Send an old snoop from W, which can take S alone, then a young one from L
    send_snoop(`YNK_PORT_W, SNOOP_LEN, tick_stamp(40));
    wait_due(`YNK_PORT_S, `YNK_CLS_C_SNP, `YNK_PORT_W, 0, 200, waited);
    send_snoop(PL, SNOOP_LEN, tick_stamp(0));
    wait_due(`YNK_PORT_S, `YNK_CLS_C_SNP, PL, 0, 300, waited);
    $display("  owned VCs: young head from L sent S in %0d cycles, old head from W waiting",
             waited);
    if (exp_q[`YNK_PORT_S][`YNK_CLS_C_SNP][PL].size() != 0) begin
      $display("ERROR %0d: young snoop from L held behind the old head from W", cycle);
      errors++;
    end
    if (exp_q[`YNK_PORT_E][`YNK_CLS_C_SNP][`YNK_PORT_W].size() != SNOOP_LEN) begin
      $display("ERROR %0d: old snoop from W sent on E while E was owned", cycle);
      errors++;
    end

    // Release the body and let both heads finish
    foreach (held[i]) src_q[`YNK_PORT_S].push_back(held[i]);
    finish_test("snoop_age_blocked");
  endtask

  // A split snoop followed at once by another on the same input. Tree ports
  // E and W, so a snoop from W goes to E and L.
  task automatic test_snoop_split_back_to_back();
    int waited;
    int due;
    int held_flits;
    reset_all();
    note_snoop_length();
    cfg_route[`YNK_RX_TREE] = 4'b1010;

    // Use up the snoop credits of L with a snoop from E
    drain_hold[PL] = 1'b1;
    send_snoop(`YNK_PORT_E, FILL_LEN, tick_stamp(0));
    wait_due(PL, `YNK_CLS_C_SNP, `YNK_PORT_E, 0, 200, waited);

    // Send two snoops from W back to back, the first splits into E now and L later
    send_snoop(`YNK_PORT_W, SNOOP_LEN, tick_stamp(0));
    send_snoop(`YNK_PORT_W, SNOOP_LEN, tick_stamp(0));
    repeat (150) @(posedge clk);
    due = exp_q[`YNK_PORT_E][`YNK_CLS_C_SNP][`YNK_PORT_W].size();
    held_flits = (2 * SNOOP_LEN < VC_DEPTH) ? 2 * SNOOP_LEN : VC_DEPTH;
    $display("  L full: %0d of %0d flits sent on E, %0d credits and %0d flits upstream of W",
             2 * SNOOP_LEN - due, 2 * SNOOP_LEN, credit[`YNK_PORT_W][`YNK_CLS_C_SNP],
             src_q[`YNK_PORT_W].size());
    if (due != SNOOP_LEN) begin
      $display("ERROR %0d: E carried %0d flits, the first snoop alone expected", cycle,
               2 * SNOOP_LEN - due);
      errors++;
    end
    if (credit[`YNK_PORT_W][`YNK_CLS_C_SNP] != VC_DEPTH - held_flits) begin
      $display("ERROR %0d: W holds %0d snoop credits while its VC is full", cycle,
               credit[`YNK_PORT_W][`YNK_CLS_C_SNP]);
      errors++;
    end
    drain_hold = '0;
    finish_test("snoop_split_back_to_back");
    configure_default();
  endtask

  // Set up a split snoop from W with one port still to do. Memory requests
  // from S win E, so the copy on E moves one flit per starvation period.
  task automatic split_under_way(input int waiting);
    int waited;
    drain_hold[waiting] = 1'b1;
    send_snoop(PL, FILL_LEN, tick_stamp(0));
    wait_due(waiting, `YNK_CLS_C_SNP, PL, 0, 200, waited);
    cfg_link[`YNK_LC_STARVE_LIMIT] = 8'd255;
    for (int k = 0; k < 1500; k++)
      send_packet(`YNK_PORT_S, `YNK_CLS_M_REQ, 1, 3'd7, 3'd3, 1'b1, 4'd0, 1'b0, `YNK_PORT_E);
    repeat (10) @(posedge clk);
    send_snoop(`YNK_PORT_W, SNOOP_LEN, tick_stamp(0));
    wait_due(`YNK_PORT_E, `YNK_CLS_C_SNP, `YNK_PORT_W, SNOOP_LEN - 1, 800, waited);
  endtask

  // Fail one link and stop checking it. The copy on E must still be under way
  // when the router sees the failure, or the case was not reached. At two
  // credits per VC the memory streams cannot hold E, so there it may have ended.
  task automatic fail_link_mid_copy(input int port);
    int waited = 0;
    int due;
    nbr_fail[port] <= 1'b1;
    while (!link_failed[port] && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    due = exp_q[`YNK_PORT_E][`YNK_CLS_C_SNP][`YNK_PORT_W].size();
    port_unchecked[port] = 1'b1;
    for (int v = 0; v < NV; v++) for (int s = 0; s < NP; s++) exp_q[port][v][s].delete();
    $display("  link %s failed after %0d cycles, %0d of %0d flits of the copy on E sent",
             port_name(port), waited, SNOOP_LEN - due, SNOOP_LEN);
    if (due == 0 && VC_DEPTH < 3) begin
      $display("  VC_DEPTH %0d: the memory streams fill only part of E, so the copy on E ended",
               VC_DEPTH);
      $display("  before the failure was seen, and this round checks a failure after the group");
    end else if (due == 0 || due == SNOOP_LEN) begin
      $display("ERROR %0d: the copy on E was not under way at the failure", cycle);
      errors++;
    end
    repeat (20) @(posedge clk);
    if (!link_failed[port] || got_events[`YNK_EVT_LINK_FAIL] != 1) begin
      $display("ERROR %0d: link %s not failed (%b, %0d events)", cycle, port_name(port),
               link_failed, got_events[`YNK_EVT_LINK_FAIL]);
      errors++;
    end
  endtask

  // Check that the split snoop from W has left its VC
  task automatic check_snoop_left(input string what);
    int waited = 0;
    while (credit[`YNK_PORT_W][`YNK_CLS_C_SNP] != VC_DEPTH && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    $display("  %s: %0d of %0d snoop credits back at W", what,
             credit[`YNK_PORT_W][`YNK_CLS_C_SNP], VC_DEPTH);
    if (credit[`YNK_PORT_W][`YNK_CLS_C_SNP] != VC_DEPTH) begin
      $display("ERROR %0d: split snoop from W still in its VC", cycle);
      errors++;
    end
  endtask

  // Snoops after a failure on both remaining paths, with no copy expected on the failed port
  task automatic snoops_after(input int failed);
    send_snoop(`YNK_PORT_W, SNOOP_LEN, tick_stamp(0));
    send_snoop(PL, SNOOP_LEN, tick_stamp(0));
    for (int s = 0; s < NP; s++) exp_q[failed][`YNK_CLS_C_SNP][s].delete();
  endtask

  // Link failure during a split snoop: first of a port still to do, then of
  // the port whose copy is under way. That copy's error tail goes into the
  // sink of the failed link, so it is seen only as the release of the snoop.
  task automatic test_snoop_split_link_fail();
    int waited;
    int start_errors;
    reset_all();
    note_snoop_length();
    events_free = 1'b1;
    failed_port = `YNK_PORT_N;
    split_under_way(`YNK_PORT_N);
    fail_link_mid_copy(`YNK_PORT_N);
    wait_due(`YNK_PORT_E, `YNK_CLS_C_SNP, `YNK_PORT_W, 0, 1000, waited);
    check_snoop_left("link N failed");
    cfg_link[`YNK_LC_STARVE_LIMIT] = 8'd16;
    snoops_after(`YNK_PORT_N);
    wait_drained(4000);

    // Fail E with its copy under way, then free N
    start_errors = test_start_errors;
    reset_all();
    test_start_errors = start_errors;
    events_free = 1'b1;
    failed_port = `YNK_PORT_E;
    split_under_way(`YNK_PORT_N);
    fail_link_mid_copy(`YNK_PORT_E);
    src_q[`YNK_PORT_S].delete();
    cfg_link[`YNK_LC_STARVE_LIMIT] = 8'd16;
    drain_hold = '0;
    wait_due(`YNK_PORT_N, `YNK_CLS_C_SNP, `YNK_PORT_W, 0, 500, waited);
    check_snoop_left("link E failed");
    snoops_after(`YNK_PORT_E);
    finish_test("snoop_split_link_fail");
  endtask

  // The only port of a waiting snoop head fails. The head is consumed with its set emptied
  // and logs CONN_DROP with reason 3, although its set was registered with the link up.
  task automatic test_snoop_trim_link_fail();
    int waited = 0;
    reset_all();
    configure_default();
    check_details = 1'b1;
    failed_port = `YNK_PORT_E;
    cfg_route[`YNK_RX_TREE] = 4'b0010;
    cfg_route[`YNK_RX_MEMBER] = 1'b0;

    // Fill the credits of E with one snoop, so that the next head waits
    drain_hold[`YNK_PORT_E] = 1'b1;
    send_snoop(`YNK_PORT_W, SNOOP_LEN, tick_stamp(0));
    send_snoop(`YNK_PORT_W, SNOOP_LEN, tick_stamp(0));
    repeat (40) @(posedge clk);
    if (credit[`YNK_PORT_W][`YNK_CLS_C_SNP] != VC_DEPTH - SNOOP_LEN) begin
      $display("ERROR %0d: the second snoop is not waiting in W (%0d credits)", cycle,
               credit[`YNK_PORT_W][`YNK_CLS_C_SNP]);
      errors++;
    end

    // Fail link E and stop checking it
    nbr_fail[`YNK_PORT_E] <= 1'b1;
    while (!link_failed[`YNK_PORT_E] && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    $display("  link E failed after %0d cycles", waited);
    port_unchecked[`YNK_PORT_E] = 1'b1;
    for (int v = 0; v < NV; v++) for (int s = 0; s < NP; s++) exp_q[`YNK_PORT_E][v][s].delete();
    exp_events[`YNK_EVT_LINK_FAIL]++;
    expect_drop(`YNK_EVT_CONN_DROP, 3, 3'd0);
    finish_test("snoop_trim_link_fail");
    configure_default();
  endtask

  // NI reset during a split snoop whose copy on L is under way and E still to
  // do. Responses from M win L, so the copy on L moves slowly.
  task automatic test_snoop_split_ni_reset();
    int waited;
    int due;
    reset_all();
    note_snoop_length();
    events_free = 1'b1;
    drain_hold[`YNK_PORT_E] = 1'b1;
    send_snoop(PL, FILL_LEN, tick_stamp(0));
    wait_due(`YNK_PORT_E, `YNK_CLS_C_SNP, PL, 0, 200, waited);
    cfg_link[`YNK_LC_STARVE_LIMIT] = 8'd255;
    for (int k = 0; k < 1000; k++)
      send_packet(PM, `YNK_CLS_M_RSP, 1, OWN_X, OWN_Y, 1'b0, 4'd0, 1'b0, `YNK_PORT_L);
    repeat (10) @(posedge clk);
    send_snoop(`YNK_PORT_W, SNOOP_LEN, tick_stamp(0));
    wait_due(PL, `YNK_CLS_C_SNP, `YNK_PORT_W, SNOOP_LEN - 1, 800, waited);

    // Reset the NI with the copy on L under way
    due = exp_q[PL][`YNK_CLS_C_SNP][`YNK_PORT_W].size();
    $display("  NI reset with %0d of %0d flits of the copy on L sent, E still to do",
             SNOOP_LEN - due, SNOOP_LEN);
    if (due == 0 || due == SNOOP_LEN) begin
      $display("ERROR %0d: the copy on L was not under way at the reset", cycle);
      errors++;
    end
    l_ni_reset <= 1'b1;
    port_unchecked[PL] = 1'b1;
    src_q[PM].delete();
    for (int v = 0; v < NV; v++) for (int s = 0; s < NP; s++) exp_q[PL][v][s].delete();
    repeat (40) @(posedge clk);
    if (!l_ni_rx_empty) begin
      $display("ERROR %0d: L input not empty during the NI reset", cycle);
      errors++;
    end
    for (int v = 0; v < NV; v++) begin
      credit[PL][v] = VC_DEPTH;
      buffered[PL][v] = 0;
      owner_src[PL][v] = -1;
    end
    l_ni_reset <= 1'b0;
    port_unchecked[PL] = 1'b0;

    // Send snoops and responses to and from L in the first cycle after the
    // reset, then free E. The reference reads l_ni_reset, so wait for the edge.
    @(negedge clk);
    cfg_link[`YNK_LC_STARVE_LIMIT] = 8'd16;
    send_snoop(PL, SNOOP_LEN, tick_stamp(0));
    send_snoop(`YNK_PORT_W, SNOOP_LEN, tick_stamp(0));
    send_packet(PM, `YNK_CLS_M_RSP, 2, OWN_X, OWN_Y, 1'b0, 4'd0, 1'b0, `YNK_PORT_L);
    repeat (20) @(posedge clk);
    drain_hold = '0;
    wait_due(`YNK_PORT_E, `YNK_CLS_C_SNP, `YNK_PORT_W, SNOOP_LEN, 500, waited);
    check_snoop_left("NI reset");
    finish_test("snoop_split_ni_reset");
  endtask

  // Old C_RSP heads go first among C_RSP heads, but not ahead of a C_REQ head
  task automatic test_crsp_grade();
    localparam int PER_SOURCE = (VC_DEPTH < 3) ? VC_DEPTH : 3;
    int sources[3] = '{`YNK_PORT_N, PL, `YNK_PORT_W};
    int ages[3] = '{40, 4, 0};
    localparam int STREAM = 10;
    int want[$];
    int order[$];
    int from_north;
    string text;
    reset_all();
    cfg_link[`YNK_LC_AGE_LIMIT] = 8'd255;
    cfg_link[`YNK_LC_STARVE_LIMIT] = 8'd255;

    // Use up the C_RSP credits of E with responses from S
    drain_hold[`YNK_PORT_E] = 1'b1;
    for (int k = 0; k < VC_DEPTH; k++)
      send_packet(`YNK_PORT_S, `YNK_CLS_C_RSP, 1, 3'd7, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E);
    repeat (30) @(posedge clk);
    head_log[`YNK_PORT_E].delete();

    // Queue heads 40, 4 and 0 ticks old and free E
    for (int k = 0; k < PER_SOURCE; k++)
      foreach (sources[s])
        send_packet(sources[s], `YNK_CLS_C_RSP, 1, 3'd7, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E,
                    OWN_X, OWN_Y, 1'b1, 6'd0, tick_stamp(ages[s]));
    foreach (sources[s]) for (int k = 0; k < PER_SOURCE; k++) want.push_back(sources[s]);
    repeat (40) @(posedge clk);
    drain_hold = '0;
    wait_drained(2000);
    check_heads("C_RSP heads on E, ages N 40, L 4, W 0", head_log[`YNK_PORT_E], want);

    // Stream old C_RSP heads from N and young C_REQ heads from W into E at
    // once. Each class has its own credits, so they compete in every cycle.
    head_log[`YNK_PORT_E].delete();
    for (int k = 0; k < STREAM; k++) begin
      send_packet(`YNK_PORT_N, `YNK_CLS_C_RSP, 1, 3'd7, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E,
                  OWN_X, OWN_Y, 1'b1, 6'd0, tick_stamp(40));
      send_packet(`YNK_PORT_W, `YNK_CLS_C_REQ, 1, 3'd7, 3'd3, 1'b0, 4'd0, 1'b0, `YNK_PORT_E,
                  OWN_X, OWN_Y, 1'b1, 6'd0, tick_stamp(0));
    end
    wait_drained(2000);

    // Count the heads from N among the first half, about one in two
    order = head_log[`YNK_PORT_E];
    from_north = 0;
    text = "";
    foreach (order[i]) begin
      if (i < STREAM && order[i] == `YNK_PORT_N) from_north++;
      text = {text, " ", port_name(order[i])};
    end
    $display("  old C_RSP from N and young C_REQ from W, heads on E:%s", text);
    $display("  %0d of the first %0d heads from N, %0d to %0d expected", from_north, STREAM,
             STREAM / 2 - 1, STREAM / 2 + 1);
    if (order.size() != 2 * STREAM || from_north < STREAM / 2 - 1 || from_north > STREAM / 2 + 1)
    begin
      $display("ERROR %0d: C_RSP and C_REQ heads did not take turns on E", cycle);
      errors++;
    end
    cfg_link[`YNK_LC_AGE_LIMIT] = 8'd64;
    cfg_link[`YNK_LC_STARVE_LIMIT] = 8'd16;
    finish_test("crsp_grade");
  endtask

  initial begin
    for (int o = 0; o < NP; o++) last_rx_cycle[o] = 0;
    configure_default();
    test_latency();
    test_stream(PL);
    test_stream(3);
    test_stream_packets(PL, `YNK_CLS_M_REQ, 3);
    test_stream_packets(3, `YNK_CLS_M_REQ, 3);
    test_stream_packets(PL, `YNK_CLS_C_RSP, 1);
    test_stream_packets(3, `YNK_CLS_C_RSP, 1);
    test_routing();
    test_broadcast();
    test_snoop_trim_events();
    test_drops();
    test_drops_north();
    test_mrsp_bundle();
    test_backpressure();
    test_ni_reset(PL);
    test_ni_reset(PM);
    test_drain_exclude();
    test_opposing_broadcasts();
    test_link_failure();
    test_link_failure_classes();
    test_reset_mid_traffic();
    test_drop_then_head();
    test_crc_lone_flit();
    test_broadcast_stalled_copies();
    test_ack_behind_snoop();
    test_snoop_branches();
    test_nack_episode_load();
    test_mreq_age(1'b0);
    test_mreq_age(1'b1);
    test_mrsp_behind_old_requests();
    test_tree_routes();
    test_tree_dest();
    test_tree_corners();
    test_tree_switch();
    test_tree_random(7);
    test_tree_random(8);
    test_random(1, 1'b0);
    test_random(2, 1'b0);
    test_random(3, 1'b1);
    test_random(4, 1'b1);
    test_random(5, 1'b0);
    test_random(6, 1'b1);
    test_tree_south();
    test_snoop_age_oldest();
    test_snoop_age_tie();
    test_snoop_age_wrap();
    test_snoop_age_blocked();
    test_snoop_split_back_to_back();
    test_snoop_split_link_fail();
    test_snoop_trim_link_fail();
    test_snoop_split_ni_reset();
    test_crsp_grade();
    $display("simulated %0d cycles, %0d bit errors injected", cycle, injected_errors);
    print_totals();
    $finish;
  end
