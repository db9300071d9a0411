// Allocator tests

  // Three equal requests share one output in turn
  task automatic test_fairness();
    start_test();
    for (int k = 0; k < 300; k++) begin
      set_req(0, 2, `YNK_CLS_M_REQ, 1'b0);
      set_req(3, 2, `YNK_CLS_M_REQ, 1'b0);
      set_req(5, 2, `YNK_CLS_M_REQ, 1'b0);
      step();
    end
    for (int p = 0; p < NP; p++) begin
      if ((p == 0 || p == 3 || p == 5) && grant_count[2][p] != 100) begin
        $display("ERROR: input %0d got %0d of 300 grants", p, grant_count[2][p]);
        errors++;
      end
    end
    end_test("fairness_round_robin");
  endtask

  // A request that waited past the age limit goes ahead of younger ones
  task automatic test_age();
    int first_win;
    age_limit = 8'd6;
    start_test();
    first_win = -1;
    for (int k = 0; k < 40; k++) begin
      set_req(1, 0, `YNK_CLS_M_RSP, 1'b0);
      set_req(2, 0, `YNK_CLS_M_RSP, 1'b0);
      vc_busy[4*NV+`YNK_CLS_M_RSP] = 1'b1;
      if (k >= 10) set_req(4, 0, `YNK_CLS_M_RSP, 1'b0);
      step();
      if (k >= 10 && first_win < 0 && m_gnt[0][4]) first_win = k;
    end
    if (first_win != 10) begin
      $display("ERROR: aged request first won at %0d, expected at once (10)", first_win);
      errors++;
    end
    age_limit = 8'd64;
    end_test("age_escalation");
  endtask

  // An older M_REQ head wins over younger heads, and never over a body
  task automatic test_mreq_grade();
    int turns[NP];
    start_test();
    turns[0] = 0;
    turns[4] = 0;
    for (int k = 0; k < 60; k++) begin
      clear_inputs();
      set_req(0, 1, `YNK_CLS_M_REQ, 1'b1);
      set_req(2, 1, `YNK_CLS_M_REQ, 1'b1);
      set_req(4, 1, `YNK_CLS_M_REQ, 1'b1);
      req_age[0*AW+:AW] = AW'(2);
      req_age[2*AW+:AW] = (k < 20) ? AW'(5) : AW'(1);
      req_age[4*AW+:AW] = AW'(2);

      // Put the body of an M_REQ packet of grade 0 in the way for a while
      if (k >= 40 && k < 45) set_req(3, 1, `YNK_CLS_M_REQ, 1'b0);
      step();
      if (k < 20 && !m_gnt[1][2]) begin
        $display("ERROR %0d: the head of grade 5 lost to grade 2", k);
        errors++;
      end
      if (k >= 20 && k < 40) begin
        if (!(m_gnt[1][0] || m_gnt[1][4])) begin
          $display("ERROR %0d: a head of grade 2 lost to a younger head", k);
          errors++;
        end
        turns[0] += m_gnt[1][0];
        turns[4] += m_gnt[1][4];
      end
      if (k >= 40 && k < 45 && !m_gnt[1][3]) begin
        $display("ERROR %0d: an older head went ahead of a body", k);
        errors++;
      end
    end
    if (turns[0] != 10 || turns[4] != 10) begin
      $display("ERROR: heads of grade 2 won %0d and %0d of 20 cycles, expected 10 each", turns[0],
               turns[4]);
      errors++;
    end
    end_test("mreq_older_head_wins");
  endtask

  // A response head takes turns with the oldest request heads and never uses a grade
  task automatic test_mrsp_turn();
    start_test();
    for (int k = 0; k < 40; k++) begin
      clear_inputs();
      set_req(0, 1, `YNK_CLS_M_REQ, 1'b1);
      set_req(2, 1, `YNK_CLS_M_REQ, 1'b1);
      set_req(5, 1, `YNK_CLS_M_RSP, 1'b1);
      req_age[0*AW+:AW] = AW'(2);
      req_age[2*AW+:AW] = AW'(6);
      req_age[5*AW+:AW] = AW'(7);
      step();
    end
    if (grant_count[1][0] != 0 || grant_count[1][2] != 20 || grant_count[1][5] != 20) begin
      $display("ERROR: grades 2 and 6 and the response won %0d, %0d and %0d of 40 grants, expected 0, 20 and 20",
               grant_count[1][0], grant_count[1][2], grant_count[1][5]);
      errors++;
    end
    end_test("mrsp_head_takes_turns_with_graded_heads");
  endtask

  // Heads of one grade share the output in turn, whatever the grade
  task automatic test_grade_round_robin();
    start_test();
    for (int k = 0; k < 600; k++) begin
      clear_inputs();
      set_req(1, 4, `YNK_CLS_M_REQ, 1'b1);
      set_req(3, 4, `YNK_CLS_M_REQ, 1'b1);
      set_req(5, 4, `YNK_CLS_M_REQ, 1'b1);
      for (int p = 1; p < NP; p += 2) req_age[p*AW+:AW] = (k < 300) ? AW'(3) : AW'(7);
      step();
    end
    for (int p = 1; p < NP; p += 2) begin
      if (grant_count[4][p] != 200) begin
        $display("ERROR: input %0d got %0d of 600 grants", p, grant_count[4][p]);
        errors++;
      end
    end
    end_test("mreq_equal_grades_round_robin");
  endtask

  // A speculative head counts only when its output VC is free
  task automatic test_speculation();
    start_test();
    for (int k = 0; k < 20; k++) begin
      clear_inputs();
      set_req(0, 1, `YNK_CLS_C_REQ, 1'b1);
      out_vc_free[1*NV+`YNK_CLS_C_REQ] = k[0];
      if (k[1]) set_req(2, 1, `YNK_CLS_C_REQ, 1'b0);
      step();
      if (!k[0] && m_gnt[1][0]) begin
        $display("ERROR: speculative grant counted without the VC");
        errors++;
      end
      if (k[1] && !m_gnt[1][2]) begin
        $display("ERROR: non-speculative request lost to a speculative one");
        errors++;
      end
    end
    // Late cancel removes a won grant
    for (int k = 0; k < 10; k++) begin
      clear_inputs();
      set_req(3, 4, `YNK_CLS_M_REQ, 1'b0);
      cancel[3] = k[0];
      step();
      if (k[0] == m_gnt[4][3]) begin
        $display("ERROR: cancel not applied");
        errors++;
      end
    end
    end_test("speculative_cancel");
  endtask

  // Memory wins over domain until the domain request starves, then the domain wins once
  task automatic test_network_priority();
    int last_domain;
    int longest;
    starve_limit = 8'd16;
    start_test();
    last_domain = 0;
    longest = 0;
    for (int k = 0; k < 200; k++) begin
      set_req(0, 3, `YNK_CLS_C_RSP, 1'b0);
      set_req(1, 3, `YNK_CLS_M_REQ, 1'b0);
      set_req(2, 3, `YNK_CLS_M_RSP, 1'b0);
      step();
      if (m_gnt[3][0]) begin
        if (k - last_domain > longest) longest = k - last_domain;
        last_domain = k;
      end
    end
    if (grant_count[3][0] == 0 || longest > 18 || grant_count[3][0] > 200 / 16) begin
      $display("ERROR: domain won %0d times, longest wait %0d", grant_count[3][0], longest);
      errors++;
    end
    end_test("network_priority_starvation_bound");
  endtask

  // A class being drained wins over memory traffic
  task automatic test_drain_priority();
    start_test();
    drain_prio = NV'(1) << `YNK_CLS_C_REQ;
    for (int k = 0; k < 50; k++) begin
      set_req(5, 0, `YNK_CLS_C_REQ, k[0]);
      set_req(1, 0, `YNK_CLS_M_REQ, 1'b0);
      set_req(2, 0, `YNK_CLS_M_RSP, 1'b0);
      step();
      if (!m_gnt[0][5]) begin
        $display("ERROR: drained class lost at %0d", k);
        errors++;
      end
    end
    drain_prio = '0;
    end_test("drain_priority");
  endtask

  // Broadcast sets are taken whole by one input per cycle
  task automatic test_broadcast_acquire();
    start_test();
    for (int k = 0; k < 60; k++) begin
      clear_inputs();
      for (int p = 0; p < 3; p++) begin
        req_out[p*NP+:NP] = 6'b010111 & ~(NP'(1) << p);
        req_cls[p*CW+:CW] = `YNK_CLS_C_SNP;
        req_spec[p] = 1'b1;
        req_acq[p] = 1'b1;
        vc_busy[p*NV+`YNK_CLS_C_SNP] = 1'b1;
      end
      step();
      for (int p = 0; p < 3; p++)
        for (int o = 0; o < NP; o++)
          if (m_gnt[o][p] && !m_acq[p]) begin
            $display("ERROR: copy granted without the acquisition");
            errors++;
          end
    end
    for (int p = 0; p < 3; p++)
      if (grant_count[4][p] == 0) begin
        $display("ERROR: input %0d never acquired", p);
        errors++;
      end
    end_test("broadcast_all_or_none");
  endtask

  // A head that asks only now and then is not kept behind a frequent winner
  task automatic test_rare_acquisition();
    int lost[NP];
    int won[NP];
    int worst = 0;
    start_test();
    for (int p = 0; p < NP; p++) begin
      lost[p] = 0;
      won[p]  = 0;
    end
    for (int k = 0; k < 140; k++) begin
      clear_inputs();
      for (int p = 0; p < NP; p++) begin
        if (p == 1 || (k % 7 == 6 && (p == 0 || p == 4))) begin
          req_out[p*NP+:NP] = (p == 1) ? 6'b010001 : 6'b001000;
          req_cls[p*CW+:CW] = `YNK_CLS_C_SNP;
          req_spec[p] = 1'b1;
          req_acq[p] = 1'b1;
          vc_busy[p*NV+`YNK_CLS_C_SNP] = 1'b1;
        end
      end
      step();
      for (int p = 0; p < NP; p++) begin
        if (seen_acq[p]) begin
          lost[p] = 0;
          won[p]++;
        end else if (req_acq[p]) begin
          lost[p]++;
        end
        if (lost[p] > worst) worst = lost[p];
      end
    end
    $display("  most acquisitions lost in a row: %0d", worst);
    if (worst > NP - 1) begin
      $display("ERROR: an input lost %0d acquisitions in a row, bound %0d", worst, NP - 1);
      errors++;
    end
    $display("  acquisitions of inputs 0, 1 and 4: %0d, %0d, %0d", won[0], won[1], won[4]);
    for (int p = 0; p < NP; p++)
      if ((p == 0 || p == 1 || p == 4) && won[p] == 0) begin
        $display("ERROR: input %0d never acquired", p);
        errors++;
      end
    end_test("broadcast_rare_asker");
  endtask

  // Random requests against the model
  task automatic test_random(int seed);
    void'($urandom(seed));
    age_limit = 8'($urandom_range(2, 40));
    starve_limit = 8'($urandom_range(2, 40));
    start_test();
    for (int k = 0; k < 4000; k++) begin
      clear_inputs();
      drain_prio = ($urandom_range(0, 9) == 0) ? NV'($urandom_range(0, 31)) : '0;
      for (int p = 0; p < NP; p++) begin
        int c = $urandom_range(0, NV - 1);
        vc_busy[p*NV+:NV] = NV'($urandom_range(0, 31));
        if ($urandom_range(0, 3) != 0) begin
          req_cls[p*CW+:CW] = CW'(c);
          vc_busy[p*NV+c] = 1'b1;
          if (c == `YNK_CLS_C_SNP && $urandom_range(0, 1) == 1) begin
            req_acq[p] = 1'b1;
            req_spec[p] = 1'b1;
            req_out[p*NP+:NP] = NP'($urandom_range(1, 63));
          end else begin
            req_spec[p] = 1'($urandom_range(0, 1));
            req_out[p*NP+:NP] = NP'(1) << $urandom_range(0, NP - 1);
          end
          req_age[p*AW+:AW] = AW'($urandom_range(0, (1 << AW) - 1));
          cancel[p] = $urandom_range(0, 15) == 0;
        end
      end
      out_vc_free = (NP * NV)'({$urandom, $urandom});
      step();
    end
    age_limit = 8'd64;
    starve_limit = 8'd16;
    drain_prio = '0;
    end_test($sformatf("random_against_model_seed_%0d", seed));
  endtask

  initial begin
    #1;
    test_fairness();
    test_age();
    test_mreq_grade();
    test_mrsp_turn();
    test_grade_round_robin();
    test_speculation();
    test_network_priority();
    test_drain_priority();
    test_broadcast_acquire();
    test_rare_acquisition();
    test_random(1);
    test_random(2);
    test_random(3);
    print_totals();
    $finish;
  end
