// VC and switch allocator
`include "ynk_defs.vh"

module ynk_vc_sw_alloc #(
    parameter NUM_PORTS = 5
) (
    input wire clk,
    input wire rst_n,

    // Arbitration settings
    input wire [            7:0] cfg_age_limit,
    input wire [            7:0] cfg_starve_limit,
    input wire [`YNK_NUM_VC-1:0] cfg_drain_prio,

    // One request per input
    input wire [       NUM_PORTS*NUM_PORTS-1:0] req_out,
    input wire [  NUM_PORTS*`YNK_CLS_WIDTH-1:0] req_cls,
    input wire [                 NUM_PORTS-1:0] req_spec,
    input wire [      NUM_PORTS*`YNK_AGE_W-1:0] req_age,
    input wire [      NUM_PORTS*`YNK_AGE_W-1:0] req_crsp_age,
    input wire [NUM_PORTS*`YNK_SNOOP_AGE_W-1:0] req_snoop_age,
    input wire [                 NUM_PORTS-1:0] req_acq,
    input wire [                 NUM_PORTS-1:0] cancel,
    input wire [     NUM_PORTS*`YNK_NUM_VC-1:0] vc_busy,
    input wire [     NUM_PORTS*`YNK_NUM_VC-1:0] out_vc_free,

    // Grants that count, by output and by input
    output reg  [NUM_PORTS*NUM_PORTS-1:0] out_gnt,
    output reg  [NUM_PORTS*NUM_PORTS-1:0] in_gnt,
    output wire [          NUM_PORTS-1:0] acq_win,

    // Wait state per input VC
    output reg [NUM_PORTS*`YNK_NUM_VC-1:0] vc_aged,
    output reg [NUM_PORTS*`YNK_NUM_VC-1:0] vc_starve
);

  localparam NP = NUM_PORTS;
  localparam NUM_VC = `YNK_NUM_VC;
  localparam CLS_W = `YNK_CLS_WIDTH;
  localparam AGE_W = `YNK_AGE_W;
  localparam SNOOP_AGE_W = `YNK_SNOOP_AGE_W;
  localparam HIGH_W = 4;
  localparam LOW_W = AGE_W + 1;
  localparam WAIT_W = 8;
  localparam PAIRS = NP * (NP - 1) / 2;

  // Decode the class of each request
  reg [NUM_VC-1:0] cls_hot[0:NP-1];
  always @(*) begin : decode_class
    integer input_port;
    integer vc;
    for (input_port = 0; input_port < NP; input_port = input_port + 1) begin
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        cls_hot[input_port][vc] = req_cls[input_port*CLS_W+:CLS_W] == vc[CLS_W-1:0];
      end
    end
  end

  // Rank by drain, starving domain, memory network and non-speculative, then
  // by M_REQ or C_RSP grade and wait
  // The grade sits below the non-speculative bit. A head that outranked the
  // body of the packet owning its VC would win without counting, for ever.
  reg [NP*HIGH_W-1:0] high_key;
  reg [NP*LOW_W-1:0] low_key;
  reg [NP-1:0] graded;
  reg drain_bit;
  reg starve_bit;
  reg aged_bit;
  reg memory_bit;
  reg [AGE_W-1:0] grade;
  always @(*) begin : rank_requests
    integer input_port;
    for (input_port = 0; input_port < NP; input_port = input_port + 1) begin
      drain_bit = |(cls_hot[input_port] & cfg_drain_prio);
      starve_bit = |(cls_hot[input_port] & vc_starve[input_port*NUM_VC+:NUM_VC]);
      aged_bit = |(cls_hot[input_port] & vc_aged[input_port*NUM_VC+:NUM_VC]);
      memory_bit = cls_hot[input_port][`YNK_CLS_M_REQ] || cls_hot[input_port][`YNK_CLS_M_RSP];
      grade = (req_age[input_port*AGE_W+:AGE_W] & {AGE_W{cls_hot[input_port][`YNK_CLS_M_REQ]}}) |
          (req_crsp_age[input_port*AGE_W+:AGE_W] & {AGE_W{cls_hot[input_port][`YNK_CLS_C_RSP]}});
      graded[input_port] = cls_hot[input_port][`YNK_CLS_M_REQ] || cls_hot[input_port][`YNK_CLS_C_RSP];
      high_key[input_port*HIGH_W+:HIGH_W] = {
        drain_bit, starve_bit && !memory_bit, memory_bit, !req_spec[input_port]
      };
      low_key[input_port*LOW_W+:LOW_W] = {grade, aged_bit};
    end
  end

  // Order the inputs for broadcast acquisition
  // One bit per pair of inputs is set while the lower input goes first.
  reg [PAIRS-1:0] ahead_reg;
  reg [PAIRS-1:0] ahead_next;
  reg [NP*NP-1:0] ahead;
  always @(*) begin : order_inputs
    integer mine;
    integer other;
    integer pair;
    ahead = {NP * NP{1'b0}};
    pair  = 0;
    for (mine = 0; mine < NP; mine = mine + 1) begin
      for (other = mine + 1; other < NP; other = other + 1) begin
        ahead[mine*NP+other] = ahead_reg[pair];
        ahead[other*NP+mine] = !ahead_reg[pair];
        pair = pair + 1;
      end
    end
  end

  // Rank the snoop heads by age
  // Only the registered ages are compared here, so the pick below adds one
  // AND-OR level to the order of the last acquisitions.
  reg [NP*NP-1:0] older;
  always @(*) begin : compare_snoop_ages
    integer mine;
    integer other;
    for (mine = 0; mine < NP; mine = mine + 1) begin
      for (other = 0; other < NP; other = other + 1) begin
        older[other*NP+mine] =
            (req_snoop_age[other*SNOOP_AGE_W+:SNOOP_AGE_W] > req_snoop_age[mine*SNOOP_AGE_W+:SNOOP_AGE_W]) ||
            ((req_snoop_age[other*SNOOP_AGE_W+:SNOOP_AGE_W] == req_snoop_age[mine*SNOOP_AGE_W+:SNOOP_AGE_W]) &&
             ahead[other*NP+mine]);
      end
    end
  end

  // Grant one acquisition per cycle, oldest head first
  // Ties go to the input that acquired least recently. A round robin pointer
  // let an input that acquires in most cycles order a head that can ask only
  // in rare cycles behind it every time, so the winner drops behind every
  // other input and a head of one age loses at most once to each.
  reg [NP-1:0] acq_pick;
  always @(*) begin : pick_acquisition
    integer mine;
    integer other;
    for (mine = 0; mine < NP; mine = mine + 1) begin
      acq_pick[mine] = req_acq[mine];
      for (other = 0; other < NP; other = other + 1) begin
        if (req_acq[other] && older[other*NP+mine]) begin
          acq_pick[mine] = 1'b0;
        end
      end
    end
  end

  assign acq_win = acq_pick & ~cancel;

  // Move the winner behind every other input
  always @(*) begin : reorder_inputs
    integer mine;
    integer other;
    integer pair;
    pair = 0;
    for (mine = 0; mine < NP; mine = mine + 1) begin
      for (other = mine + 1; other < NP; other = other + 1) begin
        if (acq_win[mine]) begin
          ahead_next[pair] = 1'b0;
        end else if (acq_win[other]) begin
          ahead_next[pair] = 1'b1;
        end else begin
          ahead_next[pair] = ahead_reg[pair];
        end
        pair = pair + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ahead_reg <= {PAIRS{1'b1}};
    end else begin
      ahead_reg <= ahead_next;
    end
  end

  // Compare the keys once for every output
  // A grade is compared only between two requests of the graded class, and a
  // graded request against another of the same network goes by the aged bit
  // alone. An M_RSP head then waits for its turn beside the oldest M_REQ
  // heads and is never held back by their grades, and likewise a C_REQ head
  // beside old C_RSP heads.
  reg [NP*NP-1:0] outranks;
  reg same_high;
  reg low_wins;
  always @(*) begin : compare_keys
    integer mine;
    integer other;
    for (mine = 0; mine < NP; mine = mine + 1) begin
      for (other = 0; other < NP; other = other + 1) begin
        same_high = high_key[other*HIGH_W+:HIGH_W] == high_key[mine*HIGH_W+:HIGH_W];
        if (graded[other] == graded[mine]) begin
          low_wins = low_key[other*LOW_W+:LOW_W] > low_key[mine*LOW_W+:LOW_W];
        end else begin
          low_wins = low_key[other*LOW_W] && !low_key[mine*LOW_W];
        end
        outranks[mine*NP+other] =
            (high_key[other*HIGH_W+:HIGH_W] > high_key[mine*HIGH_W+:HIGH_W]) || (same_high && low_wins);
      end
    end
  end

  // Arbitrate each output among its highest-ranked requests
  wire [NP*NP-1:0] out_win;
  genvar out_index;
  genvar in_index;
  generate
    for (out_index = 0; out_index < NP; out_index = out_index + 1) begin : g_out
      wire [NP-1:0] column;
      wire [NP-1:0] top;
      for (in_index = 0; in_index < NP; in_index = in_index + 1) begin : g_in
        assign column[in_index] = req_out[in_index*NP+out_index];
      end
      for (in_index = 0; in_index < NP; in_index = in_index + 1) begin : g_top
        assign top[in_index] = column[in_index] && !(|(column & outranks[in_index*NP+:NP]));
      end

      ynk_rr_arb #(
          .NUM_REQ(NP)
      ) u_arb (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (top),
          .advance(1'b1),
          .gnt    (out_win[out_index*NP+:NP])
      );
    end
  endgenerate

  // Count a speculative win only with its VC
  reg vc_won;
  reg counted;
  always @(*) begin : count_grants
    integer output_port;
    integer input_port;
    for (output_port = 0; output_port < NP; output_port = output_port + 1) begin
      for (input_port = 0; input_port < NP; input_port = input_port + 1) begin
        if (req_acq[input_port]) begin
          vc_won = acq_win[input_port];
        end else begin
          vc_won = |(cls_hot[input_port] & out_vc_free[output_port*NUM_VC+:NUM_VC]);
        end
        counted = out_win[output_port*NP+input_port] && !cancel[input_port] &&
            (!req_spec[input_port] || vc_won);
        out_gnt[output_port*NP+input_port] = counted;
        in_gnt[input_port*NP+output_port] = counted;
      end
    end
  end

  // Count waiting cycles per input VC
  // Both limit compares are made on the registered count and its increment,
  // and the grant only picks one of them. The counts are one vector, because
  // an array is inferred as a memory whose reset is only taken under an enable.
  reg [NP*NUM_VC*WAIT_W-1:0] wait_reg;
  reg [NP*NUM_VC-1:0] wait_clear;
  reg [NP*NUM_VC-1:0] wait_full;
  always @(*) begin : wait_select
    integer input_port;
    integer vc;
    for (input_port = 0; input_port < NP; input_port = input_port + 1) begin
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        wait_clear[input_port*NUM_VC+vc] = !vc_busy[input_port*NUM_VC+vc] ||
            (cls_hot[input_port][vc] && (|in_gnt[input_port*NP+:NP]));
        wait_full[input_port*NUM_VC+vc] =
            wait_reg[(input_port*NUM_VC+vc)*WAIT_W+:WAIT_W] == {WAIT_W{1'b1}};
      end
    end
  end

  wire zero_aged = cfg_age_limit == 8'd0;
  wire zero_starve = cfg_starve_limit == 8'd0;

  always @(posedge clk) begin : wait_update
    integer lane;
    if (!rst_n) begin
      wait_reg  <= {NP * NUM_VC * WAIT_W{1'b0}};
      vc_aged   <= {NP * NUM_VC{1'b0}};
      vc_starve <= {NP * NUM_VC{1'b0}};
    end else begin
      for (lane = 0; lane < NP * NUM_VC; lane = lane + 1) begin
        if (wait_clear[lane]) begin
          wait_reg[lane*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
          vc_aged[lane] <= zero_aged;
          vc_starve[lane] <= zero_starve;
        end else if (!wait_full[lane]) begin
          wait_reg[lane*WAIT_W+:WAIT_W] <= wait_reg[lane*WAIT_W+:WAIT_W] + 1'b1;
          vc_aged[lane] <= (wait_reg[lane*WAIT_W+:WAIT_W] + 1'b1) >= cfg_age_limit;
          vc_starve[lane] <= (wait_reg[lane*WAIT_W+:WAIT_W] + 1'b1) >= cfg_starve_limit;
        end else begin
          vc_aged[lane]   <= wait_reg[lane*WAIT_W+:WAIT_W] >= cfg_age_limit;
          vc_starve[lane] <= wait_reg[lane*WAIT_W+:WAIT_W] >= cfg_starve_limit;
        end
      end
    end
  end

endmodule
