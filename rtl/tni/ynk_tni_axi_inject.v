// Memory request injection
`include "ynk_defs.vh"

module ynk_tni_axi_inject #(
    parameter FLIT_WIDTH  = `YNK_FLIT_WIDTH,
    parameter ADDR_WIDTH  = `YNK_ADDR_WIDTH,
    parameter TNI_ENTRIES = `YNK_TNI_ENTRIES,
    parameter MESH_X      = `YNK_MESH_X,
    parameter MESH_Y      = `YNK_MESH_Y,
    parameter ENTRY_W     = 6,
    parameter CTRL_W      = `YNK_COORD_W,
    parameter HALF_W      = 256,
    parameter BANK_W      = 288,
    parameter RF_W        = `YNK_RF_W(FLIT_WIDTH),
    parameter NUM_CTRL    = MESH_Y,
    parameter LINE_LSB    = $clog2(HALF_W / 4)
) (
    input wire clk,
    input wire rst_n,

    input wire [`YNK_COORD_W-1:0] coord_x,
    input wire [`YNK_COORD_W-1:0] coord_y,
    input wire [   `YNK_NR_W-1:0] cfg_mem_route,
    input wire [             3:0] cfg_part,
    input wire [  ADDR_WIDTH-1:0] cfg_win_base,
    input wire [  ADDR_WIDTH-1:0] cfg_win_limit,
    input wire [    NUM_CTRL-1:0] cfg_ctrl_en,
    input wire [            31:0] cfg_token,
    input wire [             3:0] cfg_epoch,
    input wire                    cfg_stop_mreq,
    input wire [`YNK_STAMP_W-1:0] net_tick,

    // New entry, written to the descriptor RAM
    input wire                  alloc_valid,
    input wire                  alloc_send,
    input wire [   ENTRY_W-1:0] alloc_entry,
    input wire [           3:0] alloc_gen,
    input wire                  alloc_write,
    input wire [ADDR_WIDTH-1:0] alloc_addr,
    input wire [           7:0] alloc_len,
    input wire [           2:0] alloc_size,
    input wire [           1:0] alloc_type,
    input wire                  alloc_lock,
    input wire [           3:0] alloc_cache,
    input wire [           2:0] alloc_prot,
    input wire [           3:0] alloc_qos,
    input wire [           3:0] alloc_region,
    input wire [           1:0] alloc_halves,
    input wire [  LINE_LSB-1:0] alloc_end,
    input wire [    CTRL_W-1:0] alloc_ctrl,

    // New read sent at once, or refused by the window
    output wire direct_sent,
    output wire direct_reject,

    // Entries waiting to be sent
    input  wire [TNI_ENTRIES-1:0] pend_vec,
    input  wire [TNI_ENTRIES-1:0] granted_vec,
    output wire                   issue_valid,
    output wire [    ENTRY_W-1:0] issue_entry,

    // Entry RAM read
    output wire              rd_req,
    input  wire              rd_grant,
    input  wire [BANK_W-1:0] bank_low,
    input  wire [BANK_W-1:0] bank_high,

    // Outcome of a held entry
    output wire               sent_valid,
    output wire               sent_first,
    output wire [ENTRY_W-1:0] sent_entry,
    output wire               reject_valid,
    output wire [ENTRY_W-1:0] reject_entry,

    // M_REQ flits
    output wire            m_mreq_valid,
    input  wire            m_mreq_ready,
    output wire [RF_W-1:0] m_mreq_flit,

    output wire idle
);

  localparam HALF_BYTES = HALF_W / 8;
  localparam DESC_W = 1 + 4 + CTRL_W + 2 + LINE_LSB + ADDR_WIDTH + 8 + 3 + 2 + 1 + 4 + 3 + 4 + 4;
  localparam HM_STRB_W = 64;
  localparam HM_ADDR_W = 64;
  localparam [1:0] ONE_FLIT = 2'd1;

  // Descriptor RAM
  wire [DESC_W-1:0] alloc_desc = {
    alloc_write,
    alloc_gen,
    alloc_ctrl,
    alloc_halves,
    alloc_end,
    alloc_addr,
    alloc_len,
    alloc_size,
    alloc_type,
    alloc_lock,
    alloc_cache,
    alloc_prot,
    alloc_qos,
    alloc_region
  };
  wire [DESC_W-1:0] desc_rd_data;
  wire [ENTRY_W-1:0] pick_entry;

  ynk_ram_1r1w #(
      .WIDTH (DESC_W),
      .DEPTH (TNI_ENTRIES),
      .ADDR_W(ENTRY_W)
  ) u_desc (
      .clk(clk),
      .wr_en(alloc_valid),
      .wr_addr(alloc_entry),
      .wr_data(alloc_desc),
      .rd_en(issue_valid),
      .rd_addr(pick_entry),
      .rd_data(desc_rd_data)
  );

  // Pick a waiting entry, resends first
  wire [TNI_ENTRIES-1:0] pick_onehot;
  wire [    ENTRY_W-1:0] pick_index;
  wire [TNI_ENTRIES-1:0] resend_vec = pend_vec & granted_vec;
  wire [TNI_ENTRIES-1:0] pick_req = (|resend_vec) ? resend_vec : pend_vec;

  ynk_rr_arb #(
      .NUM_REQ(TNI_ENTRIES)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (pick_req),
      .advance(issue_valid),
      .gnt    (pick_onehot)
  );

  ynk_onehot_index #(
      .WIDTH      (TNI_ENTRIES),
      .INDEX_WIDTH(ENTRY_W)
  ) u_pick_index (
      .onehot(pick_onehot),
      .index (pick_index)
  );

  assign pick_entry = pick_index;

  // Read, land, then wait in the next register
  reg                inflight_reg;
  reg  [ENTRY_W-1:0] inflight_entry_reg;
  reg                inflight_granted_reg;
  reg                next_valid_reg;
  reg  [ENTRY_W-1:0] next_entry_reg;
  reg                next_granted_reg;
  reg  [ DESC_W-1:0] next_desc_reg;
  reg  [ BANK_W-1:0] next_low_reg;
  reg  [ BANK_W-1:0] next_high_reg;

  wire               pend_any = |pend_vec;

  assign rd_req = pend_any && !inflight_reg && !next_valid_reg;
  assign issue_valid = rd_req && rd_grant;
  assign issue_entry = pick_index;

  // Output packet register
  reg                       cur_valid_reg;
  reg  [`YNK_RF_CTRL_W-1:0] cur_ctrl_reg;
  reg  [     `YNK_HM_W-1:0] cur_hdr_reg;
  reg  [        HALF_W-1:0] cur_data0_reg;
  reg  [        HALF_W-1:0] cur_data1_reg;
  reg  [               1:0] cur_count_reg;
  reg  [               1:0] cur_index_reg;

  wire                      cur_last = cur_index_reg == cur_count_reg - 1'b1;
  wire                      cur_free = !cur_valid_reg || (m_mreq_ready && cur_last);
  wire                      can_load = cur_free && !cfg_stop_mreq;

  // Packet to load, from the next register or straight from allocation
  wire                      use_next = next_valid_reg;
  wire                      sel_write;
  wire [               3:0] sel_gen;
  wire [        CTRL_W-1:0] sel_ctrl;
  wire [               1:0] sel_halves;
  wire [      LINE_LSB-1:0] sel_end;
  wire [    ADDR_WIDTH-1:0] sel_addr;
  wire [               7:0] sel_len;
  wire [               2:0] sel_size;
  wire [               1:0] sel_type;
  wire                      sel_lock;
  wire [               3:0] sel_cache;
  wire [               2:0] sel_prot;
  wire [               3:0] sel_qos;
  wire [               3:0] sel_region;

  assign {sel_write, sel_gen, sel_ctrl, sel_halves, sel_end, sel_addr, sel_len, sel_size, sel_type, sel_lock,
          sel_cache, sel_prot, sel_qos, sel_region} = use_next ? next_desc_reg : alloc_desc;

  wire [ENTRY_W-1:0] sel_entry = use_next ? next_entry_reg : alloc_entry;
  wire sel_granted = use_next && next_granted_reg;

  // Check the window again on every injection
  wire [ADDR_WIDTH-1:0] sel_high = {sel_addr[ADDR_WIDTH-1:LINE_LSB], sel_end};
  reg ctrl_on;
  integer ctrl;

  always @(*) begin
    ctrl_on = 1'b0;
    for (ctrl = 0; ctrl < NUM_CTRL; ctrl = ctrl + 1) begin
      if (sel_ctrl == ctrl[CTRL_W-1:0]) begin
        ctrl_on = cfg_ctrl_en[ctrl];
      end
    end
  end

  wire window_ok = (sel_addr >= cfg_win_base) && (sel_high <= cfg_win_limit) && ctrl_on;

  // Token bucket
  wire allow;
  wire [2:0] charge_flits = 3'd2 + {2'd0, sel_halves[0]} + {2'd0, sel_halves[1]};
  wire load_next = next_valid_reg && can_load && window_ok && allow;
  wire drop_next = next_valid_reg && can_load && !window_ok;
  wire direct_open = alloc_send && !pend_any && !inflight_reg && !next_valid_reg && can_load;
  wire load_direct = direct_open && window_ok && allow;
  wire load = load_next || load_direct;

  assign direct_sent   = load_direct;
  assign direct_reject = direct_open && !window_ok;

  ynk_tni_regulator u_regulator (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_token   (cfg_token),
      .charge_valid(load),
      .charge_flits(charge_flits),
      .allow       (allow)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg   <= 1'b0;
      next_valid_reg <= 1'b0;
    end else begin
      inflight_reg <= issue_valid;
      if (inflight_reg) begin
        next_valid_reg <= 1'b1;
      end else if (load_next || drop_next) begin
        next_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue_valid) begin
      inflight_entry_reg   <= pick_index;
      inflight_granted_reg <= |(pick_onehot & granted_vec);
    end
    if (inflight_reg) begin
      next_entry_reg   <= inflight_entry_reg;
      next_granted_reg <= inflight_granted_reg;
      next_desc_reg    <= desc_rd_data;
      next_low_reg     <= bank_low;
      next_high_reg    <= bank_high;
    end
  end

  assign sent_valid   = load_next;
  assign sent_first   = !next_granted_reg;
  assign sent_entry   = next_entry_reg;
  assign reject_valid = drop_next;
  assign reject_entry = next_entry_reg;

  // First-hop lookahead port
  localparam integer HALF_CTRL_INT = NUM_CTRL / 2;
  localparam integer ROW_MASK_INT = NUM_CTRL / 2 - 1;
  localparam [CTRL_W-1:0] HALF_CTRL = HALF_CTRL_INT[CTRL_W-1:0];
  localparam [CTRL_W-1:0] ROW_MASK = ROW_MASK_INT[CTRL_W-1:0];

  wire [`YNK_COORD_W-1:0] dst_x = (sel_ctrl >= HALF_CTRL) ? MESH_X[`YNK_COORD_W-1:0] - 1'b1 :
      {`YNK_COORD_W{1'b0}};
  wire [`YNK_COORD_W-1:0] dst_y = ((sel_ctrl & ROW_MASK) << 1) | 3'd1;
  wire [`YNK_PORT_WIDTH-1:0] la_port;
  wire la_valid;

  ynk_lbdr u_lbdr (
      .cur_x     (coord_x),
      .cur_y     (coord_y),
      .dst_x     (dst_x),
      .dst_y     (dst_y),
      .dst_m     (1'b1),
      .route     (cfg_mem_route),
      .port      (la_port),
      .port_valid(la_valid)
  );

  // Stamp a resend under a GRANT half a stamp period back
  // Routers then rank it with the oldest requests, because its entry reserved
  // at the target NI lapses after GRANT_TIMEOUT.
  wire [`YNK_STAMP_W-1:0] resend_stamp = {~net_tick[`YNK_STAMP_W-1], net_tick[`YNK_STAMP_W-2:0]};

  // Header and route fields
  reg [`YNK_HM_W-1:0] header;
  reg [5:0] tag;
  integer bit_index;
  reg [`YNK_RF_CTRL_W-1:0] route_ctrl;

  always @(*) begin
    header = {`YNK_HM_W{1'b0}};
    header[`YNK_HM_OP] = sel_write ? `YNK_OP_WR : `YNK_OP_RD;
    header[`YNK_HM_DEVICE] = !sel_cache[1];
    header[`YNK_HM_WRITE] = sel_write;
    tag = 6'd0;
    for (bit_index = 0; bit_index < ENTRY_W; bit_index = bit_index + 1) begin
      tag[bit_index] = sel_entry[bit_index];
    end
    header[`YNK_HM_TAG] = tag;
    header[`YNK_HM_GEN] = sel_gen;
    header[`YNK_HM_EPOCH] = cfg_epoch;
    header[`YNK_HM_GRANTED] = sel_granted;
    header[`YNK_HM_SIZE] = sel_size;
    header[`YNK_HM_BURST] = sel_type;
    header[`YNK_HM_LEN] = sel_len;
    header[`YNK_HM_CACHE] = sel_cache;
    header[`YNK_HM_PROT] = sel_prot;
    header[`YNK_HM_QOS] = sel_qos;
    header[`YNK_HM_LOCK] = sel_lock;
    header[`YNK_HM_REGION] = sel_region;
    header[`YNK_HM_STAMP] = sel_granted ? resend_stamp : net_tick;
    header[`YNK_HM_ADDR] = {{(HM_ADDR_W - ADDR_WIDTH) {1'b0}}, sel_addr};
    if (sel_write) begin
      header[`YNK_HM_STRB] = {
        {(HM_STRB_W - 2 * HALF_BYTES) {1'b0}},
        next_high_reg[HALF_W+:HALF_BYTES],
        next_low_reg[HALF_W+:HALF_BYTES]
      };
    end

    route_ctrl = {`YNK_RF_CTRL_W{1'b0}};
    route_ctrl[`YNK_RF_CLS] = `YNK_CLS_M_REQ;
    route_ctrl[`YNK_RF_DST_X] = dst_x;
    route_ctrl[`YNK_RF_DST_Y] = dst_y;
    route_ctrl[`YNK_RF_DST_M] = 1'b1;
    route_ctrl[`YNK_RF_SRC_X] = coord_x;
    route_ctrl[`YNK_RF_SRC_Y] = coord_y;
    route_ctrl[`YNK_RF_PART] = cfg_part;
    route_ctrl[`YNK_RF_LA_PORT] = la_valid ? la_port : `YNK_PORT_NONE;
  end

  // Load the output packet
  always @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_reg <= 1'b0;
      cur_index_reg <= 2'd0;
    end else if (load) begin
      cur_valid_reg <= 1'b1;
      cur_index_reg <= 2'd0;
    end else if (cur_valid_reg && m_mreq_ready) begin
      cur_valid_reg <= !cur_last;
      cur_index_reg <= cur_index_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      cur_ctrl_reg  <= route_ctrl;
      cur_hdr_reg   <= header;
      cur_data0_reg <= sel_halves[0] ? next_low_reg[HALF_W-1:0] : next_high_reg[HALF_W-1:0];
      cur_data1_reg <= next_high_reg[HALF_W-1:0];
      if (!sel_write) begin
        cur_count_reg <= ONE_FLIT;
      end else begin
        cur_count_reg <= ONE_FLIT + {1'b0, sel_halves[0]} + {1'b0, sel_halves[1]};
      end
    end
  end

  // Present the current flit
  reg [`YNK_RF_CTRL_W-1:0] flit_ctrl;
  reg [FLIT_WIDTH-1:0] flit_payload;

  always @(*) begin
    flit_ctrl = cur_ctrl_reg;
    flit_ctrl[`YNK_RF_HEAD] = cur_index_reg == 2'd0;
    flit_ctrl[`YNK_RF_TAIL] = cur_last;
    case (cur_index_reg)
      2'd0: flit_payload = {{(FLIT_WIDTH - `YNK_HM_W) {1'b0}}, cur_hdr_reg};
      2'd1: flit_payload = {{(FLIT_WIDTH - HALF_W) {1'b0}}, cur_data0_reg};
      default: flit_payload = {{(FLIT_WIDTH - HALF_W) {1'b0}}, cur_data1_reg};
    endcase
  end

  assign m_mreq_valid = cur_valid_reg;
  assign m_mreq_flit  = {flit_payload, flit_ctrl};

  // Count a packet loaded but not started as held, so a stopped class reads idle under load
  wire cur_started = cur_valid_reg && (cur_index_reg != 2'd0);

  assign idle = !cur_started &&
      (cfg_stop_mreq || (!cur_valid_reg && !next_valid_reg && !inflight_reg && !pend_any));

endmodule
