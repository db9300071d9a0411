// Allocator unit testbench
`include "ynk_defs.vh"

module tb_alloc;

  localparam int NP = 6;
  localparam int NV = `YNK_NUM_VC;
  localparam int CW = `YNK_CLS_WIDTH;
  localparam int AW = `YNK_AGE_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // Allocator inputs
  logic [7:0] age_limit = 8'd64;
  logic [7:0] starve_limit = 8'd16;
  logic [NV-1:0] drain_prio = '0;
  logic [NP*NP-1:0] req_out = '0;
  logic [NP*CW-1:0] req_cls = '0;
  logic [NP-1:0] req_spec = '0;
  logic [NP*AW-1:0] req_age = '0;
  logic [NP-1:0] req_acq = '0;
  logic [NP-1:0] cancel = '0;
  logic [NP*NV-1:0] vc_busy = '0;
  logic [NP*NV-1:0] out_vc_free = '1;

  logic [NP*NP-1:0] out_gnt;
  logic [NP*NP-1:0] in_gnt;
  logic [NP-1:0] acq_win;
  logic [NP*NV-1:0] vc_aged;
  logic [NP*NV-1:0] vc_starve;

  ynk_vc_sw_alloc #(
      .NUM_PORTS(NP)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_age_limit   (age_limit),
      .cfg_starve_limit(starve_limit),
      .cfg_drain_prio  (drain_prio),
      .req_out         (req_out),
      .req_cls         (req_cls),
      .req_spec        (req_spec),
      .req_age         (req_age),
      .req_crsp_age    ('0),
      .req_snoop_age   ('0),
      .req_acq         (req_acq),
      .cancel          (cancel),
      .vc_busy         (vc_busy),
      .out_vc_free     (out_vc_free),
      .out_gnt         (out_gnt),
      .in_gnt          (in_gnt),
      .acq_win         (acq_win),
      .vc_aged         (vc_aged),
      .vc_starve       (vc_starve)
  );

  // ---------------------------------------------------------------------
  // Reference model: last winner per arbiter, waiting time per input VC
  // ---------------------------------------------------------------------
  int last_win[NP];
  int acq_order[$];
  int wait_cycles[NP][NV];
  bit m_gnt[NP][NP];
  bit m_acq[NP];

  function automatic int cls_of(int p);
    return int'(req_cls[p*CW+:CW]);
  endfunction

  function automatic bit memory_class(int c);
    return c == `YNK_CLS_M_REQ || c == `YNK_CLS_M_RSP;
  endfunction

  // Rank of a request without its grade and wait, larger wins: drain, starving
  // domain, memory, non-speculative
  function automatic int rank(int p);
    int c = cls_of(p);
    bit starving = wait_cycles[p][c] >= starve_limit_seen && !memory_class(c);
    return (drain_prio[c] << 3) | (starving << 2) | (memory_class(c) << 1) | !req_spec[p];
  endfunction

  // Request q outranks request p on rank, then on grade and wait. Grades
  // count only between two M_REQ requests, and otherwise only the wait does.
  function automatic bit outranks(int q, int p);
    int cq = cls_of(q);
    int cp = cls_of(p);
    bit aged_q = wait_cycles[q][cq] >= age_limit_seen;
    bit aged_p = wait_cycles[p][cp] >= age_limit_seen;
    int grade_q = int'(req_age[q*AW+:AW]);
    int grade_p = int'(req_age[p*AW+:AW]);
    if (rank(q) != rank(p)) return rank(q) > rank(p);
    if (cq == `YNK_CLS_M_REQ && cp == `YNK_CLS_M_REQ && grade_q != grade_p) return grade_q > grade_p;
    return aged_q && !aged_p;
  endfunction

  // Limits in force when the wait state was registered
  int age_limit_seen = 64;
  int starve_limit_seen = 16;

  // First requester after the last winner among those that no other outranks
  function automatic int round_robin(bit want[NP], int last, bit use_rank);
    bit top[NP];
    int winner = -1;
    for (int p = 0; p < NP; p++) begin
      top[p] = want[p];
      if (use_rank) for (int q = 0; q < NP; q++) if (want[q] && outranks(q, p)) top[p] = 0;
    end
    for (int k = 1; k <= NP; k++) begin
      int p = (last + k) % NP;
      if (top[p]) begin
        winner = p;
        break;
      end
    end
    return winner;
  endfunction

  // The input that acquired least recently goes first
  function automatic int acquisition_winner();
    foreach (acq_order[k]) if (req_acq[acq_order[k]]) return acq_order[k];
    return -1;
  endfunction

  task automatic model_eval();
    bit want[NP];
    int winner;
    winner = acquisition_winner();
    for (int p = 0; p < NP; p++) m_acq[p] = (p == winner) && !cancel[p];
    for (int o = 0; o < NP; o++) begin
      for (int p = 0; p < NP; p++) begin
        want[p] = req_out[p*NP+o];
        m_gnt[o][p] = 0;
      end
      winner = round_robin(want, last_win[o], 1'b1);
      if (winner >= 0) begin
        bit vc_ok;
        vc_ok = req_acq[winner] ? m_acq[winner] : out_vc_free[o*NV+cls_of(winner)];
        m_gnt[o][winner] = !cancel[winner] && (!req_spec[winner] || vc_ok);
      end
    end
  endtask

  task automatic model_commit();
    bit want[NP];
    int winner;
    bit served[NP];
    winner = acquisition_winner();
    if (winner >= 0 && !cancel[winner]) begin
      int place[$] = acq_order.find_first_index(x) with (x == winner);
      acq_order.delete(place[0]);
      acq_order.push_back(winner);
    end
    for (int o = 0; o < NP; o++) begin
      for (int p = 0; p < NP; p++) want[p] = req_out[p*NP+o];
      winner = round_robin(want, last_win[o], 1'b1);
      if (winner >= 0) last_win[o] = winner;
    end
    for (int p = 0; p < NP; p++) begin
      served[p] = 0;
      for (int o = 0; o < NP; o++) if (m_gnt[o][p]) served[p] = 1;
      for (int v = 0; v < NV; v++) begin
        if (!vc_busy[p*NV+v] || (served[p] && cls_of(p) == v)) wait_cycles[p][v] = 0;
        else if (wait_cycles[p][v] < 255) wait_cycles[p][v]++;
      end
    end
    age_limit_seen = age_limit;
    starve_limit_seen = starve_limit;
  endtask

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------
  int errors = 0;
  `include "ynk_unit_results.svh"
  int test_errors = 0;
  int cycle = 0;
  int grant_count[NP][NP];
  bit seen_acq[NP];

  task automatic compare();
    for (int o = 0; o < NP; o++) begin
      if ($countones(out_gnt[o*NP+:NP]) > 1) begin
        $display("ERROR %0d: output %0d granted %b", cycle, o, out_gnt[o*NP+:NP]);
        errors++;
      end
      for (int p = 0; p < NP; p++) begin
        if (out_gnt[o*NP+p] !== m_gnt[o][p] || in_gnt[p*NP+o] !== m_gnt[o][p]) begin
          $display("ERROR %0d: grant output %0d input %0d is %b, model %b", cycle, o, p,
                   out_gnt[o*NP+p], m_gnt[o][p]);
          errors++;
        end
        if (m_gnt[o][p]) grant_count[o][p]++;
      end
    end
    for (int p = 0; p < NP; p++) begin
      seen_acq[p] = acq_win[p] === 1'b1;
      if (acq_win[p] !== m_acq[p]) begin
        $display("ERROR %0d: acquisition input %0d is %b, model %b", cycle, p, acq_win[p],
                 m_acq[p]);
        errors++;
      end
      for (int v = 0; v < NV; v++) begin
        if (vc_aged[p*NV+v] !== (wait_cycles[p][v] >= age_limit_seen) ||
            vc_starve[p*NV+v] !== (wait_cycles[p][v] >= starve_limit_seen)) begin
          $display("ERROR %0d: wait state input %0d vc %0d differs", cycle, p, v);
          errors++;
        end
      end
    end
    if ($countones(acq_win) > 1) begin
      $display("ERROR %0d: two broadcasts acquired in one cycle", cycle);
      errors++;
    end
  endtask

  // One cycle: inputs are set, outputs compared, state advanced
  task automatic step();
    #1;
    model_eval();
    compare();
    @(posedge clk);
    model_commit();
    cycle++;
    #1;
  endtask

  task automatic clear_inputs();
    req_out = '0;
    req_cls = '0;
    req_spec = '0;
    req_age = '0;
    req_acq = '0;
    cancel = '0;
    vc_busy = '0;
    out_vc_free = '1;
  endtask

  task automatic start_test();
    clear_inputs();
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int o = 0; o < NP; o++) begin
      last_win[o] = NP - 1;
      for (int p = 0; p < NP; p++) grant_count[o][p] = 0;
    end
    acq_order.delete();
    for (int p = 0; p < NP; p++) acq_order.push_back(p);
    for (int p = 0; p < NP; p++) for (int v = 0; v < NV; v++) wait_cycles[p][v] = 0;
    age_limit_seen = age_limit;
    starve_limit_seen = starve_limit;
    test_errors = errors;
  endtask

  task automatic end_test(string name);
    count_test(name, errors - test_errors);
  endtask

  // Request from one input for one output
  task automatic set_req(int p, int o, int c, bit spec);
    req_out[p*NP+:NP] = NP'(1) << o;
    req_cls[p*CW+:CW] = CW'(c);
    req_spec[p] = spec;
    vc_busy[p*NV+c] = 1'b1;
  endtask

  `include "tb_alloc_tests.svh"

endmodule
