// Router input unit
`include "ynk_defs.vh"

module ynk_input_unit #(
    parameter FLIT_WIDTH = `YNK_FLIT_WIDTH,
    parameter VC_DEPTH   = `YNK_VC_DEPTH,
    parameter NUM_PORTS  = 5,
    parameter IN_PORT    = 0,
    parameter HAS_M      = 0,
    parameter LT_PICK    = 1
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire [                 `YNK_COORD_W-1:0] coord_x,
    input wire [                 `YNK_COORD_W-1:0] coord_y,
    input wire [                    `YNK_RX_W-1:0] cfg_route,
    input wire [`YNK_NUM_MESH_PORTS*`YNK_RX_W-1:0] nbr_export,
    input wire [                  `YNK_NUM_VC-1:0] cfg_drain_prio,
    input wire [          `YNK_NUM_MESH_PORTS-1:0] link_present,
    input wire [          `YNK_NUM_MESH_PORTS-1:0] link_failed,
    input wire                                     tile_ni_reset,

    // Link traversal view of the next flit
    /* verilator lint_off UNUSEDSIGNAL */  // read only when LT_PICK is set
    input wire                      lt_valid,
    input wire [`YNK_RF_CTRL_W-1:0] lt_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Flit in the allocation stage, with the NI request bundle on L and M
    input wire                             s_valid,
    input wire [`YNK_RF_W(FLIT_WIDTH)-1:0] s_flit,
    /* verilator lint_off UNUSEDSIGNAL */  // read only when LT_PICK is clear
    input wire [          `YNK_NQ_W-1:0] s_req,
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
    output reg  [     NUM_PORTS-1:0] req_out,
    output wire [`YNK_CLS_WIDTH-1:0] req_cls,
    output wire                      req_spec,
    output wire                      req_acq,
    output wire [     NUM_PORTS-1:0] acq_set,
    output wire                      req_head,
    output wire                      req_tail,
    output wire                      cancel,
    output wire [   `YNK_NUM_VC-1:0] vc_busy,

    // Grants from the allocator
    input wire [NUM_PORTS-1:0] gnt_out,
    input wire                 acq_win,

    // Switch traversal
    output reg [`YNK_RF_W(FLIT_WIDTH)-1:0] st_flit,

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
  localparam RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam CTRL_W = `YNK_RF_CTRL_W;
  localparam PORT_W = `YNK_PORT_WIDTH;
  localparam CLS_W = `YNK_CLS_WIDTH;
  localparam PTR_W = (VC_DEPTH > 1) ? $clog2(VC_DEPTH) : 1;
  localparam COUNT_W = $clog2(VC_DEPTH + 1);
  localparam integer LAST_INDEX = VC_DEPTH - 1;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_INDEX[PTR_W-1:0];
  localparam integer IN_PORT_INT = IN_PORT;
  localparam [PORT_W-1:0] IN_PORT_CODE = IN_PORT_INT[PORT_W-1:0];
  localparam KEY_W = 4;
  localparam NQ_W = `YNK_NQ_W;

  // Mask the own C bits of failed links here
  // Every input unit builds its own copy, because the one in the router
  // drives the route compute of every input and is too slow at that load.
  localparam NR_W = `YNK_NR_W;
  wire [`YNK_NUM_MESH_PORTS-1:0] link_up = link_present & ~link_failed;
  wire [NR_W-1:0] mem_route = cfg_route[`YNK_RX_MEM];
  wire [NR_W-1:0] dom_route = cfg_route[`YNK_RX_DOM];
  wire [NR_W-1:0] mrsp_route = cfg_route[`YNK_RX_MRSP];
  reg [`YNK_RX_W-1:0] own_export;
  always @(*) begin
    own_export = cfg_route;
    own_export[`YNK_RX_MEM] = {mem_route[NR_W-1:4], mem_route[`YNK_NR_C] & link_up};
    own_export[`YNK_RX_DOM] = {dom_route[NR_W-1:4], dom_route[`YNK_NR_C] & link_up};
    own_export[`YNK_RX_MRSP] = {mrsp_route[NR_W-1:4], mrsp_route[`YNK_NR_C] & link_up};
    own_export[`YNK_RX_MEMBER] = cfg_route[`YNK_RX_MEMBER] && !tile_ni_reset;
  end

  // VC modes
  localparam [1:0] MODE_IDLE = 2'd0;
  localparam [1:0] MODE_UNI = 2'd1;
  localparam [1:0] MODE_BCAST = 2'd2;
  localparam [1:0] MODE_DROP = 2'd3;

  localparam [2:0] REASON_STRAY = 3'd7;

  // Flit storage and per-VC state
  reg [RF_W-1:0] buf_mem[0:NUM_VC-1][0:VC_DEPTH-1];
  reg [COUNT_W-1:0] count_reg[0:NUM_VC-1];
  reg [PTR_W-1:0] rd_ptr_reg[0:NUM_VC-1];
  reg [PTR_W-1:0] wr_ptr_reg[0:NUM_VC-1];
  reg [1:0] mode_reg[0:NUM_VC-1];
  reg [PORT_W-1:0] out_reg[0:NUM_VC-1];
  reg [PORT_W-1:0] la_reg[0:NUM_VC-1];
  reg [NUM_VC-1:0] open_reg;
  reg [NUM_VC-1:0] closing_reg;
  reg [CTRL_W-1:0] pkt_ctrl_reg[0:NUM_VC-1];

  // Broadcast state of the snoop VC
  reg [NP-1:0] set_reg;
  reg [NP-1:0] pend_reg;

  // Switch traversal state
  reg [CLS_W-1:0] st_vc_reg;
  reg [PTR_W-1:0] st_slot_reg;
  reg st_synth_reg;
  reg [PORT_W-1:0] st_la_reg;
  reg [CTRL_W-1:0] st_ctrl_reg;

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

  // One-hot port of a port code, zero for a code past the last port
  localparam [NP-1:0] PORT_ONE = 1;

  // Take the bundle of the flit in SA
  // A mesh input builds it in LT from the link flit, with the broadcast set
  // of a snoop head. The NI registers it beside its output flit, so an L or M
  // arrival has no registered set and acquires a cycle later from its VC.
  /* verilator lint_off UNUSEDSIGNAL */  // the pop reads the tail from the flit
  wire [NQ_W-1:0] arr_req;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NP-1:0] arr_set;
  wire arr_set_ok;
  wire arr_drop;
  /* verilator lint_off UNUSEDSIGNAL */  // M is not a port of a 5-port router
  wire [5:0] arr_port_all = arr_req[`YNK_NQ_PORT];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NP-1:0] arr_ports = arr_port_all[NP-1:0];
  generate
    if (LT_PICK != 0) begin : g_lt_bundle
      reg [NQ_W-1:0] arr_req_reg;
      reg [NP-1:0] arr_set_reg;
      reg arr_drop_reg;

      /* verilator lint_off UNUSEDSIGNAL */  // only the broadcast set is read
      wire [PORT_W-1:0] lt_out_port;
      wire [PORT_W-1:0] lt_la_next;
      wire lt_drop;
      wire [`YNK_EVT_CODE_W-1:0] lt_drop_code;
      wire [2:0] lt_drop_reason;
      wire lt_bcast;
      wire [NP-1:0] lt_set;
      wire lt_trim;
      wire [`YNK_EVT_CODE_W-1:0] lt_trim_code;
      /* verilator lint_on UNUSEDSIGNAL */

      ynk_route_compute #(
          .NUM_PORTS(NP),
          .IN_PORT  (IN_PORT),
          .HAS_M    (HAS_M)
      ) u_lt_route (
          .coord_x        (coord_x),
          .coord_y        (coord_y),
          .own_export     (own_export),
          .nbr_export     (nbr_export),
          .head_ctrl      (lt_ctrl),
          .out_port       (lt_out_port),
          .la_next        (lt_la_next),
          .drop           (lt_drop),
          .drop_code      (lt_drop_code),
          .drop_reason    (lt_drop_reason),
          .bcast          (lt_bcast),
          .bcast_set      (lt_set),
          .bcast_trim     (lt_trim),
          .bcast_trim_code(lt_trim_code)
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          arr_req_reg  <= {NQ_W{1'b0}};
          arr_set_reg  <= {NP{1'b0}};
          arr_drop_reg <= 1'b0;
        end else begin
          arr_req_reg  <= lt_valid ? bundle_of(lt_ctrl) : {NQ_W{1'b0}};
          arr_set_reg  <= lt_set;
          arr_drop_reg <= lt_drop;
        end
      end

      assign arr_req = arr_req_reg;
      assign arr_set = arr_set_reg;
      assign arr_set_ok = 1'b1;
      assign arr_drop = arr_drop_reg;
    end else begin : g_ni_bundle
      // Check the drop of the NI flit for every output port at once and let
      // the one-hot port of the NI bundle choose, so neither the port decode
      // nor the head select of the VC is on the path into the cancel. A port
      // code with no one-hot bit is dropped as a bad port.
      wire [NP-1:0] drop_at;
      genvar fixed;
      for (fixed = 0; fixed < NP; fixed = fixed + 1) begin : g_ni_route
        /* verilator lint_off UNUSEDSIGNAL */  // only the drop is read
        wire [PORT_W-1:0] out_port;
        wire [PORT_W-1:0] la_next;
        wire [`YNK_EVT_CODE_W-1:0] drop_code;
        wire [2:0] drop_reason;
        wire bcast;
        wire [NP-1:0] bcast_set;
        wire bcast_trim;
        wire [`YNK_EVT_CODE_W-1:0] bcast_trim_code;
        /* verilator lint_on UNUSEDSIGNAL */

        ynk_route_compute #(
            .NUM_PORTS(NP),
            .IN_PORT  (IN_PORT),
            .HAS_M    (HAS_M),
            .LA_FIXED (fixed)
        ) u_ni_route (
            .coord_x        (coord_x),
            .coord_y        (coord_y),
            .own_export     (own_export),
            .nbr_export     (nbr_export),
            .head_ctrl      (s_flit[CTRL_W-1:0]),
            .out_port       (out_port),
            .la_next        (la_next),
            .drop           (drop_at[fixed]),
            .drop_code      (drop_code),
            .drop_reason    (drop_reason),
            .bcast          (bcast),
            .bcast_set      (bcast_set),
            .bcast_trim     (bcast_trim),
            .bcast_trim_code(bcast_trim_code)
        );
      end

      assign arr_drop = |(arr_ports & drop_at) || (arr_ports == {NP{1'b0}});
      assign arr_req = s_req;
      assign arr_set = {NP{1'b0}};
      assign arr_set_ok = 1'b0;
    end
  endgenerate

  wire arrive_any = s_valid && !close;
  wire [NUM_VC-1:0] arr_cls = arr_req[`YNK_NQ_CLS];

  // Find the head of every VC
  reg [NUM_VC-1:0] has_fifo;
  reg [NUM_VC-1:0] synth;
  reg [NUM_VC-1:0] from_arrival;
  reg [NUM_VC-1:0] arrive;
  reg [NUM_VC-1:0] has_flit;
  reg [CTRL_W-1:0] head_ctrl[0:NUM_VC-1];
  always @(*) begin : find_head
    integer vc;
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      arrive[vc] = arrive_any && arr_cls[vc];
      has_fifo[vc] = count_reg[vc] != {COUNT_W{1'b0}};
      synth[vc] = !has_fifo[vc] && open_reg[vc] && closing_reg[vc];
      from_arrival[vc] = !has_fifo[vc] && !synth[vc] && arrive[vc];
      has_flit[vc] = has_fifo[vc] || synth[vc] || arrive[vc];
      if (has_fifo[vc]) begin
        head_ctrl[vc] = buf_mem[vc][rd_ptr_reg[vc]][CTRL_W-1:0];
      end else if (synth[vc]) begin
        head_ctrl[vc] = pkt_ctrl_reg[vc];
        head_ctrl[vc][`YNK_RF_HEAD] = 1'b0;
        head_ctrl[vc][`YNK_RF_TAIL] = 1'b1;
        head_ctrl[vc][`YNK_RF_ERR] = 1'b1;
      end else begin
        head_ctrl[vc] = s_flit[CTRL_W-1:0];
      end
    end
  end

  // Estimate eligibility per VC from registered output state
  reg [NUM_VC-1:0] elig;
  reg [PORT_W-1:0] est_port;
  reg [NP-1:0] col_credit;
  reg [NP-1:0] col_vc_free;
  always @(*) begin : estimate_eligibility
    integer vc;
    integer port;
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      for (port = 0; port < NP; port = port + 1) begin
        col_credit[port]  = out_credit_ok[port*NUM_VC+vc] && out_tx_ok[port];
        col_vc_free[port] = out_vc_free[port*NUM_VC+vc];
      end
      est_port = (mode_reg[vc] == MODE_UNI) ? out_reg[vc] : head_ctrl[vc][`YNK_RF_LA_PORT];
      case (mode_reg[vc])
        MODE_IDLE: begin
          if (!head_ctrl[vc][`YNK_RF_HEAD] || head_ctrl[vc][`YNK_RF_BCAST] || (est_port >= NP)) begin
            elig[vc] = has_flit[vc];
          end else begin
            elig[vc] = has_flit[vc] && col_credit[est_port] && col_vc_free[est_port];
          end
        end
        MODE_UNI: elig[vc] = has_flit[vc] && (est_port < NP) && col_credit[est_port];
        MODE_BCAST: elig[vc] = has_flit[vc] && (|(pend_reg & col_credit));
        default: elig[vc] = has_flit[vc];
      endcase
    end
  end

  // Rank by drain, starving domain, memory network and age
  reg [NUM_VC*KEY_W-1:0] pick_key;
  always @(*) begin : rank_vcs
    integer vc;
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      pick_key[vc*KEY_W+:KEY_W] = {
        cfg_drain_prio[vc],
        vc_starve[vc] && (vc < `YNK_CLS_M_REQ),
        vc >= `YNK_CLS_M_REQ,
        vc_aged[vc]
      };
    end
  end

  // Pick one VC per input per cycle
  wire [NUM_VC-1:0] pick;
  wire [NUM_VC-1:0] pick_held;
  wire use_arrival;
  generate
    if (LT_PICK != 0) begin : g_lt_pick
      // Pick in link traversal for the next cycle, then check again here
      reg  [NUM_VC-1:0] pick_reg;
      wire [NUM_VC-1:0] lt_arrive;
      wire [NUM_VC-1:0] candidate;
      wire [NUM_VC-1:0] pick_next;
      genvar lane;
      for (lane = 0; lane < NUM_VC; lane = lane + 1) begin : g_lane
        assign lt_arrive[lane] = lt_valid && (lt_ctrl[`YNK_RF_CLS] == lane);
      end
      assign candidate = elig | (lt_arrive & ~has_flit);

      ynk_prio_rr #(
          .NUM_REQ(NUM_VC),
          .KEY_W  (KEY_W)
      ) u_pick (
          .clk  (clk),
          .rst_n(rst_n),
          .req  (candidate),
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
      assign pick = pick_reg;
      assign pick_held = pick_reg;
      assign use_arrival = 1'b0;
    end else begin : g_sa_pick
      // Pick among held flits a cycle early and fall back to the arriving
      // class when the picked VC is empty. The NI shows the class only in SA,
      // and arbitrating there does not fit the cycle.
      reg  [NUM_VC-1:0] pick_reg;
      wire [NUM_VC-1:0] pick_next;

      ynk_prio_rr #(
          .NUM_REQ(NUM_VC),
          .KEY_W  (KEY_W)
      ) u_pick (
          .clk  (clk),
          .rst_n(rst_n),
          .req  (elig),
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
      // Decide between the held pick and the arrival from registers only,
      // so the late NI flit meets the pick in the last mux of each select
      assign use_arrival = !(|(pick_reg & (has_fifo | synth)));
      assign pick = use_arrival ? arrive : pick_reg;
      assign pick_held = pick_reg;
    end
  endgenerate

  // Select the picked VC
  localparam SEL_W = CTRL_W + 2 + PORT_W + CLS_W + PTR_W + 2;
  reg [NUM_VC*SEL_W-1:0] vc_word;
  always @(*) begin : pack_vcs
    integer vc;
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      vc_word[vc*SEL_W+:SEL_W] = {
        from_arrival[vc],
        synth[vc],
        rd_ptr_reg[vc],
        vc[CLS_W-1:0],
        la_reg[vc],
        mode_reg[vc],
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

  // Route the picked head
  wire [PORT_W-1:0] rc_out_port;
  wire [PORT_W-1:0] rc_la_next;
  /* verilator lint_off UNUSEDSIGNAL */  // the drop itself comes from the registers
  wire rc_drop;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`YNK_EVT_CODE_W-1:0] rc_drop_code;
  wire [2:0] rc_drop_reason;
  wire rc_bcast;
  /* verilator lint_off UNUSEDSIGNAL */  // acquisitions use the registered set
  wire [NP-1:0] rc_bcast_set;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rc_bcast_trim;
  wire [`YNK_EVT_CODE_W-1:0] rc_bcast_trim_code;

  ynk_route_compute #(
      .NUM_PORTS(NP),
      .IN_PORT  (IN_PORT),
      .HAS_M    (HAS_M)
  ) u_route (
      .coord_x        (coord_x),
      .coord_y        (coord_y),
      .own_export     (own_export),
      .nbr_export     (nbr_export),
      .head_ctrl      (sel_ctrl),
      .out_port       (rc_out_port),
      .la_next        (rc_la_next),
      .drop           (rc_drop),
      .drop_code      (rc_drop_code),
      .drop_reason    (rc_drop_reason),
      .bcast          (rc_bcast),
      .bcast_set      (rc_bcast_set),
      .bcast_trim     (rc_bcast_trim),
      .bcast_trim_code(rc_bcast_trim_code)
  );

  // Classify the picked flit
  wire sel_idle = sel_mode == MODE_IDLE;
  wire sel_is_head = sel_ctrl[`YNK_RF_HEAD];
  wire sel_is_tail = sel_ctrl[`YNK_RF_TAIL];
  wire kind_stray = sel_idle && !sel_is_head;
  wire kind_bhead = sel_idle && sel_is_head && rc_bcast;
  wire kind_uhead = sel_idle && sel_is_head && !rc_bcast;
  wire kind_body = sel_mode == MODE_UNI;
  wire kind_bbody = sel_mode == MODE_BCAST;
  wire kind_drop = sel_mode == MODE_DROP;


  // Build the snoop VC's broadcast set beside the picked route
  /* verilator lint_off UNUSEDSIGNAL */  // only the broadcast set is read
  wire [PORT_W-1:0] snoop_out_port;
  wire [PORT_W-1:0] snoop_la_next;
  wire snoop_drop;
  wire [`YNK_EVT_CODE_W-1:0] snoop_drop_code;
  wire [2:0] snoop_drop_reason;
  wire snoop_bcast;
  wire [NP-1:0] snoop_set;
  wire snoop_trim;
  wire [`YNK_EVT_CODE_W-1:0] snoop_trim_code;

  ynk_route_compute #(
      .NUM_PORTS(NP),
      .IN_PORT  (IN_PORT),
      .HAS_M    (HAS_M)
  ) u_snoop_route (
      .coord_x        (coord_x),
      .coord_y        (coord_y),
      .own_export     (own_export),
      .nbr_export     (nbr_export),
      .head_ctrl      (head_ctrl[`YNK_CLS_C_SNP]),
      .out_port       (snoop_out_port),
      .la_next        (snoop_la_next),
      .drop           (snoop_drop),
      .drop_code      (snoop_drop_code),
      .drop_reason    (snoop_drop_reason),
      .bcast          (snoop_bcast),
      .bcast_set      (snoop_set),
      .bcast_trim     (snoop_trim),
      .bcast_trim_code(snoop_trim_code)
  );
  /* verilator lint_on UNUSEDSIGNAL */

  // Describe each VC head for the next cycle, if it is not popped now
  // An empty VC describes the arrival, which is the head next cycle when it
  // is written.
  reg [NP-1:0] stay_ports[0:NUM_VC-1];
  reg [NUM_VC-1:0] stay_head;
  reg [NUM_VC-1:0] stay_bcast;
  always @(*) begin : describe_heads
    integer vc;
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      if (has_fifo[vc]) begin
        stay_head[vc] = head_ctrl[vc][`YNK_RF_HEAD];
        stay_bcast[vc] = head_ctrl[vc][`YNK_RF_BCAST] && (vc[CLS_W-1:0] == `YNK_CLS_C_SNP);
        stay_ports[vc] = (PORT_ONE << head_ctrl[vc][`YNK_RF_LA_PORT]);
      end else begin
        stay_head[vc] = arr_req[`YNK_NQ_HEAD];
        stay_bcast[vc] = arr_req[`YNK_NQ_BCAST] && (vc[CLS_W-1:0] == `YNK_CLS_C_SNP);
        stay_ports[vc] = arr_ports;
      end
    end
  end

  // Describe the flit behind the picked head, for the cycle after its pop
  reg [NP-1:0] behind_ports;
  reg behind_head;
  reg behind_bcast;
  /* verilator lint_off UNUSEDSIGNAL */  // only the request fields are read
  reg [CTRL_W-1:0] next_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin : describe_behind
    integer vc;
    behind_ports = arr_ports;
    behind_head = arr_req[`YNK_NQ_HEAD];
    behind_bcast = arr_req[`YNK_NQ_BCAST] && pick[`YNK_CLS_C_SNP];
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      next_ctrl = buf_mem[vc][(rd_ptr_reg[vc] == LAST_SLOT) ? {PTR_W{1'b0}} : rd_ptr_reg[vc] + 1'b1][CTRL_W-1:0];
      if (pick[vc] && (count_reg[vc] > 1)) begin
        behind_ports = (PORT_ONE << next_ctrl[`YNK_RF_LA_PORT]);
        behind_head = next_ctrl[`YNK_RF_HEAD];
        behind_bcast = next_ctrl[`YNK_RF_BCAST] && (vc[CLS_W-1:0] == `YNK_CLS_C_SNP);
      end
    end
  end

  // Check the drop of every VC head and of the flit behind the pick
  // The drop decision is registered with the descriptions, so route compute
  // is off the path from the pick to the cancel. A mesh arrival takes its
  // decision from LT, and an NI arrival from the NI flop through the head
  // route compute of its VC.
  wire [NUM_VC-1:0] head_drop;
  reg [CTRL_W-1:0] behind_ctrl;
  wire behind_drop;
  genvar head_vc;
  generate
    for (head_vc = 0; head_vc < NUM_VC; head_vc = head_vc + 1) begin : g_head_route
      /* verilator lint_off UNUSEDSIGNAL */  // only the drop is read
      wire [PORT_W-1:0] out_port;
      wire [PORT_W-1:0] la_next;
      wire [`YNK_EVT_CODE_W-1:0] drop_code;
      wire [2:0] drop_reason;
      wire bcast;
      wire [NP-1:0] bcast_set;
      wire bcast_trim;
      wire [`YNK_EVT_CODE_W-1:0] bcast_trim_code;
      /* verilator lint_on UNUSEDSIGNAL */

      ynk_route_compute #(
          .NUM_PORTS(NP),
          .IN_PORT  (IN_PORT),
          .HAS_M    (HAS_M)
      ) u_head_route (
          .coord_x        (coord_x),
          .coord_y        (coord_y),
          .own_export     (own_export),
          .nbr_export     (nbr_export),
          .head_ctrl      (head_ctrl[head_vc]),
          .out_port       (out_port),
          .la_next        (la_next),
          .drop           (head_drop[head_vc]),
          .drop_code      (drop_code),
          .drop_reason    (drop_reason),
          .bcast          (bcast),
          .bcast_set      (bcast_set),
          .bcast_trim     (bcast_trim),
          .bcast_trim_code(bcast_trim_code)
      );
    end
  endgenerate

  always @(*) begin : select_behind
    integer vc;
    behind_ctrl = s_flit[CTRL_W-1:0];
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      if (pick[vc] && (count_reg[vc] > 1)) begin
        behind_ctrl = buf_mem[vc][(rd_ptr_reg[vc] == LAST_SLOT) ? {PTR_W{1'b0}} : rd_ptr_reg[vc] + 1'b1][CTRL_W-1:0];
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // only the drop is read
  wire [PORT_W-1:0] behind_out_port;
  wire [PORT_W-1:0] behind_la_next;
  wire [`YNK_EVT_CODE_W-1:0] behind_drop_code;
  wire [2:0] behind_drop_reason;
  wire behind_is_bcast;
  wire [NP-1:0] behind_set;
  wire behind_trim;
  wire [`YNK_EVT_CODE_W-1:0] behind_trim_code;
  /* verilator lint_on UNUSEDSIGNAL */

  ynk_route_compute #(
      .NUM_PORTS(NP),
      .IN_PORT  (IN_PORT),
      .HAS_M    (HAS_M)
  ) u_behind_route (
      .coord_x        (coord_x),
      .coord_y        (coord_y),
      .own_export     (own_export),
      .nbr_export     (nbr_export),
      .head_ctrl      (behind_ctrl),
      .out_port       (behind_out_port),
      .la_next        (behind_la_next),
      .drop           (behind_drop),
      .drop_code      (behind_drop_code),
      .drop_reason    (behind_drop_reason),
      .bcast          (behind_is_bcast),
      .bcast_set      (behind_set),
      .bcast_trim     (behind_trim),
      .bcast_trim_code(behind_trim_code)
  );

  // Register both descriptions and which VC was popped
  reg [NP-1:0] stay_ports_reg[0:NUM_VC-1];
  reg [NUM_VC-1:0] stay_head_reg;
  reg [NUM_VC-1:0] stay_bcast_reg;
  reg [NP-1:0] stay_set_reg;
  reg [NUM_VC-1:0] stay_drop_reg;
  reg [NP-1:0] pop_ports_reg;
  reg pop_head_reg;
  reg pop_bcast_reg;
  reg pop_drop_reg;
  reg [NUM_VC-1:0] popped_reg;
  wire [NUM_VC-1:0] popped_now;
  always @(posedge clk) begin : register_requests
    integer vc;
    if (!rst_n) begin
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        stay_ports_reg[vc] <= {NP{1'b0}};
      end
      stay_head_reg <= {NUM_VC{1'b0}};
      stay_bcast_reg <= {NUM_VC{1'b0}};
      stay_set_reg <= {NP{1'b0}};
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
      stay_drop_reg <= head_drop;
      pop_ports_reg <= behind_ports;
      pop_head_reg <= behind_head;
      pop_bcast_reg <= behind_bcast;
      pop_drop_reg <= behind_drop;
      popped_reg <= popped_now;
    end
  end

  // Form the request of every VC from registers, then select the picked one
  // Modes, occupancy and credits are the SA-time registers. A head after a pop
  // in the last cycle takes the description of the flit behind. A broadcast
  // head acquires only from a registered set, and the whole set needs free
  // VCs and packet credits. A dropped head still requests and its cancel kills
  // the grant, which keeps route compute off the path into the arbiters.
  // Drop a failed link from a registered set, as route compute does
  /* verilator lint_off UNUSEDSIGNAL */  // only the C bits are read
  wire [`YNK_NR_W-1:0] own_dom = own_export[`YNK_RX_DOM];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NP-1:0] set_live = {{(NP - `YNK_NUM_MESH_PORTS) {1'b1}}, own_dom[`YNK_NR_C]};

  reg [NUM_VC*NP-1:0] vc_req;
  reg [NUM_VC-1:0] vc_spec;
  reg snoop_acq;
  reg snoop_set_ok;
  reg [NP-1:0] snoop_set_now;
  reg [NP-1:0] vc_credit;
  reg [NP-1:0] vc_ports;
  reg [NP-1:0] snoop_room;
  reg [NP-1:0] hd_ports;
  reg hd_head;
  reg hd_bcast;
  reg [NUM_VC-1:0] vc_drop;
  always @(*) begin : form_requests
    integer vc;
    integer port;
    snoop_acq = 1'b0;
    snoop_set_ok = 1'b0;
    snoop_set_now = {NP{1'b0}};
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      for (port = 0; port < NP; port = port + 1) begin
        vc_credit[port]  = out_credit_ok[port*NUM_VC+vc] && out_tx_ok[port];
        snoop_room[port] = out_pkt_ok[port*NUM_VC+vc] && out_vc_free[port*NUM_VC+vc];
      end
      if (!has_fifo[vc]) begin
        hd_ports = arr_ports;
        hd_head  = arr_req[`YNK_NQ_HEAD];
        hd_bcast = arr_req[`YNK_NQ_BCAST] && (vc[CLS_W-1:0] == `YNK_CLS_C_SNP);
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
      if ((hd_ports[`YNK_NUM_MESH_PORTS-1:0] & ~link_up) != {`YNK_NUM_MESH_PORTS{1'b0}}) begin
        vc_drop[vc] = 1'b1;
      end
      vc_spec[vc] = (mode_reg[vc] == MODE_IDLE) && hd_head;
      vc_ports = {NP{1'b0}};
      if (vc_spec[vc] && hd_bcast) begin
        if (has_fifo[vc]) begin
          snoop_set_ok  = !popped_reg[vc];
          snoop_set_now = stay_set_reg & set_live;
        end else begin
          snoop_set_ok  = arr_set_ok;
          snoop_set_now = arr_set & set_live;
        end
        snoop_acq = snoop_set_ok && (snoop_set_now != {NP{1'b0}}) &&
            ((snoop_set_now & ~snoop_room) == {NP{1'b0}});
        if (snoop_acq) begin
          vc_ports = snoop_set_now;
        end
      end else if (vc_spec[vc]) begin
        vc_ports = hd_ports;
      end else if (mode_reg[vc] == MODE_UNI) begin
        vc_ports = (PORT_ONE << out_reg[vc]);
      end else if (mode_reg[vc] == MODE_BCAST) begin
        vc_ports = pend_reg;
      end
      vc_req[vc*NP+:NP] = has_flit[vc] ? (vc_ports & vc_credit) : {NP{1'b0}};
    end
  end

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
  assign acq_set  = snoop_set_now;
  assign req_head = sel_is_head;
  assign req_tail = sel_is_tail;

  // Cancel late for a bad link flit or a dropped head
  wire crc_cancel = sel_from_arrival && !s_accept;
  assign cancel = crc_cancel || route_drop || kind_stray;

  // Pop granted, dropped and finished flits
  wire drop_pop = pick_live && !crc_cancel && (kind_drop || route_drop || kind_stray || bcast_empty);
  wire granted = |gnt_out;
  wire uni_pop = (kind_uhead || kind_body) && granted;
  wire [NP-1:0] pend_now = kind_bhead ? (acq_win ? snoop_set_now : {NP{1'b0}}) : pend_reg;
  wire [NP-1:0] pend_left = pend_now & ~gnt_out;
  wire bcast_held = (kind_bhead && acq_win) || kind_bbody;
  wire bcast_pop = bcast_held && (pend_left == {NP{1'b0}});
  wire pop = uni_pop || drop_pop || bcast_pop;
  assign popped_now = pick & {NUM_VC{pop}};

  // Return the credit with the grant as the only late term
  wire credit_uni = (kind_uhead || kind_body) && !sel_synth;
  wire credit_drop = drop_pop && !sel_synth;
  wire credit_bhead = kind_bhead && !sel_synth && acq_win && ((snoop_set_now & ~gnt_out) == {NP{1'b0}});
  wire credit_bbody = kind_bbody && !sel_synth && ((pend_reg & ~gnt_out) == {NP{1'b0}});
  assign credit_valid = (credit_uni && granted) || credit_drop || credit_bhead || credit_bbody;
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
  wire [NUM_VC-1:0] write = arrive & {NUM_VC{s_accept}};
  always @(posedge clk) begin : update_vc
    integer lane;
    if (!rst_n) begin
      for (lane = 0; lane < NUM_VC; lane = lane + 1) begin
        count_reg[lane] <= {COUNT_W{1'b0}};
        rd_ptr_reg[lane] <= {PTR_W{1'b0}};
        wr_ptr_reg[lane] <= {PTR_W{1'b0}};
        mode_reg[lane] <= MODE_IDLE;
        out_reg[lane] <= `YNK_PORT_NONE;
        la_reg[lane] <= `YNK_PORT_NONE;
      end
      open_reg <= {NUM_VC{1'b0}};
      closing_reg <= {NUM_VC{1'b0}};
      set_reg <= {NP{1'b0}};
      pend_reg <= {NP{1'b0}};
    end else begin
      for (lane = 0; lane < NUM_VC; lane = lane + 1) begin
        // Write the arriving flit
        if (write[lane]) begin
          wr_ptr_reg[lane] <= (wr_ptr_reg[lane] == LAST_SLOT) ? {PTR_W{1'b0}} : wr_ptr_reg[lane] + 1'b1;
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
            rd_ptr_reg[lane] <= (rd_ptr_reg[lane] == LAST_SLOT) ? {PTR_W{1'b0}} : rd_ptr_reg[lane] + 1'b1;
          end
          mode_reg[lane] <= mode_after;
          if (kind_uhead) begin
            out_reg[lane] <= rc_out_port;
            la_reg[lane]  <= rc_la_next;
          end
        end else if (bcast_held && pick[lane]) begin
          mode_reg[lane] <= MODE_BCAST;
        end

        // Track occupancy
        if (write[lane] && !(pop && pick[lane] && !sel_synth)) begin
          count_reg[lane] <= count_reg[lane] + 1'b1;
        end else if (!write[lane] && pop && pick[lane] && !sel_synth) begin
          count_reg[lane] <= count_reg[lane] - 1'b1;
        end
      end

      // Track broadcast copies still owed
      if (bcast_held) begin
        if (kind_bhead) begin
          set_reg <= snoop_set_now;
        end
        pend_reg <= bcast_pop ? (kind_bhead ? snoop_set_now : set_reg) : pend_left;
      end
    end
  end

  // Store flits and packet headers, no reset needed
  always @(posedge clk) begin : store_flits
    integer lane;
    for (lane = 0; lane < NUM_VC; lane = lane + 1) begin
      if (write[lane]) begin
        buf_mem[lane][wr_ptr_reg[lane]] <= s_flit;
        if (s_flit[`YNK_RF_HEAD]) begin
          pkt_ctrl_reg[lane] <= s_flit[CTRL_W-1:0];
        end
      end
    end
  end

  // Read the granted flit in ST
  // Load the select in every cycle, not only on a grant, to keep the grant
  // off about 40 flop enables. The crossbar reads it only after a grant.
  always @(posedge clk) begin
    if (!rst_n) begin
      st_vc_reg <= {CLS_W{1'b0}};
      st_slot_reg <= {PTR_W{1'b0}};
      st_synth_reg <= 1'b0;
      st_la_reg <= `YNK_PORT_NONE;
      st_ctrl_reg <= {CTRL_W{1'b0}};
    end else begin
      st_vc_reg <= pick_cls;
      st_slot_reg <= sel_slot;
      st_synth_reg <= sel_synth;
      st_la_reg <= kind_uhead ? rc_la_next : sel_la;
      st_ctrl_reg <= sel_ctrl;
    end
  end

  always @(*) begin
    if (st_synth_reg) begin
      st_flit = {{FLIT_WIDTH{1'b0}}, st_ctrl_reg};
    end else begin
      st_flit = buf_mem[st_vc_reg][st_slot_reg];
    end
    if (!st_flit[`YNK_RF_BCAST]) begin
      st_flit[`YNK_RF_LA_PORT] = st_la_reg;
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
  wire [`YNK_EVT_DATA_W-1:0] head_evt_data;
  assign head_evt_data[`YNK_ED_CLS]  = pick_cls;
  assign head_evt_data[`YNK_ED_PORT] = IN_PORT_CODE;
  assign head_evt_data[`YNK_ED_SRC]  = {sel_ctrl[`YNK_RF_SRC_Y], sel_ctrl[`YNK_RF_SRC_X]};
  assign head_evt_data[`YNK_ED_DST]  = {sel_ctrl[`YNK_RF_DST_Y], sel_ctrl[`YNK_RF_DST_X]};
  wire dest_drop = route_drop && (rc_drop_code == `YNK_EVT_DEST_DROP);
  assign head_evt_data[`YNK_ED_DETAIL] = dest_drop ? 6'd0 : {
    kind_stray ? REASON_STRAY : rc_drop_reason, sel_ctrl[`YNK_RF_LA_PORT]
  };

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
        end else if (kind_bhead && acq_win && rc_bcast_trim) begin
          evt_valid <= 1'b1;
          evt_code  <= rc_bcast_trim_code;
          evt_data  <= head_evt_data;
        end
      end
    end
  end

endmodule
