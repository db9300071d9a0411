// Tile NI AXI side
`include "ynk_defs.vh"

module ynk_tni_axi #(
    parameter FLIT_WIDTH   = `YNK_FLIT_WIDTH,
    parameter DATA_WIDTH   = `YNK_DATA_WIDTH,
    parameter ADDR_WIDTH   = `YNK_ADDR_WIDTH,
    parameter AXI_ID_WIDTH = `YNK_AXI_ID_WIDTH,
    parameter TNI_ENTRIES  = `YNK_TNI_ENTRIES,
    parameter MESH_X       = `YNK_MESH_X,
    parameter MESH_Y       = `YNK_MESH_Y,
    parameter RF_W         = `YNK_RF_W(FLIT_WIDTH),
    parameter NUM_CTRL     = MESH_Y,
    parameter STRB_WIDTH   = DATA_WIDTH / 8
) (
    input wire clk,
    input wire rst_n,

    // Position and start-up
    input wire [`YNK_COORD_W-1:0] coord_x,
    input wire [`YNK_COORD_W-1:0] coord_y,
    input wire                    init_done,

    // Active configuration
    /* verilator lint_off UNUSEDSIGNAL */  // domain and tree fields serve the stream side
    input wire [   `YNK_RX_W-1:0] cfg_route,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [             3:0] cfg_part,
    input wire [  ADDR_WIDTH-1:0] cfg_win_base,
    input wire [  ADDR_WIDTH-1:0] cfg_win_limit,
    input wire [    NUM_CTRL-1:0] cfg_ctrl_en,
    input wire [            31:0] cfg_token,
    /* verilator lint_off UNUSEDSIGNAL */  // upper half is the snoop timeout
    input wire [            31:0] cfg_timeouts,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [             3:0] cfg_epoch,
    input wire                    cfg_stop_mreq,
    input wire [`YNK_STAMP_W-1:0] net_tick,

    // AXI4 write address
    input  wire                    s_axi_awvalid,
    output wire                    s_axi_awready,
    input  wire [AXI_ID_WIDTH-1:0] s_axi_awid,
    input  wire [  ADDR_WIDTH-1:0] s_axi_awaddr,
    input  wire [             7:0] s_axi_awlen,
    input  wire [             2:0] s_axi_awsize,
    input  wire [             1:0] s_axi_awburst,
    input  wire                    s_axi_awlock,
    input  wire [             3:0] s_axi_awcache,
    input  wire [             2:0] s_axi_awprot,
    input  wire [             3:0] s_axi_awqos,
    input  wire [             3:0] s_axi_awregion,

    // AXI4 write data
    input  wire                  s_axi_wvalid,
    output wire                  s_axi_wready,
    input  wire [DATA_WIDTH-1:0] s_axi_wdata,
    input  wire [STRB_WIDTH-1:0] s_axi_wstrb,
    /* verilator lint_off UNUSEDSIGNAL */  // beat counts come from AWLEN
    input  wire                  s_axi_wlast,
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI4 write response
    output wire                    s_axi_bvalid,
    input  wire                    s_axi_bready,
    output wire [AXI_ID_WIDTH-1:0] s_axi_bid,
    output wire [             1:0] s_axi_bresp,

    // AXI4 read address
    input  wire                    s_axi_arvalid,
    output wire                    s_axi_arready,
    input  wire [AXI_ID_WIDTH-1:0] s_axi_arid,
    input  wire [  ADDR_WIDTH-1:0] s_axi_araddr,
    input  wire [             7:0] s_axi_arlen,
    input  wire [             2:0] s_axi_arsize,
    input  wire [             1:0] s_axi_arburst,
    input  wire                    s_axi_arlock,
    input  wire [             3:0] s_axi_arcache,
    input  wire [             2:0] s_axi_arprot,
    input  wire [             3:0] s_axi_arqos,
    input  wire [             3:0] s_axi_arregion,

    // AXI4 read data
    output wire                    s_axi_rvalid,
    input  wire                    s_axi_rready,
    output wire [AXI_ID_WIDTH-1:0] s_axi_rid,
    output wire [  DATA_WIDTH-1:0] s_axi_rdata,
    output wire [             1:0] s_axi_rresp,
    output wire                    s_axi_rlast,

    // M_REQ flits to the wrapper
    output wire            m_mreq_valid,
    input  wire            m_mreq_ready,
    output wire [RF_W-1:0] m_mreq_flit,

    // M_RSP flits from the wrapper
    input  wire            s_mrsp_valid,
    output wire            s_mrsp_ready,
    input  wire [RF_W-1:0] s_mrsp_flit,
    input  wire            s_mrsp_cut,

    // Drain and events
    output wire                       idle_mreq,
    output wire                       idle_mrsp,
    output wire                       evt_valid,
    output wire [`YNK_EVT_CODE_W-1:0] evt_code,
    output wire [`YNK_EVT_DATA_W-1:0] evt_data
);

  localparam ENTRY_W = $clog2(TNI_ENTRIES);
  localparam CTRL_W = `YNK_COORD_W;
  // A data flit and an AXI beat carry one half line
  localparam HALF_W = DATA_WIDTH;
  localparam BANK_W = HALF_W + HALF_W / 8;
  localparam LINE_LSB = $clog2(HALF_W / 4);
  localparam LINE_IDX_W = 12 - LINE_LSB;

  // Open the ports in the first cycle out of reset with start-up done
  wire ports_open = init_done && rst_n;

  // Close every port while in reset, since the readies and valids come from
  // registers that hold their old value in the first reset cycle. RLAST comes from
  // the R queue storage, which is never reset, so it is also masked by RVALID to
  // stay low after the reset ends.
  wire aw_ready_core;
  wire ar_ready_core;
  wire w_ready_core;
  wire mrsp_ready_core;
  wire b_valid_core;
  wire r_valid_core;
  wire r_last_core;

  assign s_axi_awready = aw_ready_core & rst_n;
  assign s_axi_arready = ar_ready_core & rst_n;
  assign s_axi_wready  = w_ready_core & rst_n;
  assign s_mrsp_ready  = mrsp_ready_core & rst_n;
  assign s_axi_bvalid  = b_valid_core & rst_n;
  assign s_axi_rvalid  = r_valid_core & rst_n;
  assign s_axi_rlast   = r_last_core & r_valid_core & rst_n;

  // Address intake and checks
  wire                    burst_valid;
  wire                    burst_ready;
  wire                    burst_write;
  wire [AXI_ID_WIDTH-1:0] burst_id;
  wire [  ADDR_WIDTH-1:0] burst_addr;
  wire [             7:0] burst_len;
  wire [             2:0] burst_size;
  wire [             1:0] burst_type;
  wire                    burst_lock;
  wire [             3:0] burst_cache;
  wire [             2:0] burst_prot;
  wire [             3:0] burst_qos;
  wire [             3:0] burst_region;
  wire [             1:0] burst_resp;
  wire [             8:0] burst_first_beats;
  wire [             6:0] burst_line_beats;
  wire [    LINE_LSB-1:0] burst_restart;
  wire                    burst_wrap_big;
  wire [  LINE_IDX_W-1:0] burst_wrap_mask;
  wire [  LINE_IDX_W-1:0] burst_next_line;
  wire                    intake_idle;

  ynk_tni_axi_intake #(
      .DATA_WIDTH  (DATA_WIDTH),
      .HALF_W      (HALF_W),
      .ADDR_WIDTH  (ADDR_WIDTH),
      .AXI_ID_WIDTH(AXI_ID_WIDTH),
      .NUM_CTRL    (NUM_CTRL)
  ) u_intake (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (ports_open),
      .cfg_win_base       (cfg_win_base),
      .cfg_win_limit      (cfg_win_limit),
      .cfg_ctrl_en        (cfg_ctrl_en),
      .s_aw_valid         (s_axi_awvalid),
      .s_aw_ready         (aw_ready_core),
      .s_aw_id            (s_axi_awid),
      .s_aw_addr          (s_axi_awaddr),
      .s_aw_len           (s_axi_awlen),
      .s_aw_size          (s_axi_awsize),
      .s_aw_burst         (s_axi_awburst),
      .s_aw_lock          (s_axi_awlock),
      .s_aw_cache         (s_axi_awcache),
      .s_aw_prot          (s_axi_awprot),
      .s_aw_qos           (s_axi_awqos),
      .s_aw_region        (s_axi_awregion),
      .s_ar_valid         (s_axi_arvalid),
      .s_ar_ready         (ar_ready_core),
      .s_ar_id            (s_axi_arid),
      .s_ar_addr          (s_axi_araddr),
      .s_ar_len           (s_axi_arlen),
      .s_ar_size          (s_axi_arsize),
      .s_ar_burst         (s_axi_arburst),
      .s_ar_lock          (s_axi_arlock),
      .s_ar_cache         (s_axi_arcache),
      .s_ar_prot          (s_axi_arprot),
      .s_ar_qos           (s_axi_arqos),
      .s_ar_region        (s_axi_arregion),
      .m_burst_valid      (burst_valid),
      .m_burst_ready      (burst_ready),
      .m_burst_write      (burst_write),
      .m_burst_id         (burst_id),
      .m_burst_addr       (burst_addr),
      .m_burst_len        (burst_len),
      .m_burst_size       (burst_size),
      .m_burst_type       (burst_type),
      .m_burst_lock       (burst_lock),
      .m_burst_cache      (burst_cache),
      .m_burst_prot       (burst_prot),
      .m_burst_qos        (burst_qos),
      .m_burst_region     (burst_region),
      .m_burst_resp       (burst_resp),
      .m_burst_first_beats(burst_first_beats),
      .m_burst_line_beats (burst_line_beats),
      .m_burst_restart    (burst_restart),
      .m_burst_wrap_big   (burst_wrap_big),
      .m_burst_wrap_mask  (burst_wrap_mask),
      .m_burst_next_line  (burst_next_line),
      .idle               (intake_idle)
  );

  // Line packets
  wire                    pkt_valid;
  wire                    pkt_ready;
  wire                    pkt_write;
  wire [AXI_ID_WIDTH-1:0] pkt_id;
  wire [  ADDR_WIDTH-1:0] pkt_addr;
  wire [             7:0] pkt_len;
  wire [             2:0] pkt_size;
  wire [             1:0] pkt_type;
  wire                    pkt_lock;
  wire [             3:0] pkt_cache;
  wire [             2:0] pkt_prot;
  wire [             3:0] pkt_qos;
  wire [             3:0] pkt_region;
  wire [             1:0] pkt_resp;
  wire [             1:0] pkt_halves;
  wire [    LINE_LSB-1:0] pkt_end;
  wire [      CTRL_W-1:0] pkt_ctrl;
  wire                    pkt_last;
  wire                    split_idle;

  ynk_tni_axi_split #(
      .ADDR_WIDTH  (ADDR_WIDTH),
      .AXI_ID_WIDTH(AXI_ID_WIDTH),
      .NUM_CTRL    (NUM_CTRL),
      .CTRL_W      (CTRL_W),
      .HALF_W      (HALF_W)
  ) u_split (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_burst_valid      (burst_valid),
      .s_burst_ready      (burst_ready),
      .s_burst_write      (burst_write),
      .s_burst_id         (burst_id),
      .s_burst_addr       (burst_addr),
      .s_burst_len        (burst_len),
      .s_burst_size       (burst_size),
      .s_burst_type       (burst_type),
      .s_burst_lock       (burst_lock),
      .s_burst_cache      (burst_cache),
      .s_burst_prot       (burst_prot),
      .s_burst_qos        (burst_qos),
      .s_burst_region     (burst_region),
      .s_burst_resp       (burst_resp),
      .s_burst_first_beats(burst_first_beats),
      .s_burst_line_beats (burst_line_beats),
      .s_burst_restart    (burst_restart),
      .s_burst_wrap_big   (burst_wrap_big),
      .s_burst_wrap_mask  (burst_wrap_mask),
      .s_burst_next_line  (burst_next_line),
      .m_pkt_valid        (pkt_valid),
      .m_pkt_ready        (pkt_ready),
      .m_pkt_write        (pkt_write),
      .m_pkt_id           (pkt_id),
      .m_pkt_addr         (pkt_addr),
      .m_pkt_len          (pkt_len),
      .m_pkt_size         (pkt_size),
      .m_pkt_type         (pkt_type),
      .m_pkt_lock         (pkt_lock),
      .m_pkt_cache        (pkt_cache),
      .m_pkt_prot         (pkt_prot),
      .m_pkt_qos          (pkt_qos),
      .m_pkt_region       (pkt_region),
      .m_pkt_resp         (pkt_resp),
      .m_pkt_halves       (pkt_halves),
      .m_pkt_end          (pkt_end),
      .m_pkt_ctrl         (pkt_ctrl),
      .m_pkt_last         (pkt_last),
      .idle               (split_idle)
  );

  // Table signals
  wire                       alloc_valid;
  wire                       alloc_send;
  wire [        ENTRY_W-1:0] alloc_entry;
  wire [                3:0] alloc_gen;
  wire                       direct_sent;
  wire                       direct_reject;
  wire                       item_valid;
  wire                       item_ready;
  wire [        ENTRY_W-1:0] item_entry;
  wire [       LINE_LSB-1:0] item_offset;
  wire [                2:0] item_size;
  wire [                7:0] item_len;
  wire                       item_discard;
  wire                       wdone_valid;
  wire [        ENTRY_W-1:0] wdone_entry;
  wire                       wdone_discard;
  wire [    TNI_ENTRIES-1:0] pend_vec;
  wire [    TNI_ENTRIES-1:0] granted_vec;
  wire                       issue_valid;
  wire [        ENTRY_W-1:0] issue_entry;
  wire                       sent_valid;
  wire                       sent_first;
  wire [        ENTRY_W-1:0] sent_entry;
  wire                       reject_valid;
  wire [        ENTRY_W-1:0] reject_entry;
  wire [        ENTRY_W-1:0] lookup_entry;
  wire [                3:0] lookup_gen;
  wire                       lookup_sent;
  wire [                1:0] lookup_halves;
  wire                       act_valid;
  wire [                1:0] act_kind;
  wire [        ENTRY_W-1:0] act_entry;
  wire [                1:0] act_resp;
  wire                       act_resp_we;
  wire [         CTRL_W-1:0] act_ctrl;
  wire                       stale_valid;
  wire [`YNK_EVT_DATA_W-1:0] stale_data;
  wire                       trunc_valid;
  wire                       pick_valid;
  wire                       pick_ready;
  wire [        ENTRY_W-1:0] pick_entry;
  wire [   AXI_ID_WIDTH-1:0] pick_id;
  wire [       LINE_LSB-1:0] pick_offset;
  wire [                2:0] pick_size;
  wire [                7:0] pick_len;
  wire [                1:0] pick_resp;
  wire                       pick_nodata;
  wire                       pick_last;
  wire                       r_retire_valid;
  wire [        ENTRY_W-1:0] r_retire_entry;
  wire                       timeout_valid;
  wire [`YNK_EVT_DATA_W-1:0] timeout_data;

  ynk_tni_axi_table #(
      .ADDR_WIDTH  (ADDR_WIDTH),
      .AXI_ID_WIDTH(AXI_ID_WIDTH),
      .TNI_ENTRIES (TNI_ENTRIES),
      .MESH_X      (MESH_X),
      .MESH_Y      (MESH_Y),
      .ENTRY_W     (ENTRY_W),
      .CTRL_W      (CTRL_W),
      .NUM_CTRL    (NUM_CTRL),
      .HALF_W      (HALF_W)
  ) u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .coord_x       (coord_x),
      .coord_y       (coord_y),
      .cfg_timeout   (cfg_timeouts[15:0]),
      .s_pkt_valid   (pkt_valid),
      .s_pkt_ready   (pkt_ready),
      .s_pkt_write   (pkt_write),
      .s_pkt_id      (pkt_id),
      .s_pkt_addr    (pkt_addr),
      .s_pkt_len     (pkt_len),
      .s_pkt_size    (pkt_size),
      .s_pkt_device  (!pkt_cache[1]),
      .s_pkt_resp    (pkt_resp),
      .s_pkt_halves  (pkt_halves),
      .s_pkt_ctrl    (pkt_ctrl),
      .s_pkt_last    (pkt_last),
      .alloc_valid   (alloc_valid),
      .alloc_send    (alloc_send),
      .alloc_entry   (alloc_entry),
      .alloc_gen     (alloc_gen),
      .direct_sent   (direct_sent),
      .direct_reject (direct_reject),
      .m_item_valid  (item_valid),
      .m_item_ready  (item_ready),
      .m_item_entry  (item_entry),
      .m_item_offset (item_offset),
      .m_item_size   (item_size),
      .m_item_len    (item_len),
      .m_item_discard(item_discard),
      .wdone_valid   (wdone_valid),
      .wdone_entry   (wdone_entry),
      .wdone_discard (wdone_discard),
      .pend_vec      (pend_vec),
      .granted_vec   (granted_vec),
      .issue_valid   (issue_valid),
      .issue_entry   (issue_entry),
      .sent_valid    (sent_valid),
      .sent_first    (sent_first),
      .sent_entry    (sent_entry),
      .reject_valid  (reject_valid),
      .reject_entry  (reject_entry),
      .lookup_entry  (lookup_entry),
      .lookup_gen    (lookup_gen),
      .lookup_sent   (lookup_sent),
      .lookup_halves (lookup_halves),
      .act_valid     (act_valid),
      .act_kind      (act_kind),
      .act_entry     (act_entry),
      .act_resp      (act_resp),
      .act_resp_we   (act_resp_we),
      .act_ctrl      (act_ctrl),
      .rsp_busy      (act_valid || stale_valid || trunc_valid),
      .m_pick_valid  (pick_valid),
      .m_pick_ready  (pick_ready),
      .m_pick_entry  (pick_entry),
      .m_pick_id     (pick_id),
      .m_pick_offset (pick_offset),
      .m_pick_size   (pick_size),
      .m_pick_len    (pick_len),
      .m_pick_resp   (pick_resp),
      .m_pick_nodata (pick_nodata),
      .m_pick_last   (pick_last),
      .r_retire_valid(r_retire_valid),
      .r_retire_entry(r_retire_entry),
      .m_b_valid     (b_valid_core),
      .m_b_ready     (s_axi_bready),
      .m_b_id        (s_axi_bid),
      .m_b_resp      (s_axi_bresp),
      .timeout_valid (timeout_valid),
      .timeout_data  (timeout_data)
  );

  // Entry RAM, one bank per half line with its byte enables
  wire               rsp_wr_en;
  wire [ENTRY_W-1:0] rsp_wr_entry;
  wire               rsp_wr_high;
  wire [ HALF_W-1:0] rsp_wr_data;
  wire               wdata_wr_en;
  wire [ENTRY_W-1:0] wdata_wr_entry;
  wire [ BANK_W-1:0] wdata_wr_low;
  wire [ BANK_W-1:0] wdata_wr_high;
  wire               inject_rd_req;
  wire               r_rd_req;
  wire [ENTRY_W-1:0] r_rd_entry;
  wire [ BANK_W-1:0] bank_low;
  wire [ BANK_W-1:0] bank_high;
  reg                read_turn_reg;

  // Alternate the read port when both sides ask
  wire               inject_rd_grant = inject_rd_req && (!r_rd_req || read_turn_reg);
  wire               r_rd_grant = r_rd_req && !inject_rd_grant;
  wire [ENTRY_W-1:0] rd_entry = inject_rd_grant ? issue_entry : r_rd_entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_turn_reg <= 1'b0;
    end else if (inject_rd_req && r_rd_req) begin
      read_turn_reg <= !read_turn_reg;
    end
  end

  wire low_rsp = rsp_wr_en && !rsp_wr_high;
  wire high_rsp = rsp_wr_en && rsp_wr_high;
  wire [BANK_W-1:0] rsp_word = {{(BANK_W - HALF_W) {1'b0}}, rsp_wr_data};

  ynk_ram_1r1w #(
      .WIDTH (BANK_W),
      .DEPTH (TNI_ENTRIES),
      .ADDR_W(ENTRY_W)
  ) u_bank_low (
      .clk    (clk),
      .wr_en  (low_rsp || wdata_wr_en),
      .wr_addr(low_rsp ? rsp_wr_entry : wdata_wr_entry),
      .wr_data(low_rsp ? rsp_word : wdata_wr_low),
      .rd_en  (inject_rd_grant || r_rd_grant),
      .rd_addr(rd_entry),
      .rd_data(bank_low)
  );

  ynk_ram_1r1w #(
      .WIDTH (BANK_W),
      .DEPTH (TNI_ENTRIES),
      .ADDR_W(ENTRY_W)
  ) u_bank_high (
      .clk    (clk),
      .wr_en  (high_rsp || wdata_wr_en),
      .wr_addr(high_rsp ? rsp_wr_entry : wdata_wr_entry),
      .wr_data(high_rsp ? rsp_word : wdata_wr_high),
      .rd_en  (inject_rd_grant || r_rd_grant),
      .rd_addr(rd_entry),
      .rd_data(bank_high)
  );

  // Write data
  wire wdata_idle;

  ynk_tni_axi_wdata #(
      .DATA_WIDTH(DATA_WIDTH),
      .ENTRY_W   (ENTRY_W),
      .HALF_W    (HALF_W),
      .BANK_W    (BANK_W)
  ) u_wdata (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (ports_open),
      .s_item_valid  (item_valid),
      .s_item_ready  (item_ready),
      .s_item_entry  (item_entry),
      .s_item_offset (item_offset),
      .s_item_size   (item_size),
      .s_item_len    (item_len),
      .s_item_discard(item_discard),
      .s_w_valid     (s_axi_wvalid),
      .s_w_ready     (w_ready_core),
      .s_w_data      (s_axi_wdata),
      .s_w_strb      (s_axi_wstrb),
      .wport_busy    (rsp_wr_en),
      .ram_wr_en     (wdata_wr_en),
      .ram_wr_entry  (wdata_wr_entry),
      .ram_wr_low    (wdata_wr_low),
      .ram_wr_high   (wdata_wr_high),
      .done_valid    (wdone_valid),
      .done_entry    (wdone_entry),
      .done_discard  (wdone_discard),
      .idle          (wdata_idle)
  );

  // Injection
  wire inject_idle;

  ynk_tni_axi_inject #(
      .FLIT_WIDTH (FLIT_WIDTH),
      .ADDR_WIDTH (ADDR_WIDTH),
      .TNI_ENTRIES(TNI_ENTRIES),
      .MESH_X     (MESH_X),
      .MESH_Y     (MESH_Y),
      .ENTRY_W    (ENTRY_W),
      .CTRL_W     (CTRL_W),
      .HALF_W     (HALF_W),
      .BANK_W     (BANK_W),
      .RF_W       (RF_W),
      .NUM_CTRL   (NUM_CTRL)
  ) u_inject (
      .clk          (clk),
      .rst_n        (rst_n),
      .coord_x      (coord_x),
      .coord_y      (coord_y),
      .cfg_mem_route(cfg_route[`YNK_RX_MEM]),
      .cfg_part     (cfg_part),
      .cfg_win_base (cfg_win_base),
      .cfg_win_limit(cfg_win_limit),
      .cfg_ctrl_en  (cfg_ctrl_en),
      .cfg_token    (cfg_token),
      .cfg_epoch    (cfg_epoch),
      .cfg_stop_mreq(cfg_stop_mreq),
      .net_tick     (net_tick),
      .alloc_valid  (alloc_valid),
      .alloc_send   (alloc_send),
      .alloc_entry  (alloc_entry),
      .alloc_gen    (alloc_gen),
      .alloc_write  (pkt_write),
      .alloc_addr   (pkt_addr),
      .alloc_len    (pkt_len),
      .alloc_size   (pkt_size),
      .alloc_type   (pkt_type),
      .alloc_lock   (pkt_lock),
      .alloc_cache  (pkt_cache),
      .alloc_prot   (pkt_prot),
      .alloc_qos    (pkt_qos),
      .alloc_region (pkt_region),
      .alloc_halves (pkt_halves),
      .alloc_end    (pkt_end),
      .alloc_ctrl   (pkt_ctrl),
      .direct_sent  (direct_sent),
      .direct_reject(direct_reject),
      .pend_vec     (pend_vec),
      .granted_vec  (granted_vec),
      .issue_valid  (issue_valid),
      .issue_entry  (issue_entry),
      .rd_req       (inject_rd_req),
      .rd_grant     (inject_rd_grant),
      .bank_low     (bank_low),
      .bank_high    (bank_high),
      .sent_valid   (sent_valid),
      .sent_first   (sent_first),
      .sent_entry   (sent_entry),
      .reject_valid (reject_valid),
      .reject_entry (reject_entry),
      .m_mreq_valid (m_mreq_valid),
      .m_mreq_ready (m_mreq_ready),
      .m_mreq_flit  (m_mreq_flit),
      .idle         (inject_idle)
  );

  // Responses
  wire rsp_idle;

  ynk_tni_axi_rsp #(
      .FLIT_WIDTH (FLIT_WIDTH),
      .TNI_ENTRIES(TNI_ENTRIES),
      .MESH_X     (MESH_X),
      .MESH_Y     (MESH_Y),
      .ENTRY_W    (ENTRY_W),
      .CTRL_W     (CTRL_W),
      .HALF_W     (HALF_W),
      .RF_W       (RF_W)
  ) u_rsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (ports_open),
      .coord_x      (coord_x),
      .coord_y      (coord_y),
      .cfg_epoch    (cfg_epoch),
      .s_mrsp_valid (s_mrsp_valid),
      .s_mrsp_ready (mrsp_ready_core),
      .s_mrsp_flit  (s_mrsp_flit),
      .s_mrsp_cut   (s_mrsp_cut),
      .lookup_entry (lookup_entry),
      .lookup_gen   (lookup_gen),
      .lookup_sent  (lookup_sent),
      .lookup_halves(lookup_halves),
      .act_valid    (act_valid),
      .act_kind     (act_kind),
      .act_entry    (act_entry),
      .act_resp     (act_resp),
      .act_resp_we  (act_resp_we),
      .act_ctrl     (act_ctrl),
      .ram_wr_en    (rsp_wr_en),
      .ram_wr_entry (rsp_wr_entry),
      .ram_wr_high  (rsp_wr_high),
      .ram_wr_data  (rsp_wr_data),
      .stale_valid  (stale_valid),
      .stale_data   (stale_data),
      .trunc_valid  (trunc_valid),
      .idle         (rsp_idle)
  );

  // Read data return

  ynk_tni_axi_rchan #(
      .DATA_WIDTH  (DATA_WIDTH),
      .AXI_ID_WIDTH(AXI_ID_WIDTH),
      .ENTRY_W     (ENTRY_W),
      .HALF_W      (HALF_W)
  ) u_rchan (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_pick_valid (pick_valid),
      .s_pick_ready (pick_ready),
      .s_pick_entry (pick_entry),
      .s_pick_id    (pick_id),
      .s_pick_offset(pick_offset),
      .s_pick_size  (pick_size),
      .s_pick_len   (pick_len),
      .s_pick_resp  (pick_resp),
      .s_pick_nodata(pick_nodata),
      .s_pick_last  (pick_last),
      .rd_req       (r_rd_req),
      .rd_grant     (r_rd_grant),
      .rd_entry     (r_rd_entry),
      .bank_low     (bank_low[HALF_W-1:0]),
      .bank_high    (bank_high[HALF_W-1:0]),
      .retire_valid (r_retire_valid),
      .retire_entry (r_retire_entry),
      .m_r_valid    (r_valid_core),
      .m_r_ready    (s_axi_rready),
      .m_r_id       (s_axi_rid),
      .m_r_data     (s_axi_rdata),
      .m_r_resp     (s_axi_rresp),
      .m_r_last     (r_last_core)
  );

  // Event register, a dropped response wins and the timeout scan waits for it
  reg                       evt_valid_reg;
  reg [`YNK_EVT_CODE_W-1:0] evt_code_reg;
  reg [`YNK_EVT_DATA_W-1:0] evt_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_valid_reg <= 1'b0;
    end else begin
      evt_valid_reg <= stale_valid || trunc_valid || timeout_valid;
    end
  end

  always @(posedge clk) begin
    if (stale_valid) begin
      evt_code_reg <= `YNK_EVT_STALE_RSP;
      evt_data_reg <= stale_data;
    end else if (trunc_valid) begin
      evt_code_reg <= `YNK_EVT_TRUNCATED;
      evt_data_reg <= stale_data;
    end else if (timeout_valid) begin
      evt_code_reg <= `YNK_EVT_TNI_TIMEOUT;
      evt_data_reg <= timeout_data;
    end
  end

  assign evt_valid = evt_valid_reg;
  assign evt_code  = evt_code_reg;
  assign evt_data  = evt_data_reg;

  // Drain status
  assign idle_mreq = inject_idle && (cfg_stop_mreq || (intake_idle && split_idle && wdata_idle));
  assign idle_mrsp = rsp_idle;

endmodule
