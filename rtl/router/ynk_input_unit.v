// Router input unit
`include "ynk_defs.vh"

module ynk_input_unit #(
    parameter FLIT_WIDTH = `YNK_FLIT_WIDTH,
    parameter VC_DEPTH   = `YNK_VC_DEPTH,
    parameter NUM_PORTS  = 5,
    parameter HAS_M      = 0,
    parameter LT_PICK    = 1
) (
    input wire clk,
    input wire rst_n,
    input wire [`YNK_PORT_WIDTH-1:0] in_port,

    // Configuration
    input wire [                 `YNK_COORD_W-1:0] coord_x,
    input wire [                 `YNK_COORD_W-1:0] coord_y,
    input wire [                    `YNK_RX_W-1:0] cfg_route,
    input wire [`YNK_NUM_MESH_PORTS*`YNK_RX_W-1:0] nbr_export,
    input wire [                  `YNK_NUM_VC-1:0] cfg_drain_prio,
    input wire [          `YNK_NUM_MESH_PORTS-1:0] link_present,
    input wire [          `YNK_NUM_MESH_PORTS-1:0] link_failed,
    input wire                                     tile_ni_reset,
    input wire [                 `YNK_STAMP_W-1:0] net_tick,

    // Link traversal view of the next flit
    /* verilator lint_off UNUSEDSIGNAL */  // read only when LT_PICK is set
    input wire                      lt_valid,
    input wire [`YNK_RF_CTRL_W-1:0] lt_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Flit in the allocation stage, with the NI request bundle on L and M
    input wire                             s_valid,
    input wire [`YNK_RF_W(FLIT_WIDTH)-1:0] s_flit,
    /* verilator lint_off UNUSEDSIGNAL */  // read only when LT_PICK is clear
    input wire [            `YNK_NQ_W-1:0] s_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                             s_accept,
    input wire                             close,

    // Output state
    input wire [          `YNK_NUM_VC-1:0] vc_aged,
    input wire [          `YNK_NUM_VC-1:0] vc_starve,
    input wire [NUM_PORTS*`YNK_NUM_VC-1:0] out_credit_ok,
    input wire [NUM_PORTS*`YNK_NUM_VC-1:0] out_pkt_ok,
    input wire [NUM_PORTS*`YNK_NUM_VC-1:0] out_vc_free,
    input wire [            NUM_PORTS-1:0] out_tx_ok,

    // Request to the allocator
    output reg  [       NUM_PORTS-1:0] req_out,
    output wire [  `YNK_CLS_WIDTH-1:0] req_cls,
    output wire                        req_spec,
    output wire [      `YNK_AGE_W-1:0] req_age,
    output wire [      `YNK_AGE_W-1:0] req_crsp_age,
    output wire [`YNK_SNOOP_AGE_W-1:0] req_snoop_age,
    output wire                        req_acq,
    output wire [       NUM_PORTS-1:0] acq_set,
    output wire                        req_head,
    output wire                        req_tail,
    output wire                        cancel,
    output wire [     `YNK_NUM_VC-1:0] vc_busy,

    // Grants from the allocator
    input wire [NUM_PORTS-1:0] gnt_out,
    input wire                 acq_win,

    // Switch traversal
    output wire [`YNK_RF_W(FLIT_WIDTH)-1:0] st_flit,

    // Credit return and status
    output wire                       credit_valid,
    output wire [ `YNK_CLS_WIDTH-1:0] credit_vc,
    output wire                       rx_empty,
    output wire [    `YNK_NUM_VC-1:0] cls_busy,
    output reg                        evt_valid,
    output reg  [`YNK_EVT_CODE_W-1:0] evt_code,
    output reg  [`YNK_EVT_DATA_W-1:0] evt_data
);

  localparam NUM_VC = `YNK_NUM_VC;
  localparam NP = NUM_PORTS;
  localparam CTRL_W = `YNK_RF_CTRL_W;
  localparam PORT_W = `YNK_PORT_WIDTH;
  localparam CLS_W = `YNK_CLS_WIDTH;
  localparam PTR_W = (VC_DEPTH > 1) ? $clog2(VC_DEPTH) : 1;
  localparam COUNT_W = $clog2(VC_DEPTH + 1);
  localparam integer LAST_INDEX = VC_DEPTH - 1;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_INDEX[PTR_W-1:0];
  localparam KEY_W = 4;

  // VC modes
  localparam MODE_W = 2;
  localparam [1:0] MODE_IDLE = 2'd0;
  localparam [1:0] MODE_UNI = 2'd1;
  localparam [1:0] MODE_BCAST = 2'd2;
  localparam [1:0] MODE_DROP = 2'd3;

  localparam [2:0] REASON_CONN = 3'd3;
  localparam [2:0] REASON_PART = 3'd4;
  localparam [2:0] REASON_STRAY = 3'd7;

  // Per-VC state
  // Keep the VC counts, pointers, modes and ports in vectors. As arrays they
  // are inferred as memories, and their reset comes back folded into flop
  // enables and D logic, which gate-level simulation may not clear from X.
  reg [NUM_VC*COUNT_W-1:0] vc_count_reg;
  reg [NUM_VC*PTR_W-1:0] rd_ptr_reg;
  reg [NUM_VC*PTR_W-1:0] wr_ptr_reg;
  reg [NUM_VC*MODE_W-1:0] mode_reg;
  reg [NUM_VC*PORT_W-1:0] out_reg;
  reg [NUM_VC*PORT_W-1:0] la_reg;
  reg [NUM_VC-1:0] open_reg;
  reg [NUM_VC-1:0] closing_reg;

  // Broadcast state of the snoop VC
  reg [NP-1:0] set_reg;
  reg [NP-1:0] pend_reg;
  reg [NP-1:0] todo_reg;
  reg todo_valid_reg;
  reg [COUNT_W-1:0] tails_reg;
  reg [PTR_W-1:0] snoop_rd_reg;
  reg trim_logged_reg;

  wire [NUM_VC-1:0] arr_cls;
  wire arrive_any = s_valid && !close;

  // Find the head of every VC
  reg [NUM_VC-1:0] has_fifo;
  reg [NUM_VC-1:0] synth;
  reg [NUM_VC-1:0] from_arrival;
  reg [NUM_VC-1:0] arrive;
  reg [NUM_VC-1:0] has_flit;
  reg [NUM_VC-1:0] deep;
  always @(*) begin : find_head
    integer vc;
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      arrive[vc] = arrive_any && arr_cls[vc];
      has_fifo[vc] = vc_count_reg[vc*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}};
      synth[vc] = !has_fifo[vc] && open_reg[vc] && closing_reg[vc];
      from_arrival[vc] = !has_fifo[vc] && !synth[vc] && arrive[vc];
      has_flit[vc] = has_fifo[vc] || synth[vc] || arrive[vc];
      deep[vc] = vc_count_reg[vc*COUNT_W+:COUNT_W] > 1;
    end
  end

  wire [NUM_VC*CTRL_W-1:0] head_ctrls;
  wire [CTRL_W-1:0] head_ctrl[0:NUM_VC-1];
  genvar head_vc;
  generate
    for (head_vc = 0; head_vc < NUM_VC; head_vc = head_vc + 1) begin : g_head
      assign head_ctrl[head_vc] = head_ctrls[head_vc*CTRL_W+:CTRL_W];
    end
  endgenerate

  // Pick one VC per input a cycle ahead
  wire [NUM_VC-1:0] elig;
  wire [NUM_VC*KEY_W-1:0] pick_key;
  wire [NUM_VC-1:0] pick_req;
  wire [NUM_VC-1:0] pick_next;
  reg [NUM_VC-1:0] pick_reg;

  ynk_prio_rr #(
      .NUM_REQ(NUM_VC),
      .KEY_W  (KEY_W)
  ) u_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (pick_req),
      .key  (pick_key),
      .gnt  (pick_next)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_reg <= {NUM_VC{1'b0}};
    end else begin
      pick_reg <= pick_next;
    end
  end

  wire [NUM_VC-1:0] pick;
  wire [NUM_VC-1:0] pick_held = pick_reg;
  wire use_arrival;
  generate
    if (LT_PICK != 0) begin : g_lt_pick
      // Let the flit now in LT compete for an empty VC
      wire [NUM_VC-1:0] lt_arrive;
      genvar lane;
      for (lane = 0; lane < NUM_VC; lane = lane + 1) begin : g_lane
        assign lt_arrive[lane] = lt_valid && (lt_ctrl[`YNK_RF_CLS] == lane);
      end
      assign pick_req = elig | (lt_arrive & ~has_flit);
      assign pick = pick_reg;
      assign use_arrival = 1'b0;
    end else begin : g_sa_pick
      // Pick among held flits and fall back to the arriving class when the
      // picked VC is empty. The NI shows the class only in SA, and
      // arbitrating there does not fit the cycle. The choice is made from
      // registers only, so the late NI flit meets the pick in the last mux of
      // each select.
      assign pick_req = elig;
      assign use_arrival = !(|(pick_reg & (has_fifo | synth)));
      assign pick = use_arrival ? arrive : pick_reg;
    end
  endgenerate

  // Read the snoop VC at its own pointer, which runs ahead of the front
  // while a group of branches resends a packet that is kept for later ones
  reg [PTR_W-1:0] read_ptr[0:NUM_VC-1];
  always @(*) begin : read_pointers
    integer vc;
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      read_ptr[vc] = (vc[CLS_W-1:0] == `YNK_CLS_C_SNP) ? snoop_rd_reg : rd_ptr_reg[vc*PTR_W+:PTR_W];
    end
  end

  // Select the picked VC
  localparam SEL_W = CTRL_W + 2 + PORT_W + CLS_W + PTR_W + 2;
  reg [NUM_VC*SEL_W-1:0] vc_word;
  always @(*) begin : pack_vcs
    integer vc;
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      vc_word[vc*SEL_W+:SEL_W] = {
        from_arrival[vc],
        synth[vc],
        read_ptr[vc],
        vc[CLS_W-1:0],
        la_reg[vc*PORT_W+:PORT_W],
        mode_reg[vc*MODE_W+:MODE_W],
        head_ctrl[vc]
      };
    end
  end

  function [SEL_W-1:0] select_vc;
    input [NUM_VC-1:0] onehot;
    input [NUM_VC*SEL_W-1:0] words;
    integer vc;
    begin
      select_vc = {SEL_W{1'b0}};
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        select_vc = select_vc | ({SEL_W{onehot[vc]}} & words[vc*SEL_W+:SEL_W]);
      end
    end
  endfunction

  wire [SEL_W-1:0] held_word = select_vc(pick_held, vc_word);
  wire [SEL_W-1:0] arrival_word = select_vc(arrive, vc_word);
  wire [SEL_W-1:0] sel_word = use_arrival ? arrival_word : held_word;

  wire [CLS_W-1:0] pick_cls;
  wire [CTRL_W-1:0] sel_ctrl;
  wire [1:0] sel_mode;
  wire [PORT_W-1:0] sel_la;
  wire [PTR_W-1:0] sel_slot;
  wire sel_synth;
  wire sel_from_arrival;
  assign {sel_from_arrival, sel_synth, sel_slot, pick_cls, sel_la, sel_mode, sel_ctrl} = sel_word;

  wire pick_live = |(pick & has_flit);

  // Read heads, the flit behind the pick and the ST flit
  wire [PORT_W-1:0] rc_la_next;
  wire kind_uhead;
  wire [NUM_VC-1:0] write = arrive & {NUM_VC{s_accept}};
  reg [NUM_VC*PTR_W-1:0] rd_ptrs;
  reg [NUM_VC*PTR_W-1:0] wr_ptrs;
  reg [NUM_VC-1:0] idle_vcs;
  reg [NUM_VC-1:0] uni_vcs;
  reg [NUM_VC-1:0] bcast_vcs;
  reg [NUM_VC*PORT_W-1:0] out_ports;
  always @(*) begin : flatten_state
    integer vc;
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      rd_ptrs[vc*PTR_W+:PTR_W] = read_ptr[vc];
      wr_ptrs[vc*PTR_W+:PTR_W] = wr_ptr_reg[vc*PTR_W+:PTR_W];
      idle_vcs[vc] = mode_reg[vc*MODE_W+:MODE_W] == MODE_IDLE;
      uni_vcs[vc] = mode_reg[vc*MODE_W+:MODE_W] == MODE_UNI;
      bcast_vcs[vc] = mode_reg[vc*MODE_W+:MODE_W] == MODE_BCAST;
      out_ports[vc*PORT_W+:PORT_W] = out_reg[vc*PORT_W+:PORT_W];
    end
  end

  wire [CTRL_W-1:0] behind_ctrl;
  wire behind_fifo;
  wire behind_snoop;
  wire [`YNK_STAMP_W-1:0] mreq_stamp;
  wire [`YNK_STAMP_W-1:0] snoop_stamp;
  wire [`YNK_STAMP_W-1:0] crsp_stamp;

  ynk_input_buffer #(
      .FLIT_WIDTH(FLIT_WIDTH),
      .VC_DEPTH  (VC_DEPTH),
      .PTR_W     (PTR_W)
  ) u_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .write        (write),
      .s_flit       (s_flit),
      .wr_ptrs      (wr_ptrs),
      .rd_ptrs      (rd_ptrs),
      .has_fifo     (has_fifo),
      .synth        (synth),
      .pick         (pick),
      .deep         (deep),
      .head_ctrls   (head_ctrls),
      .behind_ctrl  (behind_ctrl),
      .behind_fifo  (behind_fifo),
      .behind_snoop (behind_snoop),
      .mreq_stamp   (mreq_stamp),
      .snoop_stamp  (snoop_stamp),
      .crsp_stamp   (crsp_stamp),
      .st_vc_next   (pick_cls),
      .st_slot_next (sel_slot),
      .st_synth_next(sel_synth),
      .st_la_next   (kind_uhead ? rc_la_next : sel_la),
      .st_ctrl_next (sel_ctrl),
      .st_flit      (st_flit)
  );

  // Route the heads and form the requests of every VC
  wire arr_drop;
  wire [PORT_W-1:0] rc_out_port;
  wire [`YNK_EVT_CODE_W-1:0] rc_drop_code;
  wire [2:0] rc_drop_reason;
  wire rc_bcast;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound cover points
  wire [NP-1:0] snoop_set;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_VC*NP-1:0] vc_req;
  wire [NUM_VC-1:0] vc_spec;
  wire [NUM_VC-1:0] vc_drop;
  wire snoop_acq;
  wire snoop_part;
  wire snoop_set_ok;
  wire [NP-1:0] snoop_set_now;
  wire snoop_trim;
  wire snoop_trim_part;
  wire [NP-1:0] snoop_take;
  wire [NUM_VC-1:0] popped_now;

  // Count a packet as whole by a tail in the snoop VC
  // A packet left open by a reset or a failed link has no tail, and a packet
  // that arrives behind it would lend it one, so a closing VC never counts.
  wire snoop_whole = (tails_reg != {COUNT_W{1'b0}}) && !closing_reg[`YNK_CLS_C_SNP];

  ynk_input_route #(
      .NUM_PORTS(NP),
      .HAS_M    (HAS_M),
      .LT_PICK  (LT_PICK)
  ) u_route (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_port        (in_port),
      .coord_x        (coord_x),
      .coord_y        (coord_y),
      .cfg_route      (cfg_route),
      .nbr_export     (nbr_export),
      .link_up        (link_present & ~link_failed),
      .tile_ni_reset  (tile_ni_reset),
      .cfg_drain_prio (cfg_drain_prio),
      .vc_aged        (vc_aged),
      .vc_starve      (vc_starve),
      .lt_valid       (lt_valid),
      .lt_ctrl        (lt_ctrl),
      .s_req          (s_req),
      .s_ctrl         (s_flit[CTRL_W-1:0]),
      .head_ctrls     (head_ctrls),
      .sel_ctrl       (sel_ctrl),
      .behind_ctrl    (behind_ctrl),
      .behind_fifo    (behind_fifo),
      .behind_snoop   (behind_snoop),
      .has_fifo       (has_fifo),
      .has_flit       (has_flit),
      .popped_now     (popped_now),
      .idle_vcs       (idle_vcs),
      .uni_vcs        (uni_vcs),
      .bcast_vcs      (bcast_vcs),
      .out_ports      (out_ports),
      .pend_ports     (pend_reg),
      .todo_ports     (todo_reg),
      .todo_valid     (todo_valid_reg),
      .snoop_whole    (snoop_whole),
      .out_credit_ok  (out_credit_ok),
      .out_pkt_ok     (out_pkt_ok),
      .out_vc_free    (out_vc_free),
      .out_tx_ok      (out_tx_ok),
      .arr_cls        (arr_cls),
      .arr_drop       (arr_drop),
      .rc_out_port    (rc_out_port),
      .rc_la_next     (rc_la_next),
      .rc_drop_code   (rc_drop_code),
      .rc_drop_reason (rc_drop_reason),
      .rc_bcast       (rc_bcast),
      .snoop_set      (snoop_set),
      .elig           (elig),
      .pick_key       (pick_key),
      .vc_req         (vc_req),
      .vc_spec        (vc_spec),
      .vc_drop        (vc_drop),
      .snoop_acq      (snoop_acq),
      .snoop_part     (snoop_part),
      .snoop_set_ok   (snoop_set_ok),
      .snoop_set_now  (snoop_set_now),
      .snoop_trim     (snoop_trim),
      .snoop_trim_part(snoop_trim_part),
      .snoop_take     (snoop_take)
  );

  // Grade the ages of the M_REQ, C_RSP and snoop heads
  // Each age is registered from the head of the cycle before, so after a
  // pop or an arrival into an empty VC it is one cycle late. It only orders
  // heads and never decides a credit or an owner.
  generate
    if (FLIT_WIDTH >= `YNK_STAMP_LSB + `YNK_STAMP_W) begin : g_age
      wire mreq_head = (has_fifo[`YNK_CLS_M_REQ] || from_arrival[`YNK_CLS_M_REQ]) &&
          head_ctrl[`YNK_CLS_M_REQ][`YNK_RF_HEAD];
      wire crsp_head = (has_fifo[`YNK_CLS_C_RSP] || from_arrival[`YNK_CLS_C_RSP]) &&
          head_ctrl[`YNK_CLS_C_RSP][`YNK_RF_HEAD];
      wire snoop_head = (has_fifo[`YNK_CLS_C_SNP] || from_arrival[`YNK_CLS_C_SNP]) &&
          head_ctrl[`YNK_CLS_C_SNP][`YNK_RF_HEAD];

      wire [`YNK_STAMP_W-1:0] mreq_ticks = net_tick - mreq_stamp;
      wire [`YNK_STAMP_W-1:0] crsp_ticks = net_tick - crsp_stamp;
      wire [`YNK_STAMP_W-1:0] snoop_ticks = net_tick - snoop_stamp;
      wire snoop_old = snoop_ticks[`YNK_STAMP_W-1:`YNK_SNOOP_AGE_W] != {(`YNK_STAMP_W - `YNK_SNOOP_AGE_W) {1'b0}};

      reg [`YNK_AGE_W-1:0] mreq_age_reg;
      reg [`YNK_AGE_W-1:0] crsp_age_reg;
      reg [`YNK_SNOOP_AGE_W-1:0] snoop_age_reg;
      always @(posedge clk) begin
        if (!rst_n) begin
          mreq_age_reg  <= {`YNK_AGE_W{1'b0}};
          crsp_age_reg  <= {`YNK_AGE_W{1'b0}};
          snoop_age_reg <= {`YNK_SNOOP_AGE_W{1'b0}};
        end else begin
          mreq_age_reg <= mreq_head ? grade_of(mreq_ticks) : {`YNK_AGE_W{1'b0}};
          crsp_age_reg <= crsp_head ? grade_of(crsp_ticks) : {`YNK_AGE_W{1'b0}};
          if (!snoop_head) begin
            snoop_age_reg <= {`YNK_SNOOP_AGE_W{1'b0}};
          end else if (snoop_old) begin
            snoop_age_reg <= {`YNK_SNOOP_AGE_W{1'b1}};
          end else begin
            snoop_age_reg <= snoop_ticks[`YNK_SNOOP_AGE_W-1:0];
          end
        end
      end
      assign req_age = mreq_age_reg;
      assign req_crsp_age = crsp_age_reg;
      assign req_snoop_age = snoop_age_reg;
    end else begin : g_no_age
      wire unused_stamps = ^{net_tick, mreq_stamp, crsp_stamp, snoop_stamp};
      assign req_age = {`YNK_AGE_W{1'b0}};
      assign req_crsp_age = {`YNK_AGE_W{1'b0}};
      assign req_snoop_age = {`YNK_SNOOP_AGE_W{1'b0}};
    end
  endgenerate

  // Classify the picked flit
  wire sel_idle = sel_mode == MODE_IDLE;
  wire sel_is_head = sel_ctrl[`YNK_RF_HEAD];
  wire sel_is_tail = sel_ctrl[`YNK_RF_TAIL];
  wire kind_stray = sel_idle && !sel_is_head;
  wire kind_bhead = sel_idle && sel_is_head && rc_bcast;
  assign kind_uhead = sel_idle && sel_is_head && !rc_bcast;
  wire kind_body = sel_mode == MODE_UNI;
  wire kind_bbody = sel_mode == MODE_BCAST;
  wire kind_drop = sel_mode == MODE_DROP;

  // Select the request of the picked VC
  reg [NP-1:0] held_req;
  reg [NP-1:0] arrival_req;
  always @(*) begin : select_request
    integer vc;
    held_req = {NP{1'b0}};
    arrival_req = {NP{1'b0}};
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      held_req = held_req | ({NP{pick_held[vc]}} & vc_req[vc*NP+:NP]);
      arrival_req = arrival_req | ({NP{arrive[vc]}} & vc_req[vc*NP+:NP]);
    end
    req_out = use_arrival ? arrival_req : held_req;
  end

  // Select the drop decision of the picked head
  // The drop of an arrival into an empty VC is the latest term, so it joins
  // the cancel in its last AND-OR.
  wire held_drop = |(pick_held & vc_drop);
  wire arrival_drop = |(arrive & vc_drop);
  wire held_empty = |(pick_held & ~has_fifo);
  wire arrival_empty = |(arrive & ~has_fifo);
  wire sel_drop = use_arrival ? arrival_drop : held_drop;
  wire sel_empty = use_arrival ? arrival_empty : held_empty;
  wire route_drop = (kind_uhead && sel_drop) || (kind_uhead && sel_empty && arr_drop);

  // Consume a snoop whose registered set is empty
  wire bcast_empty = kind_bhead && snoop_set_ok && (snoop_set_now == {NP{1'b0}});

  wire pick_snoop = use_arrival ? arrive[`YNK_CLS_C_SNP] : pick_held[`YNK_CLS_C_SNP];

  assign req_cls  = pick_cls;
  assign req_spec = use_arrival ? |(arrive & vc_spec) : |(pick_held & vc_spec);
  assign req_acq  = pick_snoop && has_flit[`YNK_CLS_C_SNP] && snoop_acq;
  assign acq_set  = snoop_take;
  assign req_head = sel_is_head;
  assign req_tail = sel_is_tail;

  // Cancel late for a bad link flit or a dropped head
  wire crc_cancel = sel_from_arrival && !s_accept;
  assign cancel = crc_cancel || route_drop || kind_stray;

  // Log a trimmed snoop set once per head
  // The event is raised when the head is first picked with its registered
  // set, whether it acquires then, later or is consumed with an emptied set,
  // so the allocator grant stays off the event path.
  wire trim_event = pick_live && !crc_cancel && kind_bhead && snoop_set_ok && !todo_valid_reg &&
      !trim_logged_reg && snoop_trim;
  wire [2:0] trim_reason = snoop_trim_part ? REASON_PART : REASON_CONN;
  wire [`YNK_EVT_CODE_W-1:0] trim_code = snoop_trim_part ? `YNK_EVT_PART_DROP : `YNK_EVT_CONN_DROP;

  // Pop granted, dropped and finished flits
  wire drop_pop = pick_live && !crc_cancel && (kind_drop || route_drop || kind_stray || bcast_empty);
  wire granted = |gnt_out;
  wire uni_pop = (kind_uhead || kind_body) && granted;

  // Follow the branches of a broadcast
  // The ports taken now form a group that owes each of them every flit. The
  // ports of the set that were not taken stay to do, and the flit is kept
  // in its VC while any are left.
  wire part_head = kind_bhead && snoop_part;
  wire [NP-1:0] todo_left = snoop_set_now & ~snoop_take;
  wire [NP-1:0] pend_now = kind_bhead ? (acq_win ? snoop_take : {NP{1'b0}}) : pend_reg;
  wire [NP-1:0] pend_left = pend_now & ~gnt_out;
  wire bcast_held = (kind_bhead && acq_win) || kind_bbody;
  wire keep_after = part_head ? (todo_left != {NP{1'b0}}) : (kind_bbody && todo_valid_reg);
  wire flit_done = bcast_held && (pend_left == {NP{1'b0}});
  wire bcast_pop = flit_done && !keep_after;
  wire bcast_step = flit_done && keep_after;
  wire pop = uni_pop || drop_pop || bcast_pop;
  assign popped_now = pick & {NUM_VC{pop}};

  // Return the credit with the grant as the only late term
  wire credit_uni = (kind_uhead || kind_body) && !sel_synth;
  wire credit_drop = drop_pop && !sel_synth;
  wire credit_bcast = bcast_pop && !sel_synth;
  assign credit_valid = (credit_uni && granted) || credit_drop || credit_bcast;
  assign credit_vc = pick_cls;

  // Choose the mode after the pop
  reg [1:0] mode_after;
  always @(*) begin
    if (sel_is_tail) begin
      mode_after = MODE_IDLE;
    end else if (drop_pop) begin
      mode_after = MODE_DROP;
    end else if (bcast_held) begin
      mode_after = MODE_BCAST;
    end else begin
      mode_after = MODE_UNI;
    end
  end

  // Update per-VC state
  always @(posedge clk) begin : update_vc
    integer lane;
    if (!rst_n) begin
      rd_ptr_reg <= {NUM_VC * PTR_W{1'b0}};
      wr_ptr_reg <= {NUM_VC * PTR_W{1'b0}};
      mode_reg <= {NUM_VC{MODE_IDLE}};
      vc_count_reg <= {NUM_VC * COUNT_W{1'b0}};
      out_reg <= {NUM_VC{`YNK_PORT_NONE}};
      la_reg <= {NUM_VC{`YNK_PORT_NONE}};
      open_reg <= {NUM_VC{1'b0}};
      closing_reg <= {NUM_VC{1'b0}};
      set_reg <= {NP{1'b0}};
      pend_reg <= {NP{1'b0}};
      todo_reg <= {NP{1'b0}};
      todo_valid_reg <= 1'b0;
      tails_reg <= {COUNT_W{1'b0}};
      snoop_rd_reg <= {PTR_W{1'b0}};
      trim_logged_reg <= 1'b0;
    end else begin
      for (lane = 0; lane < NUM_VC; lane = lane + 1) begin
        // Write the arriving flit
        if (write[lane]) begin
          wr_ptr_reg[lane*PTR_W+:PTR_W] <= (wr_ptr_reg[lane*PTR_W+:PTR_W] == LAST_SLOT) ?
              {PTR_W{1'b0}} : wr_ptr_reg[lane*PTR_W+:PTR_W] + 1'b1;
          if (s_flit[`YNK_RF_TAIL]) begin
            open_reg[lane] <= 1'b0;
          end else if (s_flit[`YNK_RF_HEAD]) begin
            open_reg[lane] <= 1'b1;
          end
        end

        // Close from the cycle after the event and keep closing after it ends,
        // else the next head would join the open packet. Arrivals are masked
        // while close is high, so no packet opens in that cycle.
        if (close && open_reg[lane]) begin
          closing_reg[lane] <= 1'b1;
        end

        // Pop the picked flit
        if (pop && pick[lane]) begin
          if (sel_synth) begin
            open_reg[lane] <= 1'b0;
            closing_reg[lane] <= 1'b0;
          end else begin
            rd_ptr_reg[lane*PTR_W+:PTR_W] <= (rd_ptr_reg[lane*PTR_W+:PTR_W] == LAST_SLOT) ?
                {PTR_W{1'b0}} : rd_ptr_reg[lane*PTR_W+:PTR_W] + 1'b1;
          end
          mode_reg[lane*MODE_W+:MODE_W] <= mode_after;
          if (kind_uhead) begin
            out_reg[lane*PORT_W+:PORT_W] <= rc_out_port;
            la_reg[lane*PORT_W+:PORT_W]  <= rc_la_next;
          end
        end else if (bcast_held && pick[lane]) begin
          mode_reg[lane*MODE_W+:MODE_W] <= (bcast_step && sel_is_tail) ? MODE_IDLE : MODE_BCAST;
        end

        // Track occupancy
        if (write[lane] && !(pop && pick[lane] && !sel_synth)) begin
          vc_count_reg[lane*COUNT_W+:COUNT_W] <= vc_count_reg[lane*COUNT_W+:COUNT_W] + 1'b1;
        end else if (!write[lane] && pop && pick[lane] && !sel_synth) begin
          vc_count_reg[lane*COUNT_W+:COUNT_W] <= vc_count_reg[lane*COUNT_W+:COUNT_W] - 1'b1;
        end
      end

      // Track broadcast copies still owed
      if (bcast_held) begin
        if (kind_bhead) begin
          set_reg <= snoop_take;
        end
        if (bcast_step && sel_is_tail) begin
          pend_reg <= {NP{1'b0}};
        end else if (flit_done) begin
          pend_reg <= kind_bhead ? snoop_take : set_reg;
        end else begin
          pend_reg <= pend_left;
        end
      end

      // Keep the branches to do, and leave them once the last group starts
      if (part_head && acq_win) begin
        todo_reg <= todo_left;
        todo_valid_reg <= todo_left != {NP{1'b0}};
      end else if (pick_live && pick[`YNK_CLS_C_SNP] && (drop_pop || (kind_bhead && acq_win))) begin
        todo_valid_reg <= 1'b0;
      end

      // Hold the trim as logged until its head acquires or is consumed
      if (pick_live && pick[`YNK_CLS_C_SNP] && (drop_pop || (kind_bhead && acq_win))) begin
        trim_logged_reg <= 1'b0;
      end else if (trim_event) begin
        trim_logged_reg <= 1'b1;
      end

      // Move the snoop read pointer with the pops, ahead of them while a packet
      // is kept, and back to the front when a group has sent its tail
      if (pick[`YNK_CLS_C_SNP] && bcast_step) begin
        if (sel_is_tail) begin
          snoop_rd_reg <= rd_ptr_reg[`YNK_CLS_C_SNP*PTR_W+:PTR_W];
        end else begin
          snoop_rd_reg <= (snoop_rd_reg == LAST_SLOT) ? {PTR_W{1'b0}} : snoop_rd_reg + 1'b1;
        end
      end else if (pop && pick[`YNK_CLS_C_SNP] && !sel_synth) begin
        snoop_rd_reg <= (rd_ptr_reg[`YNK_CLS_C_SNP*PTR_W+:PTR_W] == LAST_SLOT) ? {PTR_W{1'b0}} :
            rd_ptr_reg[`YNK_CLS_C_SNP*PTR_W+:PTR_W] + 1'b1;
      end

      // Count the tails held in the snoop VC
      if (write[`YNK_CLS_C_SNP] && s_flit[`YNK_RF_TAIL] &&
          !(pop && pick[`YNK_CLS_C_SNP] && !sel_synth && sel_is_tail)) begin
        tails_reg <= tails_reg + 1'b1;
      end else if (!(write[`YNK_CLS_C_SNP] && s_flit[`YNK_RF_TAIL]) &&
                   pop && pick[`YNK_CLS_C_SNP] && !sel_synth && sel_is_tail) begin
        tails_reg <= tails_reg - 1'b1;
      end
    end
  end

  // Report status
  reg [NUM_VC-1:0] busy;
  reg all_empty;
  always @(*) begin : report_status
    integer vc;
    all_empty = 1'b1;
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      busy[vc] = has_fifo[vc] || synth[vc] || (s_valid && arr_cls[vc]);
      if (has_fifo[vc] || synth[vc]) begin
        all_empty = 1'b0;
      end
    end
  end
  assign vc_busy  = has_flit;
  assign cls_busy = busy;
  assign rx_empty = all_empty;

  // Register drop events
  reg [2:0] head_reason;
  always @(*) begin
    if (kind_stray) begin
      head_reason = REASON_STRAY;
    end else if (kind_bhead) begin
      head_reason = trim_reason;
    end else begin
      head_reason = rc_drop_reason;
    end
  end

  wire [`YNK_EVT_DATA_W-1:0] head_evt_data;
  assign head_evt_data[`YNK_ED_CLS]  = pick_cls;
  assign head_evt_data[`YNK_ED_PORT] = in_port;
  assign head_evt_data[`YNK_ED_SRC]  = {sel_ctrl[`YNK_RF_SRC_Y], sel_ctrl[`YNK_RF_SRC_X]};
  assign head_evt_data[`YNK_ED_DST]  = {sel_ctrl[`YNK_RF_DST_Y], sel_ctrl[`YNK_RF_DST_X]};
  wire dest_drop = route_drop && (rc_drop_code == `YNK_EVT_DEST_DROP);
  assign head_evt_data[`YNK_ED_DETAIL] = dest_drop ? 6'd0 : {head_reason, sel_ctrl[`YNK_RF_LA_PORT]};

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
      evt_code  <= `YNK_EVT_NONE;
      evt_data  <= {`YNK_EVT_DATA_W{1'b0}};
    end else begin
      evt_valid <= 1'b0;
      if (pick_live && !crc_cancel) begin
        if (route_drop) begin
          evt_valid <= 1'b1;
          evt_code  <= rc_drop_code;
          evt_data  <= head_evt_data;
        end else if (kind_stray) begin
          evt_valid <= 1'b1;
          evt_code  <= `YNK_EVT_NOPORT_DROP;
          evt_data  <= head_evt_data;
        end else if (trim_event) begin
          evt_valid <= 1'b1;
          evt_code  <= trim_code;
          evt_data  <= head_evt_data;
        end
      end
    end
  end

  // Take one grade for each doubling of the age
  function [`YNK_AGE_W-1:0] grade_of;
    input [`YNK_STAMP_W-1:0] ticks;
    begin
      if (ticks[7:6] != 2'b00) grade_of = 3'd7;
      else if (ticks[5]) grade_of = 3'd6;
      else if (ticks[4]) grade_of = 3'd5;
      else if (ticks[3]) grade_of = 3'd4;
      else if (ticks[2]) grade_of = 3'd3;
      else if (ticks[1]) grade_of = 3'd2;
      else if (ticks[0]) grade_of = 3'd1;
      else grade_of = 3'd0;
    end
  endfunction

endmodule
