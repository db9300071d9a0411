// Transaction table of the AXI side
`include "ynk_defs.vh"

module ynk_tni_axi_table #(
    parameter ADDR_WIDTH   = `YNK_ADDR_WIDTH,
    parameter AXI_ID_WIDTH = `YNK_AXI_ID_WIDTH,
    parameter TNI_ENTRIES  = `YNK_TNI_ENTRIES,
    parameter MESH_X       = `YNK_MESH_X,
    parameter MESH_Y       = `YNK_MESH_Y,
    parameter ENTRY_W      = 6,
    parameter CTRL_W       = `YNK_COORD_W,
    parameter NUM_CTRL     = MESH_Y,
    parameter HALF_W       = 256,
    parameter LINE_LSB     = $clog2(HALF_W / 4)
) (
    input wire clk,
    input wire rst_n,

    input wire [`YNK_COORD_W-1:0] coord_x,
    input wire [`YNK_COORD_W-1:0] coord_y,
    input wire [            15:0] cfg_timeout,

    // Packet from the splitter
    input  wire                    s_pkt_valid,
    output wire                    s_pkt_ready,
    input  wire                    s_pkt_write,
    input  wire [AXI_ID_WIDTH-1:0] s_pkt_id,
    input  wire [  ADDR_WIDTH-1:0] s_pkt_addr,
    input  wire [             7:0] s_pkt_len,
    input  wire [             2:0] s_pkt_size,
    input  wire                    s_pkt_device,
    input  wire [             1:0] s_pkt_resp,
    input  wire [             1:0] s_pkt_halves,
    input  wire [      CTRL_W-1:0] s_pkt_ctrl,
    input  wire                    s_pkt_last,

    // Allocation, sent at once when the injector is free
    output wire               alloc_valid,
    output wire               alloc_send,
    output wire [ENTRY_W-1:0] alloc_entry,
    output wire [        3:0] alloc_gen,
    input  wire               direct_sent,
    input  wire               direct_reject,

    // Write data routing
    output wire                m_item_valid,
    input  wire                m_item_ready,
    output wire [ ENTRY_W-1:0] m_item_entry,
    output wire [LINE_LSB-1:0] m_item_offset,
    output wire [         2:0] m_item_size,
    output wire [         7:0] m_item_len,
    output wire                m_item_discard,
    input  wire                wdone_valid,
    input  wire [ ENTRY_W-1:0] wdone_entry,
    input  wire                wdone_discard,

    // Injection
    output wire [TNI_ENTRIES-1:0] pend_vec,
    output wire [TNI_ENTRIES-1:0] granted_vec,
    input  wire                   issue_valid,
    input  wire [    ENTRY_W-1:0] issue_entry,
    input  wire                   sent_valid,
    input  wire                   sent_first,
    input  wire [    ENTRY_W-1:0] sent_entry,
    input  wire                   reject_valid,
    input  wire [    ENTRY_W-1:0] reject_entry,

    // Responses
    input  wire [ENTRY_W-1:0] lookup_entry,
    input  wire [        3:0] lookup_gen,
    output wire               lookup_sent,
    output wire [        1:0] lookup_halves,
    input  wire               act_valid,
    input  wire [        1:0] act_kind,
    input  wire [ENTRY_W-1:0] act_entry,
    input  wire [        1:0] act_resp,
    input  wire               act_resp_we,
    input  wire [ CTRL_W-1:0] act_ctrl,
    input  wire               rsp_busy,

    // Read return order
    output wire                    m_pick_valid,
    input  wire                    m_pick_ready,
    output wire [     ENTRY_W-1:0] m_pick_entry,
    output wire [AXI_ID_WIDTH-1:0] m_pick_id,
    output wire [    LINE_LSB-1:0] m_pick_offset,
    output wire [             2:0] m_pick_size,
    output wire [             7:0] m_pick_len,
    output wire [             1:0] m_pick_resp,
    output wire                    m_pick_nodata,
    output wire                    m_pick_last,
    input  wire                    r_retire_valid,
    input  wire [     ENTRY_W-1:0] r_retire_entry,

    // AXI write response
    output wire                    m_b_valid,
    input  wire                    m_b_ready,
    output wire [AXI_ID_WIDTH-1:0] m_b_id,
    output wire [             1:0] m_b_resp,

    // Entry timeout
    output wire                       timeout_valid,
    output wire [`YNK_EVT_DATA_W-1:0] timeout_data
);

  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_WDATA = 3'd1;
  localparam [2:0] ST_PEND = 3'd2;
  localparam [2:0] ST_INJ = 3'd3;
  localparam [2:0] ST_SENT = 3'd4;
  localparam [2:0] ST_HELD = 3'd5;
  localparam [2:0] ST_RECV = 3'd6;
  localparam [2:0] ST_DONE = 3'd7;
  localparam [1:0] ACT_RECV = 2'd0;
  localparam [1:0] ACT_DONE = 2'd1;
  localparam [1:0] ACT_RETRY = 2'd2;
  localparam [1:0] ACT_GRANT = 2'd3;
  localparam LINE_W = ADDR_WIDTH - LINE_LSB;
  localparam STAMP_W = 16;
  localparam TICK_W = 4;
  localparam integer LAST_ENTRY_INT = TNI_ENTRIES - 1;
  localparam [ENTRY_W-1:0] LAST_ENTRY = LAST_ENTRY_INT[ENTRY_W-1:0];

  // Entry state
  reg [             2:0] state_reg    [0:TNI_ENTRIES-1];
  reg [             3:0] gen_reg      [0:TNI_ENTRIES-1];
  reg                    wait_prev_reg[0:TNI_ENTRIES-1];
  reg                    tail_reg     [0:TNI_ENTRIES-1];
  reg                    has_next_reg [0:TNI_ENTRIES-1];
  reg                    returning_reg[0:TNI_ENTRIES-1];
  reg                    closing_reg  [0:TNI_ENTRIES-1];
  reg                    granted_reg  [0:TNI_ENTRIES-1];
  reg [     ENTRY_W-1:0] next_reg     [0:TNI_ENTRIES-1];
  reg [AXI_ID_WIDTH-1:0] id_reg       [0:TNI_ENTRIES-1];
  reg                    write_reg    [0:TNI_ENTRIES-1];
  reg                    last_reg     [0:TNI_ENTRIES-1];
  reg [             1:0] resp_reg     [0:TNI_ENTRIES-1];
  reg [             1:0] carry_reg    [0:TNI_ENTRIES-1];
  reg                    nodata_reg   [0:TNI_ENTRIES-1];
  reg [      LINE_W-1:0] line_reg     [0:TNI_ENTRIES-1];
  reg [      CTRL_W-1:0] ctrl_reg     [0:TNI_ENTRIES-1];
  reg [     STAMP_W-1:0] stamp_reg    [0:TNI_ENTRIES-1];
  reg [             7:0] len_reg      [0:TNI_ENTRIES-1];
  reg [    LINE_LSB-1:0] offset_reg   [0:TNI_ENTRIES-1];
  reg [             2:0] size_reg     [0:TNI_ENTRIES-1];
  reg [             1:0] halves_reg   [0:TNI_ENTRIES-1];
  reg [     ENTRY_W-1:0] held_next_reg[0:TNI_ENTRIES-1];
  reg [     ENTRY_W-1:0] held_prev_reg[0:TNI_ENTRIES-1];

  // Held lists, one per controller
  reg [     ENTRY_W-1:0] held_head_reg[   0:NUM_CTRL-1];
  reg [     ENTRY_W-1:0] held_tail_reg[   0:NUM_CTRL-1];
  reg [    NUM_CTRL-1:0] held_any_reg;

  function [1:0] worst;
    input [1:0] first;
    input [1:0] second;
    begin
      worst = (first > second) ? first : second;
    end
  endfunction

  // Per-entry match vectors
  wire [LINE_W-1:0] pkt_line = s_pkt_addr[ADDR_WIDTH-1:LINE_LSB];
  wire pkt_error = s_pkt_resp != `YNK_RESP_OKAY;
  reg [TNI_ENTRIES-1:0] free_vec;
  reg [TNI_ENTRIES-1:0] line_hit_vec;
  reg [TNI_ENTRIES-1:0] device_hit_vec;
  reg [TNI_ENTRIES-1:0] tail_hit_vec;
  reg [TNI_ENTRIES-1:0] pend_bits;
  reg [TNI_ENTRIES-1:0] granted_bits;
  reg [TNI_ENTRIES-1:0] read_ready_vec;
  reg [TNI_ENTRIES-1:0] write_ready_vec;
  reg [TNI_ENTRIES-1:0] retire_vec;
  reg [TNI_ENTRIES-1:0] live_vec;
  wire [TNI_ENTRIES-1:0] free_onehot;
  wire [ENTRY_W-1:0] free_index;
  wire [ENTRY_W-1:0] tail_index;
  wire b_room;
  wire w_retire_valid;
  wire [ENTRY_W-1:0] w_retire_entry;
  integer entry;
  integer detail_bit;
  integer clear;

  always @(*) begin
    for (entry = 0; entry < TNI_ENTRIES; entry = entry + 1) begin
      retire_vec[entry] = (r_retire_valid && (r_retire_entry == entry[ENTRY_W-1:0])) ||
          (w_retire_valid && (w_retire_entry == entry[ENTRY_W-1:0]));
      live_vec[entry] = state_reg[entry] != ST_FREE;
      free_vec[entry] = state_reg[entry] == ST_FREE;
      line_hit_vec[entry] = live_vec[entry] && (state_reg[entry] != ST_DONE) &&
          (line_reg[entry] == pkt_line);
      device_hit_vec[entry] = live_vec[entry] && (state_reg[entry] != ST_DONE) &&
          (id_reg[entry] == s_pkt_id) && (write_reg[entry] == s_pkt_write) &&
          (ctrl_reg[entry] == s_pkt_ctrl);
      tail_hit_vec[entry] = live_vec[entry] && tail_reg[entry] && (id_reg[entry] == s_pkt_id) &&
          (write_reg[entry] == s_pkt_write);
      pend_bits[entry] = state_reg[entry] == ST_PEND;
      granted_bits[entry] = granted_reg[entry];
      read_ready_vec[entry] = (state_reg[entry] == ST_DONE) && !write_reg[entry] &&
          !wait_prev_reg[entry] && !returning_reg[entry];
      write_ready_vec[entry] = (state_reg[entry] == ST_DONE) && write_reg[entry] &&
          !wait_prev_reg[entry] && !closing_reg[entry] &&
          (last_reg[entry] ? b_room : has_next_reg[entry]);
    end
  end

  // Lowest free entry, and the one tail of the packet's ID, if any
  assign free_onehot = free_vec & (~free_vec + 1'b1);
  ynk_onehot_index #(
      .WIDTH      (TNI_ENTRIES),
      .INDEX_WIDTH(ENTRY_W)
  ) u_free_index (
      .onehot(free_onehot),
      .index (free_index)
  );

  ynk_onehot_index #(
      .WIDTH      (TNI_ENTRIES),
      .INDEX_WIDTH(ENTRY_W)
  ) u_tail_index (
      .onehot(tail_hit_vec),
      .index (tail_index)
  );

  assign pend_vec = pend_bits;
  assign granted_vec = granted_bits;

  // Allocate when an entry is free and no ordering rule holds the packet
  wire ordered_wait = !pkt_error && ((|line_hit_vec) || (s_pkt_device && (|device_hit_vec)));
  wire item_ok = !s_pkt_write || m_item_ready;
  wire alloc_go = s_pkt_valid && (|free_vec) && !ordered_wait && item_ok;
  wire tail_any = |tail_hit_vec;

  // A tail that retires in this cycle no longer holds the new entry back
  wire tail_retiring = |(tail_hit_vec & retire_vec);

  assign s_pkt_ready = alloc_go;
  assign alloc_valid = alloc_go;
  assign alloc_send = alloc_go && !s_pkt_write && !pkt_error;
  assign alloc_entry = free_index;
  assign alloc_gen = gen_reg[free_index];

  assign m_item_valid = alloc_go && s_pkt_write;
  assign m_item_entry = free_index;
  assign m_item_offset = s_pkt_addr[LINE_LSB-1:0];
  assign m_item_size = s_pkt_size;
  assign m_item_len = s_pkt_len;
  assign m_item_discard = pkt_error;

  reg [2:0] alloc_state;
  reg [1:0] alloc_resp;

  always @(*) begin
    alloc_resp = s_pkt_resp;
    if (s_pkt_write) begin
      alloc_state = ST_WDATA;
    end else if (pkt_error) begin
      alloc_state = ST_DONE;
    end else if (direct_sent) begin
      alloc_state = ST_SENT;
    end else if (direct_reject) begin
      alloc_state = ST_DONE;
      alloc_resp  = `YNK_RESP_DECERR;
    end else begin
      alloc_state = ST_PEND;
    end
  end

  // Response lookup
  assign lookup_sent = (state_reg[lookup_entry] == ST_SENT) &&
      (gen_reg[lookup_entry] == lookup_gen);
  assign lookup_halves = halves_reg[lookup_entry];

  // Read return pick
  wire [TNI_ENTRIES-1:0] read_onehot;
  wire [    ENTRY_W-1:0] read_index;
  wire                   pick_take = m_pick_valid && m_pick_ready;

  ynk_rr_arb #(
      .NUM_REQ(TNI_ENTRIES)
  ) u_read_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (read_ready_vec),
      .advance(pick_take),
      .gnt    (read_onehot)
  );

  // Write completion, picked in one cycle and retired in the next
  wire [TNI_ENTRIES-1:0] write_onehot;
  wire [    ENTRY_W-1:0] write_index;
  wire                   write_pick = |write_ready_vec;
  reg                    close_valid_reg;
  reg  [    ENTRY_W-1:0] close_entry_reg;

  ynk_rr_arb #(
      .NUM_REQ(TNI_ENTRIES)
  ) u_write_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (write_ready_vec),
      .advance(write_pick),
      .gnt    (write_onehot)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      close_valid_reg <= 1'b0;
    end else begin
      close_valid_reg <= write_pick;
    end
  end

  always @(posedge clk) begin
    close_entry_reg <= write_index;
  end

  assign w_retire_valid = close_valid_reg;
  assign w_retire_entry = close_entry_reg;

  ynk_onehot_index #(
      .WIDTH      (TNI_ENTRIES),
      .INDEX_WIDTH(ENTRY_W)
  ) u_read_index (
      .onehot(read_onehot),
      .index (read_index)
  );

  ynk_onehot_index #(
      .WIDTH      (TNI_ENTRIES),
      .INDEX_WIDTH(ENTRY_W)
  ) u_write_index (
      .onehot(write_onehot),
      .index (write_index)
  );

  assign m_pick_valid = |read_ready_vec;
  assign m_pick_entry = read_index;
  assign m_pick_id = id_reg[read_index];
  assign m_pick_offset = offset_reg[read_index];
  assign m_pick_size = size_reg[read_index];
  assign m_pick_len = len_reg[read_index];
  assign m_pick_resp = resp_reg[read_index];
  assign m_pick_nodata = nodata_reg[read_index];
  assign m_pick_last = last_reg[read_index];

  // Write responses, two deep to cover the pick. Room counts any retiring
  // entry as a response, which keeps the last-packet lookup off the pick path.
  wire [1:0] b_count;
  wire b_push = close_valid_reg && last_reg[close_entry_reg];
  wire [1:0] write_total = worst(resp_reg[close_entry_reg], carry_reg[close_entry_reg]);
  wire [1:0] carry_merged = worst(carry_reg[next_reg[close_entry_reg]], write_total);
  wire b_queue_ready;

  assign b_room = b_queue_ready && (({1'b0, b_count} + {2'd0, close_valid_reg}) < 3'd2);

  ynk_fifo #(
      .WIDTH(AXI_ID_WIDTH + 2),
      .DEPTH(2)
  ) u_b_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(b_push),
      .s_ready(b_queue_ready),
      .s_data ({id_reg[close_entry_reg], write_total}),
      .m_valid(m_b_valid),
      .m_ready(m_b_ready),
      .m_data ({m_b_id, m_b_resp}),
      .count  (b_count)
  );

  // Timeout scan, one entry per cycle against a 16-cycle tick
  reg [TICK_W-1:0] prescale_reg;
  reg [STAMP_W-1:0] tick_reg;
  reg [ENTRY_W-1:0] scan_reg;
  reg expired_reg;
  reg [ENTRY_W-1:0] expired_entry_reg;

  wire [STAMP_W-1:0] age = tick_reg - stamp_reg[scan_reg];
  wire scan_waiting = (state_reg[scan_reg] == ST_SENT) || (state_reg[scan_reg] == ST_HELD);
  wire scan_expired = scan_waiting && (cfg_timeout != {STAMP_W{1'b0}}) && (age >= cfg_timeout);
  wire [2:0] expired_state = state_reg[expired_entry_reg];

  // Expiry yields to response updates, the scan returns to the entry later
  wire expire = expired_reg && !rsp_busy &&
      ((expired_state == ST_SENT) || (expired_state == ST_HELD));
  wire expire_held = expire && (expired_state == ST_HELD);

  always @(posedge clk) begin
    if (!rst_n) begin
      prescale_reg <= {TICK_W{1'b0}};
      tick_reg     <= {STAMP_W{1'b0}};
      scan_reg     <= {ENTRY_W{1'b0}};
      expired_reg  <= 1'b0;
    end else begin
      prescale_reg <= prescale_reg + 1'b1;
      if (prescale_reg == {TICK_W{1'b1}}) begin
        tick_reg <= tick_reg + 1'b1;
      end
      scan_reg    <= (scan_reg == LAST_ENTRY) ? {ENTRY_W{1'b0}} : scan_reg + 1'b1;
      expired_reg <= scan_expired;
    end
  end

  always @(posedge clk) begin
    expired_entry_reg <= scan_reg;
  end

  // Timeout event record
  wire [CTRL_W-1:0] timeout_ctrl = ctrl_reg[expired_entry_reg];
  wire [`YNK_TILE_W-1:0] own_tile = coord_y * MESH_X[`YNK_TILE_W-1:0] + {3'd0, coord_x};
  reg [`YNK_EVT_DATA_W-1:0] timeout_record;
  reg [5:0] timeout_detail;

  always @(*) begin
    timeout_record = {`YNK_EVT_DATA_W{1'b0}};
    timeout_record[`YNK_ED_CLS] = `YNK_CLS_M_REQ;
    timeout_record[`YNK_ED_PORT] = `YNK_PORT_L;
    timeout_record[`YNK_ED_SRC] = own_tile;
    timeout_record[`YNK_ED_DST] = {3'd0, timeout_ctrl};
    timeout_detail = 6'd0;
    for (detail_bit = 0; detail_bit < ENTRY_W; detail_bit = detail_bit + 1) begin
      timeout_detail[detail_bit] = expired_entry_reg[detail_bit];
    end
    timeout_record[`YNK_ED_DETAIL] = timeout_detail;
  end

  assign timeout_valid = expire;
  assign timeout_data  = timeout_record;

  // Held list operations, at most one per cycle
  wire held_append = act_valid && (act_kind == ACT_RETRY);
  wire held_pop = act_valid && (act_kind == ACT_GRANT) && held_any_reg[act_ctrl];
  wire [CTRL_W-1:0] append_ctrl = ctrl_reg[act_entry];
  wire [CTRL_W-1:0] remove_ctrl = ctrl_reg[expired_entry_reg];
  wire [ENTRY_W-1:0] pop_entry = held_head_reg[act_ctrl];
  wire [ENTRY_W-1:0] remove_next = held_next_reg[expired_entry_reg];
  wire [ENTRY_W-1:0] remove_prev = held_prev_reg[expired_entry_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      held_any_reg <= {NUM_CTRL{1'b0}};
    end else begin
      if (held_append) begin
        if (!held_any_reg[append_ctrl]) begin
          held_head_reg[append_ctrl] <= act_entry;
          held_any_reg[append_ctrl]  <= 1'b1;
        end else begin
          held_next_reg[held_tail_reg[append_ctrl]] <= act_entry;
          held_prev_reg[act_entry] <= held_tail_reg[append_ctrl];
        end
        held_tail_reg[append_ctrl] <= act_entry;
      end

      if (held_pop) begin
        if (held_head_reg[act_ctrl] == held_tail_reg[act_ctrl]) begin
          held_any_reg[act_ctrl] <= 1'b0;
        end else begin
          held_head_reg[act_ctrl] <= held_next_reg[pop_entry];
        end
      end

      if (expire_held) begin
        if ((held_head_reg[remove_ctrl] == expired_entry_reg) &&
            (held_tail_reg[remove_ctrl] == expired_entry_reg)) begin
          held_any_reg[remove_ctrl] <= 1'b0;
        end else if (held_head_reg[remove_ctrl] == expired_entry_reg) begin
          held_head_reg[remove_ctrl] <= remove_next;
        end else if (held_tail_reg[remove_ctrl] == expired_entry_reg) begin
          held_tail_reg[remove_ctrl] <= remove_prev;
        end else begin
          held_next_reg[remove_prev] <= remove_next;
          held_prev_reg[remove_next] <= remove_prev;
        end
      end
    end
  end

  // Entry control state
  always @(posedge clk) begin
    if (!rst_n) begin
      for (clear = 0; clear < TNI_ENTRIES; clear = clear + 1) begin
        state_reg[clear]     <= ST_FREE;
        gen_reg[clear]       <= 4'd0;
        wait_prev_reg[clear] <= 1'b0;
        tail_reg[clear]      <= 1'b0;
        has_next_reg[clear]  <= 1'b0;
        returning_reg[clear] <= 1'b0;
        closing_reg[clear]   <= 1'b0;
        granted_reg[clear]   <= 1'b0;
      end
    end else begin
      if (alloc_go) begin
        state_reg[free_index]     <= alloc_state;
        wait_prev_reg[free_index] <= tail_any && !tail_retiring;
        tail_reg[free_index]      <= 1'b1;
        has_next_reg[free_index]  <= 1'b0;
        returning_reg[free_index] <= 1'b0;
        closing_reg[free_index]   <= 1'b0;
        granted_reg[free_index]   <= 1'b0;
        if (tail_any) begin
          has_next_reg[tail_index] <= 1'b1;
          tail_reg[tail_index]    <= 1'b0;
        end
      end

      if (wdone_valid) begin
        state_reg[wdone_entry] <= wdone_discard ? ST_DONE : ST_PEND;
      end

      if (issue_valid) begin
        state_reg[issue_entry] <= ST_INJ;
      end
      if (sent_valid) begin
        state_reg[sent_entry] <= ST_SENT;
      end
      if (reject_valid) begin
        state_reg[reject_entry] <= ST_DONE;
      end

      if (act_valid) begin
        case (act_kind)
          ACT_RECV:  state_reg[act_entry] <= ST_RECV;
          ACT_DONE:  state_reg[act_entry] <= ST_DONE;
          ACT_RETRY: state_reg[act_entry] <= ST_HELD;
          default: begin
            if (held_pop) begin
              state_reg[pop_entry]   <= ST_PEND;
              granted_reg[pop_entry] <= 1'b1;
            end
          end
        endcase
      end

      if (expire) begin
        state_reg[expired_entry_reg] <= ST_DONE;
      end

      if (pick_take) begin
        returning_reg[read_index] <= 1'b1;
      end
      if (write_pick) begin
        closing_reg[write_index] <= 1'b1;
      end

      if (r_retire_valid) begin
        state_reg[r_retire_entry] <= ST_FREE;
        gen_reg[r_retire_entry]   <= gen_reg[r_retire_entry] + 1'b1;
        if (has_next_reg[r_retire_entry]) begin
          wait_prev_reg[next_reg[r_retire_entry]] <= 1'b0;
        end
      end
      if (w_retire_valid) begin
        state_reg[close_entry_reg] <= ST_FREE;
        gen_reg[close_entry_reg]   <= gen_reg[close_entry_reg] + 1'b1;
        if (has_next_reg[close_entry_reg]) begin
          wait_prev_reg[next_reg[close_entry_reg]] <= 1'b0;
        end
      end
    end
  end

  // Entry contents

  always @(posedge clk) begin
    if (alloc_go) begin
      id_reg[free_index]     <= s_pkt_id;
      write_reg[free_index]  <= s_pkt_write;
      last_reg[free_index]   <= s_pkt_last;
      line_reg[free_index]   <= pkt_line;
      ctrl_reg[free_index]   <= s_pkt_ctrl;
      len_reg[free_index]    <= s_pkt_len;
      offset_reg[free_index] <= s_pkt_addr[LINE_LSB-1:0];
      size_reg[free_index]   <= s_pkt_size;
      halves_reg[free_index] <= s_pkt_halves;
      resp_reg[free_index]   <= alloc_resp;
      carry_reg[free_index]  <= `YNK_RESP_OKAY;
      nodata_reg[free_index] <= pkt_error || (!s_pkt_write && direct_reject);
      stamp_reg[free_index]  <= tick_reg;
      if (tail_any) begin
        next_reg[tail_index] <= free_index;
      end
    end

    if (sent_valid && sent_first) begin
      stamp_reg[sent_entry] <= tick_reg;
    end

    if (reject_valid) begin
      resp_reg[reject_entry]   <= `YNK_RESP_DECERR;
      nodata_reg[reject_entry] <= 1'b1;
    end

    if (act_valid && act_resp_we && (act_kind != ACT_GRANT)) begin
      resp_reg[act_entry] <= act_resp;
    end

    if (expire) begin
      resp_reg[expired_entry_reg]   <= `YNK_RESP_SLVERR;
      nodata_reg[expired_entry_reg] <= 1'b1;
    end

    // Carry the worst response of a split write to its next packet
    if (w_retire_valid && !last_reg[close_entry_reg] && has_next_reg[close_entry_reg]) begin
      carry_reg[next_reg[close_entry_reg]] <= carry_merged;
    end
  end


endmodule
