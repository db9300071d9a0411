// Snoop broadcast unit testbench
`include "ynk_defs.vh"

module tb_bcast;

  localparam MESH_X = 8;
  localparam MESH_Y = 8;
  localparam NUM_TILES = MESH_X * MESH_Y;
  localparam OWN_X = 3;
  localparam OWN_Y = 5;
  localparam OWN = OWN_Y * MESH_X + OWN_X;
  localparam CYCLE_LIMIT = 200000;

  // Clock and reset
  reg clk = 1'b0;
  always #1 clk = ~clk;
  reg rst_n = 1'b0;
  integer cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Stimulus
  reg  [        NUM_TILES-1:0] cfg_member = {NUM_TILES{1'b0}};
  reg  [                  3:0] cfg_epoch = 4'd2;
  reg  [                 15:0] cfg_snoop_timeout = 16'hffff;
  reg                          s_tag_take = 1'b0;
  reg  [       `YNK_TID_W-1:0] s_tag_tid = {`YNK_TID_W{1'b0}};
  reg                          s_ack_valid = 1'b0;
  reg  [       `YNK_TID_W-1:0] s_ack_tag = {`YNK_TID_W{1'b0}};
  reg  [      `YNK_TILE_W-1:0] s_ack_src = {`YNK_TILE_W{1'b0}};
  reg                          m_cpl_ready = 1'b0;

  // Responses
  wire                         m_tag_valid;
  wire [      `YNK_STAG_W-1:0] m_tag;
  wire                         m_tag_none;
  wire                         m_cpl_valid;
  wire [       `YNK_TID_W-1:0] m_cpl_tid;
  wire                         m_cpl_timeout;
  wire                         busy;
  wire                         evt_valid;
  wire [  `YNK_EVT_DATA_W-1:0] evt_data;

  ynk_tni_bcast #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .coord_x          (OWN_X[`YNK_COORD_W-1:0]),
      .coord_y          (OWN_Y[`YNK_COORD_W-1:0]),
      .cfg_member       (cfg_member),
      .cfg_epoch        (cfg_epoch),
      .cfg_snoop_timeout(cfg_snoop_timeout),
      .m_tag_valid      (m_tag_valid),
      .m_tag            (m_tag),
      .m_tag_none       (m_tag_none),
      .s_tag_take       (s_tag_take),
      .s_tag_tid        (s_tag_tid),
      .s_ack_valid      (s_ack_valid),
      .s_ack_tag        (s_ack_tag),
      .s_ack_src        (s_ack_src),
      .m_cpl_valid      (m_cpl_valid),
      .m_cpl_ready      (m_cpl_ready),
      .m_cpl_tid        (m_cpl_tid),
      .m_cpl_timeout    (m_cpl_timeout),
      .busy             (busy),
      .evt_valid        (evt_valid),
      .evt_data         (evt_data)
  );

  // Checks
  integer passed = 0;
  integer failed = 0;
  integer errors = 0;

  task check;
    input ok;
    input [8*80-1:0] what;
    begin
      if (ok !== 1'b1) begin
        errors = errors + 1;
        $display("  error at cycle %0d: %0s", cycle, what);
      end
    end
  endtask

  task finish_test;
    input [8*40-1:0] name;
    input integer errors_before;
    begin
      if (errors == errors_before) begin
        passed = passed + 1;
        $display("PASS %0s", name);
      end else begin
        failed = failed + 1;
        $display("FAIL %0s (%0d errors)", name, errors - errors_before);
      end
    end
  endtask

  // Count the members other than this tile, independently of the adder tree
  function integer others_of;
    input [NUM_TILES-1:0] member;
    integer t;
    begin
      others_of = 0;
      for (t = 0; t < NUM_TILES; t = t + 1)
        if (member[t] && t != OWN) others_of = others_of + 1;
    end
  endfunction

  // Issue one snoop and answer it from every other member, one ack at a time
  task snoop_round;
    input [NUM_TILES-1:0] member;
    input [`YNK_TID_W-1:0] tid;
    integer expected;
    integer t;
    integer sent;
    integer wait_cycles;
    reg [`YNK_STAG_W-1:0] tag;
    begin
      expected = others_of(member);
      cfg_member = member;

      // Let the two count stages settle, then drive and sample on the falling edge
      repeat (4) @(negedge clk);
      check(m_tag_none === (expected == 0), "m_tag_none against the member count");
      check(m_tag_valid === 1'b1, "a free snoop slot");

      // Take a tag
      if (expected > 0) begin
        tag = m_tag;
        s_tag_take = 1'b1;
        s_tag_tid  = tid;
        @(negedge clk);
        s_tag_take = 1'b0;

        // Answer from each member, checking that no completion comes early
        sent = 0;
        for (t = 0; t < NUM_TILES; t = t + 1) begin
          if (member[t] && t != OWN) begin
            check(m_cpl_valid === 1'b0, "no completion before the last ack");
            s_ack_valid = 1'b1;
            s_ack_tag   = {{(`YNK_TID_W - `YNK_STAG_W) {1'b0}}, tag};
            s_ack_src   = t[`YNK_TILE_W-1:0];
            @(negedge clk);
            s_ack_valid = 1'b0;
            sent = sent + 1;
            check(evt_valid === 1'b0, "every ack matches the live snoop");
            @(negedge clk);
          end
        end

        // The completion follows the last ack within a few cycles
        wait_cycles = 0;
        while (m_cpl_valid !== 1'b1 && wait_cycles < 20) begin
          @(negedge clk);
          wait_cycles = wait_cycles + 1;
        end
        check(m_cpl_valid === 1'b1, "completion after the last ack");
        check(m_cpl_timeout === 1'b0, "completion without a timeout");
        check(m_cpl_tid === tid, "completion tid");
        m_cpl_ready = 1'b1;
        @(negedge clk);
        m_cpl_ready = 1'b0;
        @(negedge clk);
        check(busy === 1'b0, "no slot live after the completion");
        $display("  %0d members answered, completion %0d cycles after the last ack", sent,
                 wait_cycles);
      end
    end
  endtask

  task test_member_count;
    integer before;
    integer g;
    integer k;
    integer seed;
    reg [NUM_TILES-1:0] member;
    begin
      $display("test member_count: expected ack count for masks across the eight groups");
      before = errors;

      // Only this tile, then every tile
      snoop_round({{(NUM_TILES - 1) {1'b0}}, 1'b1} << OWN, 16'h0101);
      snoop_round({NUM_TILES{1'b1}}, 16'h0102);

      // One member in each group alone, then a whole group alone
      for (g = 0; g < NUM_TILES / 8; g = g + 1) begin
        snoop_round({{(NUM_TILES - 1) {1'b0}}, 1'b1} << (g * 8 + (g % 8)), 16'h0200 + g);
        snoop_round({{(NUM_TILES - 8) {1'b0}}, 8'hff} << (g * 8), 16'h0300 + g);
      end

      // Random masks
      seed = 7;
      for (k = 0; k < 8; k = k + 1) begin
        member = {$random(seed), $random(seed)};
        snoop_round(member, 16'h0400 + k);
      end
      finish_test("member_count", before);
    end
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    test_member_count();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle == CYCLE_LIMIT) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

endmodule
