// Input route checks and requests
`include "ynk_defs.vh"

module ynk_input_route #(
    parameter NUM_PORTS = 5,
    parameter HAS_M     = 0,
    parameter LT_PICK   = 1
) (
    input wire clk,
    input wire rst_n,
    input wire [`YNK_PORT_WIDTH-1:0] in_port,

    // Configuration
    input wire [                 `YNK_COORD_W-1:0] coord_x,
    input wire [                 `YNK_COORD_W-1:0] coord_y,
    input wire [                    `YNK_RX_W-1:0] cfg_route,
    input wire [`YNK_NUM_MESH_PORTS*`YNK_RX_W-1:0] nbr_export,
    input wire [          `YNK_NUM_MESH_PORTS-1:0] link_up,
    input wire                                     tile_ni_reset,
    input wire [                  `YNK_NUM_VC-1:0] cfg_drain_prio,
    input wire [                  `YNK_NUM_VC-1:0] vc_aged,
    input wire [                  `YNK_NUM_VC-1:0] vc_starve,

    // Arriving flit
    /* verilator lint_off UNUSEDSIGNAL */  // each side reads only its own arrival
    input wire                      lt_valid,
    input wire [`YNK_RF_CTRL_W-1:0] lt_ctrl,
    input wire [     `YNK_NQ_W-1:0] s_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`YNK_RF_CTRL_W-1:0] s_ctrl,

    // Heads, the picked flit and the flit behind it
    input wire [`YNK_NUM_VC*`YNK_RF_CTRL_W-1:0] head_ctrls,
    input wire [             `YNK_RF_CTRL_W-1:0] sel_ctrl,
    input wire [             `YNK_RF_CTRL_W-1:0] behind_ctrl,
    input wire                                   behind_fifo,
    input wire                                   behind_snoop,

    // VC state
    input wire [                   `YNK_NUM_VC-1:0] has_fifo,
    input wire [                   `YNK_NUM_VC-1:0] has_flit,
    input wire [                   `YNK_NUM_VC-1:0] popped_now,
    input wire [                   `YNK_NUM_VC-1:0] idle_vcs,
    input wire [                   `YNK_NUM_VC-1:0] uni_vcs,
    input wire [                   `YNK_NUM_VC-1:0] bcast_vcs,
    input wire [`YNK_NUM_VC*`YNK_PORT_WIDTH-1:0] out_ports,
    input wire [                     NUM_PORTS-1:0] pend_ports,
    input wire [                     NUM_PORTS-1:0] todo_ports,
    input wire                                      todo_valid,
    input wire                                      snoop_whole,

    // Output state
    input wire [NUM_PORTS*`YNK_NUM_VC-1:0] out_credit_ok,
    input wire [NUM_PORTS*`YNK_NUM_VC-1:0] out_pkt_ok,
    input wire [NUM_PORTS*`YNK_NUM_VC-1:0] out_vc_free,
    input wire [            NUM_PORTS-1:0] out_tx_ok,

    // Arrival class and route of the picked head
    output wire [    `YNK_NUM_VC-1:0] arr_cls,
    output wire                       arr_drop,
    output wire [`YNK_PORT_WIDTH-1:0] rc_out_port,
    output wire [`YNK_PORT_WIDTH-1:0] rc_la_next,
    output wire [`YNK_EVT_CODE_W-1:0] rc_drop_code,
    output wire [                2:0] rc_drop_reason,
    output wire                       rc_bcast,
    output wire [      NUM_PORTS-1:0] snoop_set,

    // Pick eligibility and requests of every VC
    output reg [           `YNK_NUM_VC-1:0] elig,
    output reg [         `YNK_NUM_VC*4-1:0] pick_key,
    output reg [`YNK_NUM_VC*NUM_PORTS-1:0] vc_req,
    output reg [           `YNK_NUM_VC-1:0] vc_spec,
    output reg [           `YNK_NUM_VC-1:0] vc_drop,
    output reg                              snoop_acq,
    output reg                              snoop_part,
    output reg                              snoop_set_ok,
    output reg [             NUM_PORTS-1:0] snoop_set_now,
    output reg                              snoop_trim,
    output reg                              snoop_trim_part,
    output reg [             NUM_PORTS-1:0] snoop_take
);

  localparam NUM_VC = `YNK_NUM_VC;
  localparam NP = NUM_PORTS;
  localparam CTRL_W = `YNK_RF_CTRL_W;
  localparam PORT_W = `YNK_PORT_WIDTH;
  localparam CLS_W = `YNK_CLS_WIDTH;
  localparam CODE_W = `YNK_EVT_CODE_W;
  localparam NQ_W = `YNK_NQ_W;
  localparam NR_W = `YNK_NR_W;
  localparam NUM_MESH = `YNK_NUM_MESH_PORTS;
  localparam [NP-1:0] PORT_ONE = 1;

  // Mask the own C bits of failed links here
  // Every input unit builds its own copy, because the one in the router
  // drives the route compute of every input and is too slow at that load.
  wire [`YNK_RX_W-1:0] own_export;

  ynk_own_export u_own_export (
      .cfg_route    (cfg_route),
      .link_up      (link_up),
      .tile_ni_reset(tile_ni_reset),
      .own_export   (own_export)
  );

  // Route every head, the flit behind the pick, the pick and the arrival
  // A mesh arrival is routed once in LT. An NI arrival is checked for every
  // output port at once (LA_FIXED), because its flit reaches the router only
  // in SA.
  localparam BEHIND = NUM_VC;
  localparam PICKED = NUM_VC + 1;
  localparam ARRIVAL = NUM_VC + 2;
  localparam NUM_ARRIVAL = (LT_PICK != 0) ? 1 : NP;
  localparam NUM_CHECK = ARRIVAL + NUM_ARRIVAL;

  wire [CTRL_W-1:0] arrival_ctrl = (LT_PICK != 0) ? lt_ctrl : s_ctrl;
  wire [NUM_CHECK*CTRL_W-1:0] check_ctrl = {{NUM_ARRIVAL{arrival_ctrl}}, sel_ctrl, behind_ctrl, head_ctrls};

  /* verilator lint_off UNUSEDSIGNAL */  // each check reads only some results
  wire [NUM_CHECK*PORT_W-1:0] check_out_port;
  wire [NUM_CHECK*PORT_W-1:0] check_la_next;
  wire [NUM_CHECK-1:0] check_drop;
  wire [NUM_CHECK*CODE_W-1:0] check_drop_code;
  wire [NUM_CHECK*3-1:0] check_drop_reason;
  wire [NUM_CHECK-1:0] check_bcast;
  wire [NUM_CHECK*NP-1:0] check_set;
  wire [NUM_CHECK-1:0] check_trim;
  wire [NUM_CHECK*CODE_W-1:0] check_trim_code;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar check;
  generate
    for (check = 0; check < NUM_CHECK; check = check + 1) begin : g_check
      ynk_route_compute #(
          .NUM_PORTS(NP),
          .HAS_M    (HAS_M),
          .LA_FIXED (((LT_PICK == 0) && (check >= ARRIVAL)) ? check - ARRIVAL : -1)
      ) u_route (
          .in_port        (in_port),
          .coord_x        (coord_x),
          .coord_y        (coord_y),
          .own_export     (own_export),
          .nbr_export     (nbr_export),
          .head_ctrl      (check_ctrl[check*CTRL_W+:CTRL_W]),
          .out_port       (check_out_port[check*PORT_W+:PORT_W]),
          .la_next        (check_la_next[check*PORT_W+:PORT_W]),
          .drop           (check_drop[check]),
          .drop_code      (check_drop_code[check*CODE_W+:CODE_W]),
          .drop_reason    (check_drop_reason[check*3+:3]),
          .bcast          (check_bcast[check]),
          .bcast_set      (check_set[check*NP+:NP]),
          .bcast_trim     (check_trim[check]),
          .bcast_trim_code(check_trim_code[check*CODE_W+:CODE_W])
      );
    end
  endgenerate

  wire [NUM_VC-1:0] head_drop = check_drop[NUM_VC-1:0];
  wire behind_drop = check_drop[BEHIND];
  assign snoop_set = check_set[`YNK_CLS_C_SNP*NP+:NP];

  assign rc_out_port = check_out_port[PICKED*PORT_W+:PORT_W];
  assign rc_la_next = check_la_next[PICKED*PORT_W+:PORT_W];
  assign rc_drop_code = check_drop_code[PICKED*CODE_W+:CODE_W];
  assign rc_drop_reason = check_drop_reason[PICKED*3+:3];
  assign rc_bcast = check_bcast[PICKED];

  // Pair each trim flag with its kind, set for PART_DROP
  /* verilator lint_off UNUSEDSIGNAL */  // only the snoop VC and the arrival are read
  wire [NUM_CHECK*2-1:0] check_trim_word;
  /* verilator lint_on UNUSEDSIGNAL */
  generate
    for (check = 0; check < NUM_CHECK; check = check + 1) begin : g_trim_kind
      assign check_trim_word[check*2+:2] = {
        check_trim[check], check_trim_code[check*CODE_W+:CODE_W] == `YNK_EVT_PART_DROP
      };
    end
  endgenerate

  // Describe a flit by its request bundle
  function [NQ_W-1:0] bundle_of;
    /* verilator lint_off UNUSEDSIGNAL */  // only the request fields are read
    input [CTRL_W-1:0] ctrl;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      bundle_of = {NQ_W{1'b0}};
      bundle_of[`YNK_NQ_CLS] = 5'd1 << ctrl[`YNK_RF_CLS];
      bundle_of[`YNK_NQ_PORT] = 6'd1 << ctrl[`YNK_RF_LA_PORT];
      bundle_of[`YNK_NQ_HEAD] = ctrl[`YNK_RF_HEAD];
      bundle_of[`YNK_NQ_TAIL] = ctrl[`YNK_RF_TAIL];
      bundle_of[`YNK_NQ_BCAST] = ctrl[`YNK_RF_BCAST];
    end
  endfunction

  // Take the bundle of the flit in SA
  // A mesh input builds it in LT from the link flit, with the broadcast set
  // of a snoop head. The NI registers it beside its output flit, so an L or M
  // arrival has no registered set and acquires a cycle later from its VC.
  /* verilator lint_off UNUSEDSIGNAL */  // the pop reads the tail from the flit
  wire [NQ_W-1:0] arr_req;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NP-1:0] arr_set;
  wire arr_set_ok;
  wire arr_trim;
  wire arr_trim_part;
  /* verilator lint_off UNUSEDSIGNAL */  // M is not a port of a 5-port router
  wire [5:0] arr_port_all = arr_req[`YNK_NQ_PORT];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NP-1:0] arr_ports = arr_port_all[NP-1:0];
  generate
    if (LT_PICK != 0) begin : g_lt_bundle
      reg [NQ_W-1:0] arr_req_reg;
      reg [NP-1:0] arr_set_reg;
      reg arr_trim_reg;
      reg arr_trim_part_reg;
      reg arr_drop_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          arr_req_reg       <= {NQ_W{1'b0}};
          arr_set_reg       <= {NP{1'b0}};
          arr_trim_reg      <= 1'b0;
          arr_trim_part_reg <= 1'b0;
          arr_drop_reg      <= 1'b0;
        end else begin
          arr_req_reg       <= lt_valid ? bundle_of(lt_ctrl) : {NQ_W{1'b0}};
          arr_set_reg       <= check_set[ARRIVAL*NP+:NP];
          arr_trim_reg      <= check_trim_word[ARRIVAL*2+1];
          arr_trim_part_reg <= check_trim_word[ARRIVAL*2];
          arr_drop_reg      <= check_drop[ARRIVAL];
        end
      end

      assign arr_req = arr_req_reg;
      assign arr_set = arr_set_reg;
      assign arr_set_ok = 1'b1;
      assign arr_trim = arr_trim_reg;
      assign arr_trim_part = arr_trim_part_reg;
      assign arr_drop = arr_drop_reg;
    end else begin : g_ni_bundle
      // Let the one-hot port of the NI bundle choose among the per-port
      // drops, so neither the port decode nor the head select of the VC is on
      // the path into the cancel. A port code with no one-hot bit is dropped
      // as a bad port.
      wire [NP-1:0] drop_at = check_drop[NUM_CHECK-1:ARRIVAL];
      assign arr_drop = |(arr_ports & drop_at) || (arr_ports == {NP{1'b0}});
      assign arr_req = s_req;
      assign arr_set = {NP{1'b0}};
      assign arr_set_ok = 1'b0;
      assign arr_trim = 1'b0;
      assign arr_trim_part = 1'b0;
    end
  endgenerate

  assign arr_cls = arr_req[`YNK_NQ_CLS];

  // Describe each VC head for the next cycle, if it is not popped now
  // An empty VC describes the arrival, which is the head next cycle when it
  // is written.
  /* verilator lint_off UNUSEDSIGNAL */  // only the request fields are read
  reg [CTRL_W-1:0] head;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [NP-1:0] stay_ports[0:NUM_VC-1];
  reg [NUM_VC-1:0] stay_head;
  reg [NUM_VC-1:0] stay_bcast;
  always @(*) begin : describe_heads
    integer vc;
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      head = head_ctrls[vc*CTRL_W+:CTRL_W];
      if (has_fifo[vc]) begin
        stay_head[vc] = head[`YNK_RF_HEAD];
        stay_bcast[vc] = head[`YNK_RF_BCAST] && (vc[CLS_W-1:0] == `YNK_CLS_C_SNP);
        stay_ports[vc] = (PORT_ONE << head[`YNK_RF_LA_PORT]);
      end else begin
        stay_head[vc] = arr_req[`YNK_NQ_HEAD];
        stay_bcast[vc] = arr_req[`YNK_NQ_BCAST] && (vc[CLS_W-1:0] == `YNK_CLS_C_SNP);
        stay_ports[vc] = arr_ports;
      end
    end
  end

  // Describe the flit behind the picked head, for the cycle after its pop
  wire [NP-1:0] behind_ports = behind_fifo ? (PORT_ONE << behind_ctrl[`YNK_RF_LA_PORT]) : arr_ports;
  wire behind_head = behind_fifo ? behind_ctrl[`YNK_RF_HEAD] : arr_req[`YNK_NQ_HEAD];
  wire behind_bcast = (behind_fifo ? behind_ctrl[`YNK_RF_BCAST] : arr_req[`YNK_NQ_BCAST]) && behind_snoop;

  // Register both descriptions and which VC was popped
  // The drop decision is registered with the descriptions, so route compute
  // is off the path from the pick to the cancel.
  reg [NP-1:0] stay_ports_reg[0:NUM_VC-1];
  reg [NUM_VC-1:0] stay_head_reg;
  reg [NUM_VC-1:0] stay_bcast_reg;
  reg [NP-1:0] stay_set_reg;
  reg stay_trim_reg;
  reg stay_trim_part_reg;
  reg [NUM_VC-1:0] stay_drop_reg;
  reg [NP-1:0] pop_ports_reg;
  reg pop_head_reg;
  reg pop_bcast_reg;
  reg pop_drop_reg;
  reg [NUM_VC-1:0] popped_reg;
  always @(posedge clk) begin : register_requests
    integer vc;
    if (!rst_n) begin
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        stay_ports_reg[vc] <= {NP{1'b0}};
      end
      stay_head_reg <= {NUM_VC{1'b0}};
      stay_bcast_reg <= {NUM_VC{1'b0}};
      stay_set_reg <= {NP{1'b0}};
      stay_trim_reg <= 1'b0;
      stay_trim_part_reg <= 1'b0;
      stay_drop_reg <= {NUM_VC{1'b0}};
      pop_ports_reg <= {NP{1'b0}};
      pop_head_reg <= 1'b0;
      pop_bcast_reg <= 1'b0;
      pop_drop_reg <= 1'b0;
      popped_reg <= {NUM_VC{1'b0}};
    end else begin
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        stay_ports_reg[vc] <= stay_ports[vc];
      end
      stay_head_reg <= stay_head;
      stay_bcast_reg <= stay_bcast;
      stay_set_reg <= snoop_set;
      {stay_trim_reg, stay_trim_part_reg} <= check_trim_word[`YNK_CLS_C_SNP*2+:2];

      // The unicast drop checks never read the member bit, so an NI reset
      // cannot leave this decision stale. The other bits they read change at
      // a commit, when every router outside drain exclude is empty.
      stay_drop_reg <= head_drop;
      pop_ports_reg <= behind_ports;
      pop_head_reg <= behind_head;
      pop_bcast_reg <= behind_bcast;
      pop_drop_reg <= behind_drop;
      popped_reg <= popped_now;
    end
  end

  // Gather the output state of every VC by port
  reg [NUM_VC*NP-1:0] credit_col;
  reg [NUM_VC*NP-1:0] free_col;
  reg [NUM_VC*NP-1:0] snoop_room;
  always @(*) begin : gather_columns
    integer vc;
    integer port;
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      for (port = 0; port < NP; port = port + 1) begin
        credit_col[vc*NP+port] = out_credit_ok[port*NUM_VC+vc] && out_tx_ok[port];
        free_col[vc*NP+port] = out_vc_free[port*NUM_VC+vc];
        snoop_room[vc*NP+port] = out_pkt_ok[port*NUM_VC+vc] && out_vc_free[port*NUM_VC+vc];
      end
    end
  end

  // Drop a failed link from a registered set, as route compute does
  /* verilator lint_off UNUSEDSIGNAL */  // only the C bits are read
  wire [NR_W-1:0] own_dom = own_export[`YNK_RX_DOM];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NP-1:0] set_live = {{(NP - NUM_MESH) {1'b1}}, own_dom[`YNK_NR_C]};

  // Take the branches still owed by a snoop head, once some have started
  wire [NP-1:0] snoop_left = (todo_valid ? todo_ports : stay_set_reg) & set_live;
  wire [NP-1:0] snoop_room_now = snoop_room[`YNK_CLS_C_SNP*NP+:NP] & credit_col[`YNK_CLS_C_SNP*NP+:NP];
  wire snoop_known = has_fifo[`YNK_CLS_C_SNP] && (todo_valid || !popped_reg[`YNK_CLS_C_SNP]);

  // Let a stored snoop head into the pick only when it can send a copy
  // A head whose packet is all in its VC needs room on one branch, any other
  // head on its whole set. An empty set enters to be consumed.
  reg snoop_ready;
  always @(*) begin
    if (snoop_left == {NP{1'b0}}) begin
      snoop_ready = 1'b1;
    end else if (snoop_whole) begin
      snoop_ready = |(snoop_left & snoop_room_now);
    end else begin
      snoop_ready = (snoop_left & ~snoop_room_now) == {NP{1'b0}};
    end
  end

  // Estimate eligibility per VC from registered output state
  /* verilator lint_off UNUSEDSIGNAL */  // only the request fields are read
  reg [CTRL_W-1:0] est_head;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PORT_W-1:0] est_port;
  reg [NP-1:0] col_credit;
  reg [NP-1:0] col_vc_free;
  always @(*) begin : estimate_eligibility
    integer vc;
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      est_head = head_ctrls[vc*CTRL_W+:CTRL_W];
      col_credit = credit_col[vc*NP+:NP];
      col_vc_free = free_col[vc*NP+:NP];
      est_port = uni_vcs[vc] ? out_ports[vc*PORT_W+:PORT_W] : est_head[`YNK_RF_LA_PORT];
      if (idle_vcs[vc]) begin
        if ((vc[CLS_W-1:0] == `YNK_CLS_C_SNP) && snoop_known && est_head[`YNK_RF_HEAD] &&
            est_head[`YNK_RF_BCAST]) begin
          elig[vc] = snoop_ready;
        end else if (!est_head[`YNK_RF_HEAD] || est_head[`YNK_RF_BCAST] || (est_port >= NP)) begin
          elig[vc] = has_flit[vc];
        end else begin
          elig[vc] = has_flit[vc] && col_credit[est_port] && col_vc_free[est_port];
        end
      end else if (uni_vcs[vc]) begin
        elig[vc] = has_flit[vc] && (est_port < NP) && col_credit[est_port];
      end else if (bcast_vcs[vc]) begin
        elig[vc] = has_flit[vc] && (|(pend_ports & col_credit));
      end else begin
        elig[vc] = has_flit[vc];
      end
    end
  end

  // Rank by drain, starving domain, memory network and age
  always @(*) begin : rank_vcs
    integer vc;
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      pick_key[vc*4+:4] = {
        cfg_drain_prio[vc],
        vc_starve[vc] && (vc < `YNK_CLS_M_REQ),
        vc >= `YNK_CLS_M_REQ,
        vc_aged[vc]
      };
    end
  end

  // Form the request of every VC from registers
  // Modes, occupancy and credits are the SA-time registers. A head after a pop
  // in the last cycle takes the description of the flit behind. A broadcast
  // head acquires only from a registered set, and every port it takes needs a
  // free VC and packet credits. A dropped head still requests and its cancel kills
  // the grant, which keeps route compute off the path into the arbiters.
  reg [NP-1:0] vc_ports;
  reg [NP-1:0] hd_ports;
  reg hd_head;
  reg hd_bcast;
  always @(*) begin : form_requests
    integer vc;
    snoop_acq = 1'b0;
    snoop_part = 1'b0;
    snoop_set_ok = 1'b0;
    snoop_set_now = {NP{1'b0}};
    snoop_trim = 1'b0;
    snoop_trim_part = 1'b0;
    snoop_take = {NP{1'b0}};
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      if (!has_fifo[vc]) begin
        hd_ports = arr_ports;
        hd_head  = arr_req[`YNK_NQ_HEAD];
        hd_bcast = arr_req[`YNK_NQ_BCAST] && (vc[CLS_W-1:0] == `YNK_CLS_C_SNP);
        vc_drop[vc] = 1'b0;
      end else if ((vc[CLS_W-1:0] == `YNK_CLS_C_SNP) && todo_valid) begin
        hd_ports = {NP{1'b0}};
        hd_head  = 1'b1;
        hd_bcast = 1'b1;
        vc_drop[vc] = 1'b0;
      end else if (popped_reg[vc]) begin
        hd_ports = pop_ports_reg;
        hd_head  = pop_head_reg;
        hd_bcast = pop_bcast_reg;
        vc_drop[vc] = pop_drop_reg;
      end else begin
        hd_ports = stay_ports_reg[vc];
        hd_head  = stay_head_reg[vc];
        hd_bcast = stay_bcast_reg[vc];
        vc_drop[vc] = stay_drop_reg[vc];
      end

      // Drop a head for a link that failed after its decision was registered
      if ((hd_ports[NUM_MESH-1:0] & ~link_up) != {NUM_MESH{1'b0}}) begin
        vc_drop[vc] = 1'b1;
      end
      vc_spec[vc] = idle_vcs[vc] && hd_head;
      vc_ports = {NP{1'b0}};
      if (vc_spec[vc] && hd_bcast) begin
        // Count a port lost to a failed link since the set was registered
        // as a CONN_DROP trim, as route compute would count it
        if (has_fifo[vc]) begin
          snoop_set_ok    = snoop_known;
          snoop_set_now   = snoop_left;
          snoop_part      = snoop_known && snoop_whole;
          snoop_trim      = stay_trim_reg || ((stay_set_reg & ~set_live) != {NP{1'b0}});
          snoop_trim_part = stay_trim_part_reg;
        end else begin
          snoop_set_ok    = arr_set_ok;
          snoop_set_now   = arr_set & set_live;
          snoop_trim      = arr_trim || ((arr_set & ~set_live) != {NP{1'b0}});
          snoop_trim_part = arr_trim_part;
        end

        // Take every branch with room once the packet is all here, else the
        // whole set at once
        if (snoop_part) begin
          snoop_take = snoop_set_now & snoop_room[vc*NP+:NP];
          snoop_acq  = snoop_take != {NP{1'b0}};
        end else begin
          snoop_acq = snoop_set_ok && (snoop_set_now != {NP{1'b0}}) &&
              ((snoop_set_now & ~snoop_room[vc*NP+:NP]) == {NP{1'b0}});
          snoop_take = snoop_acq ? snoop_set_now : {NP{1'b0}};
        end
        vc_ports = snoop_take;
      end else if (vc_spec[vc]) begin
        vc_ports = hd_ports;
      end else if (uni_vcs[vc]) begin
        vc_ports = (PORT_ONE << out_ports[vc*PORT_W+:PORT_W]);
      end else if (bcast_vcs[vc]) begin
        vc_ports = pend_ports;
      end
      vc_req[vc*NP+:NP] = has_flit[vc] ? (vc_ports & credit_col[vc*NP+:NP]) : {NP{1'b0}};
    end
  end

endmodule
