// Partition and reconfiguration controller
`include "ynk_defs.vh"

module ynk_part_ctrl #(
    parameter MESH_X = 8,
    parameter MESH_Y = 8
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [MESH_X*MESH_Y-1:0] fuse,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`YNK_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire                       s_apb_pready,
    output reg  [               31:0] s_apb_prdata,
    output reg                        s_apb_pslverr,
    output reg                        irq,
    output reg                        init_done,

    // Configuration trees
    output reg  [           `YNK_CT_W-1:0] m_ct_word,
    input  wire                            s_rd_valid,
    input  wire [                    31:0] s_rd_data,
    input  wire [         `YNK_NUM_VC-1:0] idle_all,
    input  wire [MESH_X*MESH_Y+MESH_Y-1:0] evt_pending,

    output wire [`YNK_NUM_VC-1:0] stop,
    output wire [`YNK_NUM_VC-1:0] drain_prio
);

  localparam TILES = MESH_X * MESH_Y;
  localparam NUM_CTRL = MESH_Y;
  localparam NUM_NODES = TILES + NUM_CTRL;
  localparam NODE_PTR_W = 7;

  // Node EVENT word
  localparam EVENT_VALID_BIT = 0;
  localparam EVENT_CODE_LSB = 1;
  localparam EVENT_DATA_LSB = 5;
  localparam integer XNI_END_I = 64 + NUM_CTRL;
  localparam integer TILES_I = TILES;
  localparam [7:0] XNI_END = XNI_END_I[7:0];
  localparam [7:0] TILES8 = TILES_I[7:0];
  localparam integer MESH_X_I = MESH_X;
  localparam [7:0] MESH_X8 = MESH_X_I[7:0];
  localparam LOG_WIDTH = 59;
  localparam [6:0] INIT_LAST = `YNK_INIT_CYCLES - 1;
  localparam [31:0] DRAIN_TIMEOUT_RESET = 32'd1536;

  // APB states
  localparam [1:0] AP_IDLE = 2'd0;
  localparam [1:0] AP_TREE = 2'd1;
  localparam [1:0] AP_DONE = 2'd2;

  // Tree owners
  localparam [1:0] OWN_INIT = 2'd0;
  localparam [1:0] OWN_APB = 2'd1;
  localparam [1:0] OWN_EVT = 2'd2;
  localparam [1:0] OWN_ISOLATE = 2'd3;

  // Init broadcast steps
  localparam [1:0] IN_MEMBER_LO = 2'd0;
  localparam [1:0] IN_MEMBER_HI = 2'd1;
  localparam [1:0] IN_WAIT = 2'd2;
  localparam [1:0] IN_DONE = 2'd3;

  // Global register word index
  localparam [19:0] GW_ID = `YNK_G_ID >> 2;
  localparam [3:0] G_ID = GW_ID[3:0];
  localparam [19:0] GW_STATUS = `YNK_G_STATUS >> 2;
  localparam [3:0] G_STATUS = GW_STATUS[3:0];
  localparam [19:0] GW_RECONF_CMD = `YNK_G_RECONF_CMD >> 2;
  localparam [3:0] G_RECONF_CMD = GW_RECONF_CMD[3:0];
  localparam [19:0] GW_DRAIN_TIMEOUT = `YNK_G_DRAIN_TIMEOUT >> 2;
  localparam [3:0] G_DRAIN_TIMEOUT = GW_DRAIN_TIMEOUT[3:0];
  localparam [19:0] GW_IRQ_STATUS = `YNK_G_IRQ_STATUS >> 2;
  localparam [3:0] G_IRQ_STATUS = GW_IRQ_STATUS[3:0];
  localparam [19:0] GW_IRQ_MASK = `YNK_G_IRQ_MASK >> 2;
  localparam [3:0] G_IRQ_MASK = GW_IRQ_MASK[3:0];
  localparam [19:0] GW_LOG_COUNT = `YNK_G_LOG_COUNT >> 2;
  localparam [3:0] G_LOG_COUNT = GW_LOG_COUNT[3:0];
  localparam [19:0] GW_LOG_OVERFLOW = `YNK_G_LOG_OVERFLOW >> 2;
  localparam [3:0] G_LOG_OVERFLOW = GW_LOG_OVERFLOW[3:0];
  localparam [19:0] GW_LOG_DATA = `YNK_G_LOG_DATA >> 2;
  localparam [3:0] G_LOG_DATA = GW_LOG_DATA[3:0];
  localparam [19:0] GW_LOG_INFO = `YNK_G_LOG_INFO >> 2;
  localparam [3:0] G_LOG_INFO = GW_LOG_INFO[3:0];
  localparam [19:0] GW_LOG_POP = `YNK_G_LOG_POP >> 2;
  localparam [3:0] G_LOG_POP = GW_LOG_POP[3:0];
  localparam [19:0] GW_RECONF_CYCLES = `YNK_G_RECONF_CYCLES >> 2;
  localparam [3:0] G_RECONF_CYCLES = GW_RECONF_CYCLES[3:0];
  localparam [19:0] GW_FUSE_LO = `YNK_G_FUSE_LO >> 2;
  localparam [3:0] G_FUSE_LO = GW_FUSE_LO[3:0];
  localparam [19:0] GW_FUSE_HI = `YNK_G_FUSE_HI >> 2;
  localparam [3:0] G_FUSE_HI = GW_FUSE_HI[3:0];
  localparam [19:0] GW_TIMESTAMP = `YNK_G_TIMESTAMP >> 2;
  localparam [3:0] G_TIMESTAMP = GW_TIMESTAMP[3:0];

  // Register index sets of the two node kinds
  localparam [63:0] RT_READABLE = 64'h000000ff_ff3fffff;
  localparam [63:0] RT_WRITABLE = 64'h000000ff_ff3c7fff;
  localparam [63:0] RT_SHADOWED = 64'h000000ff_ff3c4ff7;
  localparam [63:0] XNI_READABLE = 64'h001fffff;
  localparam [63:0] XNI_WRITABLE = 64'h0011ffff;
  localparam [63:0] XNI_SHADOWED = 64'h0000ffff;

  wire [63:0] fuse_wide = {{(64 - TILES) {1'b0}}, fuse};

  // Init counter and member broadcast
  reg  [ 6:0] init_count_reg;
  reg  [ 1:0] init_step_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      init_count_reg <= 7'd0;
      init_done <= 1'b0;
    end else if (!init_done) begin
      init_count_reg <= init_count_reg + 7'd1;
      if (init_count_reg == INIT_LAST) init_done <= 1'b1;
    end
  end

  // Free-running timestamp
  reg [31:0] timestamp_reg;
  always @(posedge clk) begin
    if (!rst_n) timestamp_reg <= 32'd0;
    else timestamp_reg <= timestamp_reg + 32'd1;
  end

  // APB decode
  wire apb_access = s_apb_psel && s_apb_penable;
  wire [`YNK_NODE_W-1:0] ap_node = s_apb_paddr[15:9];
  wire [`YNK_REG_INDEX_W-1:0] ap_reg = s_apb_paddr[8:2];
  wire [`YNK_REG_ACTIVE_BIT-1:0] ap_index = ap_reg[`YNK_REG_ACTIVE_BIT-1:0];
  wire ap_active = ap_reg[`YNK_REG_ACTIVE_BIT];
  wire [3:0] ap_gindex = s_apb_paddr[5:2];
  wire ap_aligned = s_apb_paddr[1:0] == 2'b00;
  wire ap_in_global = (s_apb_paddr[19:16] == 4'd0) && (s_apb_paddr[15:6] == 10'd0) &&
      (ap_gindex <= G_TIMESTAMP);
  wire ap_in_nodes = s_apb_paddr[19:16] == 4'd1;
  wire ap_node_rt = {1'b0, ap_node} < TILES8;
  wire ap_node_xni = (ap_node >= `YNK_NODE_XNI_BASE) && ({1'b0, ap_node} < XNI_END);
  wire ap_node_all = ap_node == `YNK_NODE_ALL;
  wire unused_pprot = ^s_apb_pprot;
  wire ap_strb_bad = s_apb_pwrite && (s_apb_pstrb != 4'hf);

  // Node register map check
  reg ap_node_ok;
  always @(*) begin
    ap_node_ok = 1'b0;
    if (ap_node_rt || ap_node_all) begin
      if (s_apb_pwrite) ap_node_ok = !ap_active && RT_WRITABLE[ap_index];
      else ap_node_ok = ap_active ? RT_SHADOWED[ap_index] : RT_READABLE[ap_index];
      if (ap_node_all && !s_apb_pwrite) ap_node_ok = 1'b0;
    end else if (ap_node_xni) begin
      if (s_apb_pwrite) ap_node_ok = !ap_active && XNI_WRITABLE[ap_index];
      else ap_node_ok = ap_active ? XNI_SHADOWED[ap_index] : XNI_READABLE[ap_index];
    end
  end

  wire ap_global_writable = (ap_gindex == G_RECONF_CMD) || (ap_gindex == G_DRAIN_TIMEOUT) ||
      (ap_gindex == G_IRQ_STATUS) || (ap_gindex == G_IRQ_MASK) || (ap_gindex == G_LOG_POP);
  wire ap_global_ok = ap_in_global && (!s_apb_pwrite || ap_global_writable);
  wire ap_error = !ap_aligned || ap_strb_bad || !(ap_global_ok || (ap_in_nodes && ap_node_ok));
  wire ap_is_node = !ap_error && ap_in_nodes;

  // APB control
  reg [1:0] apb_state_reg;
  wire ap_start = (apb_state_reg == AP_IDLE) && apb_access && init_done;
  wire ap_global_op = ap_start && !ap_is_node;
  wire ap_global_write = ap_global_op && !ap_error && s_apb_pwrite;

  // Tree issue arbitration
  wire [NODE_PTR_W-1:0] evt_pick;
  wire evt_pick_found;
  wire [NODE_PTR_W-1:0] isolate_index;
  wire isolate_found;
  reg [NUM_NODES-1:0] isolate_pending_reg;
  reg tree_busy_reg;
  reg [1:0] tree_owner_reg;
  reg ap_tree_pending_reg;
  reg [`YNK_CT_W-1:0] ap_word_reg;
  wire commit_req;
  wire commit_grant;

  wire init_req = (init_step_reg == IN_MEMBER_LO) || (init_step_reg == IN_MEMBER_HI);
  wire evt_any = evt_pick_found;
  wire grant_init = !tree_busy_reg && init_req;
  assign commit_grant = !tree_busy_reg && !init_req && commit_req;
  wire grant_apb = !tree_busy_reg && !init_req && !commit_req && ap_tree_pending_reg;
  wire isolate_any = isolate_found;
  wire grant_isolate = !tree_busy_reg && !init_req && !commit_req && !ap_tree_pending_reg &&
      isolate_any;
  wire grant_evt = !tree_busy_reg && !init_req && !commit_req && !ap_tree_pending_reg &&
      !isolate_any && evt_any;
  wire rsp_apb = s_rd_valid && tree_busy_reg && (tree_owner_reg == OWN_APB);
  wire rsp_evt = s_rd_valid && tree_busy_reg && (tree_owner_reg == OWN_EVT);

  // Round-robin pick of a pending node
  reg [NODE_PTR_W-1:0] evt_last_reg;

  ynk_rr_pick #(
      .WIDTH(NUM_NODES),
      .INDEX_WIDTH(NODE_PTR_W)
  ) u_evt_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (evt_pending),
      .last (evt_last_reg),
      .found(evt_pick_found),
      .index(evt_pick)
  );

  wire evt_pick_rt = {1'b0, evt_pick} < TILES8;
  wire [`YNK_NODE_W-1:0] evt_node = evt_pick_rt ? evt_pick :
      evt_pick - TILES8[6:0] + `YNK_NODE_XNI_BASE;
  wire [`YNK_REG_INDEX_W-1:0] evt_reg = evt_pick_rt ? `YNK_R_EVENT : `YNK_X_EVENT;
  reg [`YNK_NODE_W-1:0] evt_node_reg;

  // Routers reported dead or cut off, and the target NIs behind them, excluded from the drain
  wire [NUM_NODES-1:0] isolate_pick = {{(NUM_NODES - 1) {1'b0}}, 1'b1} << isolate_index;

  ynk_rr_pick #(
      .WIDTH(NUM_NODES),
      .INDEX_WIDTH(NODE_PTR_W)
  ) u_isolate_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (isolate_pending_reg),
      .last ({NODE_PTR_W{1'b1}}),
      .found(isolate_found),
      .index(isolate_index)
  );

  wire isolate_rt = {1'b0, isolate_index} < TILES8;
  wire [`YNK_NODE_W-1:0] isolate_node = isolate_rt ? isolate_index :
      isolate_index - TILES8[6:0] + `YNK_NODE_XNI_BASE;
  wire [`YNK_REG_INDEX_W-1:0] isolate_reg = isolate_rt ? `YNK_R_NODE_CTRL : `YNK_X_NODE_CTRL;

  // Neighbour of the reporting router through the reported port
  wire rsp_event_valid = s_rd_data[EVENT_VALID_BIT];
  wire [`YNK_EVT_CODE_W-1:0] rsp_code = s_rd_data[EVENT_CODE_LSB+:`YNK_EVT_CODE_W];
  wire [`YNK_EVT_DATA_W-1:0] rsp_data = s_rd_data[EVENT_DATA_LSB+:`YNK_EVT_DATA_W];
  wire [`YNK_PORT_WIDTH-1:0] rsp_port = rsp_data[`YNK_ED_PORT];
  wire [7:0] rsp_node = {1'b0, evt_node_reg};
  reg [7:0] dead_node;
  reg dead_valid;
  always @(*) begin
    dead_node = rsp_node;
    dead_valid = rsp_evt && rsp_event_valid && (rsp_code == `YNK_EVT_NBR_DEAD) && (rsp_node < TILES8);
    case (rsp_port)
      `YNK_PORT_N: dead_node = rsp_node + MESH_X8;
      `YNK_PORT_E: dead_node = rsp_node + 8'd1;
      `YNK_PORT_S: dead_node = rsp_node - MESH_X8;
      `YNK_PORT_W: dead_node = rsp_node - 8'd1;
      default: dead_valid = 1'b0;
    endcase
    if (dead_node >= TILES8) dead_valid = 1'b0;
  end

  wire link_fail_valid = rsp_evt && rsp_event_valid && (rsp_code == `YNK_EVT_LINK_FAIL) &&
      (rsp_node < TILES8);

  // Target NI of each controller router, excluded with its router
  wire [NUM_CTRL-1:0] xni_isolate;
  genvar c;
  generate
    for (c = 0; c < NUM_CTRL; c = c + 1) begin : g_host
      localparam integer HOST_X = (c < NUM_CTRL / 2) ? 0 : MESH_X - 1;
      localparam integer HOST_Y = 2 * (c % (NUM_CTRL / 2)) + 1;
      localparam integer HOST_I = HOST_Y * MESH_X + HOST_X;
      localparam [7:0] HOST = HOST_I[7:0];
      localparam [3:0] HOST_LINKS = {
        HOST_X != 0, HOST_Y != 0, HOST_X != MESH_X - 1, HOST_Y != MESH_Y - 1
      };

      // Collect the link failures reported at either end of the router's links
      reg [3:0] failed_reg;
      reg [3:0] report;
      always @(*) begin
        report = 4'd0;
        if (rsp_node == HOST && rsp_port < `YNK_PORT_L) report[rsp_port[1:0]] = 1'b1;
        if (HOST_LINKS[0] && rsp_node == HOST + MESH_X8 && rsp_port == `YNK_PORT_S)
          report[0] = 1'b1;
        if (HOST_LINKS[1] && rsp_node == HOST + 8'd1 && rsp_port == `YNK_PORT_W) report[1] = 1'b1;
        if (HOST_LINKS[2] && rsp_node == HOST - MESH_X8 && rsp_port == `YNK_PORT_N)
          report[2] = 1'b1;
        if (HOST_LINKS[3] && rsp_node == HOST - 8'd1 && rsp_port == `YNK_PORT_E) report[3] = 1'b1;
      end

      wire [3:0] failed_next = failed_reg | (link_fail_valid ? report : 4'd0);
      wire cut_off = (failed_reg & HOST_LINKS) == HOST_LINKS;
      wire cut_off_next = (failed_next & HOST_LINKS) == HOST_LINKS;

      always @(posedge clk) begin
        if (!rst_n) failed_reg <= 4'd0;
        else failed_reg <= failed_next;
      end

      assign xni_isolate[c] = (dead_valid && (dead_node == HOST)) || (!cut_off && cut_off_next);
    end
  endgenerate

  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      isolate_pending_reg <= {NUM_NODES{1'b0}};
    end else begin
      if (grant_isolate) isolate_pending_reg <= isolate_pending_reg & ~isolate_pick;
      for (k = 0; k < TILES; k = k + 1) begin
        if (dead_valid && (dead_node == k[7:0])) isolate_pending_reg[k] <= 1'b1;
      end
      for (k = 0; k < NUM_CTRL; k = k + 1) begin
        if (xni_isolate[k]) isolate_pending_reg[TILES+k] <= 1'b1;
      end
    end
  end

  // Tree words
  wire [`YNK_REG_INDEX_W-1:0] member_lo_both = `YNK_R_MEMBER_LO | (7'd1 << `YNK_REG_ACTIVE_BIT);
  wire [`YNK_REG_INDEX_W-1:0] member_hi_both = `YNK_R_MEMBER_HI | (7'd1 << `YNK_REG_ACTIVE_BIT);
  wire [`YNK_CT_W-1:0] init_word = (init_step_reg == IN_MEMBER_LO) ?
      {~fuse_wide[31:0], member_lo_both, `YNK_NODE_ALL, `YNK_CTOP_WRITE} :
      {~fuse_wide[63:32], member_hi_both, `YNK_NODE_ALL, `YNK_CTOP_WRITE};
  wire [`YNK_CT_W-1:0] isolate_word = {32'd1, isolate_reg, isolate_node, `YNK_CTOP_WRITE};
  wire [`YNK_CT_W-1:0] commit_word = {32'd0, 7'd0, `YNK_NODE_ALL, `YNK_CTOP_COMMIT};
  wire [`YNK_CT_W-1:0] evt_word = {32'd0, evt_reg, evt_node, `YNK_CTOP_READ};
  wire [`YNK_CT_W-1:0] ap_word = {
    s_apb_pwdata, ap_reg, ap_node, s_apb_pwrite ? `YNK_CTOP_WRITE : `YNK_CTOP_READ
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      m_ct_word <= {`YNK_CT_W{1'b0}};
      tree_busy_reg <= 1'b0;
      tree_owner_reg <= OWN_INIT;
      init_step_reg <= IN_MEMBER_LO;
      evt_last_reg <= {NODE_PTR_W{1'b1}};
      evt_node_reg <= {`YNK_NODE_W{1'b0}};
    end else begin
      m_ct_word <= {`YNK_CT_W{1'b0}};

      // Issue one word
      if (grant_init) begin
        m_ct_word <= init_word;
        tree_busy_reg <= 1'b1;
        tree_owner_reg <= OWN_INIT;
      end else if (commit_grant) begin
        m_ct_word <= commit_word;
      end else if (grant_apb) begin
        m_ct_word <= ap_word_reg;
        tree_busy_reg <= 1'b1;
        tree_owner_reg <= OWN_APB;
      end else if (grant_isolate) begin
        m_ct_word <= isolate_word;
        tree_busy_reg <= 1'b1;
        tree_owner_reg <= OWN_ISOLATE;
      end else if (grant_evt) begin
        m_ct_word <= evt_word;
        tree_busy_reg <= 1'b1;
        tree_owner_reg <= OWN_EVT;
        evt_last_reg <= evt_pick;
        evt_node_reg <= evt_node;
      end else if (s_rd_valid) begin
        tree_busy_reg <= 1'b0;
      end

      // Step the member broadcast
      case (init_step_reg)
        IN_MEMBER_LO: if (grant_init) init_step_reg <= IN_MEMBER_HI;
        IN_MEMBER_HI: if (grant_init) init_step_reg <= IN_WAIT;
        IN_WAIT: if (s_rd_valid) init_step_reg <= IN_DONE;
        default: init_step_reg <= IN_DONE;
      endcase
    end
  end

  // Global registers
  reg [31:0] drain_timeout_reg;
  reg [2:0] irq_mask_reg;
  reg irq_overflow_reg;
  reg irq_reconf_reg;
  reg reconf_aborted_reg;
  wire log_not_empty;
  wire [5:0] log_count;
  wire [31:0] log_overflow;
  wire log_overflow_pulse;
  wire [LOG_WIDTH-1:0] log_head;
  wire seq_busy;
  wire seq_done;
  wire seq_aborted;
  wire [1:0] seq_abort_step;
  wire [31:0] seq_cycles;
  wire [3:0] seq_epoch;
  // The sequencer leaves busy in the cycle its done pulse is set, so the outcome bits bypass
  // their registers in that cycle to avoid reading the previous outcome
  wire reconf_aborted = seq_done ? seq_aborted : reconf_aborted_reg;
  wire [2:0] irq_status = {irq_reconf_reg || seq_done, irq_overflow_reg, log_not_empty};
  wire reconf_start = ap_global_write && (ap_gindex == G_RECONF_CMD) && s_apb_pwdata[0] && !seq_busy;
  wire log_pop = ap_global_write && (ap_gindex == G_LOG_POP);
  wire irq_clear = ap_global_write && (ap_gindex == G_IRQ_STATUS);

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_timeout_reg <= DRAIN_TIMEOUT_RESET;
      irq_mask_reg <= 3'd0;
      irq_overflow_reg <= 1'b0;
      irq_reconf_reg <= 1'b0;
      reconf_aborted_reg <= 1'b0;
      irq <= 1'b0;
    end else begin
      if (ap_global_write && (ap_gindex == G_DRAIN_TIMEOUT)) drain_timeout_reg <= s_apb_pwdata;
      if (ap_global_write && (ap_gindex == G_IRQ_MASK)) irq_mask_reg <= s_apb_pwdata[2:0];

      // Sticky status bits, write one to clear
      if (log_overflow_pulse) irq_overflow_reg <= 1'b1;
      else if (irq_clear && s_apb_pwdata[1]) irq_overflow_reg <= 1'b0;
      if (seq_done) irq_reconf_reg <= 1'b1;
      else if (irq_clear && s_apb_pwdata[2]) irq_reconf_reg <= 1'b0;
      if (seq_done) reconf_aborted_reg <= seq_aborted;

      irq <= |(irq_status & ~irq_mask_reg);
    end
  end

  // Global read mux
  reg [31:0] global_rdata;
  always @(*) begin
    global_rdata = 32'd0;
    case (ap_gindex)
      G_ID: global_rdata = `YNK_G_ID_VALUE;
      G_STATUS: global_rdata = {24'd0, seq_epoch, 1'b0, reconf_aborted, seq_busy, init_done};
      G_DRAIN_TIMEOUT: global_rdata = drain_timeout_reg;
      G_IRQ_STATUS: global_rdata = {29'd0, irq_status};
      G_IRQ_MASK: global_rdata = {29'd0, irq_mask_reg};
      G_LOG_COUNT: global_rdata = {26'd0, log_count};
      G_LOG_OVERFLOW: global_rdata = log_overflow;
      G_LOG_DATA: global_rdata = log_not_empty ? {4'd0, log_head[LOG_WIDTH-1-:28]} : 32'd0;
      G_LOG_INFO: global_rdata = log_not_empty ? {1'b1, log_head[30:0]} : 32'd0;
      G_RECONF_CYCLES: global_rdata = seq_cycles;
      G_FUSE_LO: global_rdata = fuse_wide[31:0];
      G_FUSE_HI: global_rdata = fuse_wide[63:32];
      G_TIMESTAMP: global_rdata = timestamp_reg;
      default: global_rdata = 32'd0;
    endcase
  end

  // APB transfer, one wait state for global registers
  always @(posedge clk) begin
    if (!rst_n) begin
      apb_state_reg <= AP_IDLE;
      ap_tree_pending_reg <= 1'b0;
      ap_word_reg <= {`YNK_CT_W{1'b0}};
      s_apb_prdata <= 32'd0;
      s_apb_pslverr <= 1'b0;
    end else begin
      case (apb_state_reg)
        AP_IDLE: begin
          if (ap_start) begin
            if (ap_is_node) begin
              apb_state_reg <= AP_TREE;
              ap_tree_pending_reg <= 1'b1;
              ap_word_reg <= ap_word;
            end else begin
              apb_state_reg <= AP_DONE;
              s_apb_prdata  <= (ap_error || s_apb_pwrite) ? 32'd0 : global_rdata;
              s_apb_pslverr <= ap_error;
            end
          end
        end
        AP_TREE: begin
          if (grant_apb) ap_tree_pending_reg <= 1'b0;
          if (rsp_apb) begin
            apb_state_reg <= AP_DONE;
            s_apb_prdata  <= s_rd_data;
            s_apb_pslverr <= 1'b0;
          end
        end
        default: begin
          apb_state_reg <= AP_IDLE;
          s_apb_pslverr <= 1'b0;
        end
      endcase
    end
  end

  assign s_apb_pready = apb_state_reg == AP_DONE;

  // Fault log
  reg abort_pending_reg;
  reg [1:0] abort_step_reg;
  wire evt_record_valid = rsp_evt && rsp_event_valid;
  wire abort_push = abort_pending_reg && !evt_record_valid;
  wire [`YNK_EVT_DATA_W-1:0] abort_data = {4'd0, abort_step_reg, 18'd0};
  wire [LOG_WIDTH-1:0] log_entry = evt_record_valid ?
      {rsp_code, rsp_data, evt_node_reg, timestamp_reg[23:0]} :
      {`YNK_EVT_RECONF_ABORT, abort_data, `YNK_NODE_ALL, timestamp_reg[23:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_pending_reg <= 1'b0;
      abort_step_reg <= 2'd0;
    end else begin
      if (seq_aborted) begin
        abort_pending_reg <= 1'b1;
        abort_step_reg <= seq_abort_step;
      end else if (abort_push) begin
        abort_pending_reg <= 1'b0;
      end
    end
  end

  ynk_cfg_log #(
      .ENTRY_WIDTH(LOG_WIDTH)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .push(evt_record_valid || abort_push),
      .push_entry(log_entry),
      .pop(log_pop),
      .head(log_head),
      .not_empty(log_not_empty),
      .count(log_count),
      .overflow(log_overflow),
      .overflow_pulse(log_overflow_pulse)
  );

  // Reconfiguration sequencer
  ynk_reconf_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .start(reconf_start),
      .drain_timeout(drain_timeout_reg),
      .idle_all(idle_all),
      .commit_req(commit_req),
      .commit_grant(commit_grant),
      .stop(stop),
      .drain_prio(drain_prio),
      .busy(seq_busy),
      .done(seq_done),
      .aborted(seq_aborted),
      .abort_step(seq_abort_step),
      .cycles(seq_cycles),
      .epoch(seq_epoch)
  );

endmodule
