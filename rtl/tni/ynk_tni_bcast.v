// Snoop broadcast and acknowledgement unit
`include "ynk_defs.vh"

module ynk_tni_bcast #(
    parameter MESH_X = `YNK_MESH_X,
    parameter MESH_Y = `YNK_MESH_Y
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [   `YNK_COORD_W-1:0] coord_x,
    input  wire [   `YNK_COORD_W-1:0] coord_y,
    input  wire [  MESH_X*MESH_Y-1:0] cfg_member,
    input  wire [                3:0] cfg_epoch,
    input  wire [               15:0] cfg_snoop_timeout,
    // Tag for the next snoop
    output wire                       m_tag_valid,
    output wire [    `YNK_STAG_W-1:0] m_tag,
    output wire                       m_tag_none,
    input  wire                       s_tag_take,
    input  wire [     `YNK_TID_W-1:0] s_tag_tid,
    // Snoop acks
    input  wire                       s_ack_valid,
    input  wire [     `YNK_TID_W-1:0] s_ack_tag,
    input  wire [    `YNK_TILE_W-1:0] s_ack_src,
    // Completions
    output wire                       m_cpl_valid,
    input  wire                       m_cpl_ready,
    output wire [     `YNK_TID_W-1:0] m_cpl_tid,
    output wire                       m_cpl_timeout,
    output wire                       busy,
    output wire                       evt_valid,
    output wire [`YNK_EVT_DATA_W-1:0] evt_data
);

  localparam SLOTS = `YNK_SNOOP_SLOTS;
  localparam SLOT_W = $clog2(SLOTS);
  localparam GEN_W = `YNK_STAG_W - SLOT_W - 4;
  localparam NUM_TILES = MESH_X * MESH_Y;
  localparam X_W = $clog2(MESH_X);
  localparam Y_W = $clog2(MESH_Y);
  localparam TILE_IDX_W = X_W + Y_W;
  localparam COUNT_W = TILE_IDX_W + 1;
  localparam GROUP = (NUM_TILES < 8) ? NUM_TILES : 8;
  localparam GROUPS = NUM_TILES / GROUP;
  localparam GROUP_CNT_W = $clog2(GROUP + 1);
  localparam TIMER_W = 20;

  // Count other members in two registered steps
  reg     [             NUM_TILES-1:0] others;
  reg     [    GROUPS*GROUP_CNT_W-1:0] group_count_reg;
  reg     [    GROUPS*GROUP_CNT_W-1:0] group_count;
  reg     [               COUNT_W-1:0] expect_reg;
  reg     [               COUNT_W-1:0] expect_sum;
  wire    [            TILE_IDX_W-1:0] own_tile;
  wire    [`YNK_TILE_W+TILE_IDX_W-1:0] own_tile_wide;

  integer                              g;
  integer                              b;

  assign own_tile = {coord_y[Y_W-1:0], coord_x[X_W-1:0]};
  assign own_tile_wide = {{`YNK_TILE_W{1'b0}}, own_tile};

  always @(*) begin
    others = cfg_member;
    others[own_tile] = 1'b0;
    group_count = {(GROUPS * GROUP_CNT_W) {1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (b = 0; b < GROUP; b = b + 1) begin
        group_count[g*GROUP_CNT_W+:GROUP_CNT_W] = group_count[g*GROUP_CNT_W+:GROUP_CNT_W] +
            {{(GROUP_CNT_W - 1) {1'b0}}, others[g*GROUP+b]};
      end
    end
  end

  // Add the group counts as a balanced tree
  reg     [COUNT_W-1:0] partial[0:GROUPS-1];
  integer               step;
  integer               node;

  always @(*) begin
    for (node = 0; node < GROUPS; node = node + 1) begin
      partial[node] = {
        {(COUNT_W - GROUP_CNT_W) {1'b0}}, group_count_reg[node*GROUP_CNT_W+:GROUP_CNT_W]
      };
    end
    for (step = 1; step < GROUPS; step = step * 2) begin
      for (node = 0; node + step < GROUPS; node = node + 2 * step) begin
        partial[node] = partial[node] + partial[node+step];
      end
    end
    expect_sum = partial[0];
  end

  // Keep counting through an NI reset, because the member mask survives it and a
  // snoop taken in the first cycle after the reset must see the full count
  always @(posedge clk) begin
    group_count_reg <= group_count;
    expect_reg      <= expect_sum;
  end

  // Slot state
  reg     [     SLOTS-1:0] live_reg;
  reg     [     SLOTS-1:0] done_reg;
  reg     [     SLOTS-1:0] timeout_reg;
  reg     [     GEN_W-1:0] gen_reg     [0:SLOTS-1];
  reg     [   COUNT_W-1:0] remain_reg  [0:SLOTS-1];
  reg     [`YNK_TID_W-1:0] tid_reg     [0:SLOTS-1];
  reg     [   TIMER_W-1:0] timer_reg   [0:SLOTS-1];

  // Find the free and the completing slot
  reg     [    SLOT_W-1:0] free_slot;
  reg     [    SLOT_W-1:0] cpl_slot;
  integer                  s;
  integer                  done_slot;

  always @(*) begin
    free_slot = {SLOT_W{1'b0}};
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (!live_reg[s]) begin
        free_slot = s[SLOT_W-1:0];
      end
    end
  end

  always @(*) begin
    cpl_slot = {SLOT_W{1'b0}};
    for (done_slot = SLOTS - 1; done_slot >= 0; done_slot = done_slot - 1) begin
      if (done_reg[done_slot]) begin
        cpl_slot = done_slot[SLOT_W-1:0];
      end
    end
  end

  assign m_tag_valid = !(&live_reg);
  assign m_tag = {cfg_epoch, gen_reg[free_slot], free_slot};
  assign m_tag_none = expect_reg == {COUNT_W{1'b0}};

  assign m_cpl_valid = |done_reg;
  assign m_cpl_tid = tid_reg[cpl_slot];
  assign m_cpl_timeout = timeout_reg[cpl_slot];

  // Match an ack against its slot
  wire [     SLOT_W-1:0] ack_slot;
  wire [      GEN_W-1:0] ack_gen;
  wire [            3:0] ack_epoch;
  wire                   ack_match;
  wire                   cpl_take;
  wire [    TIMER_W-1:0] timer_limit;

  // Register acks so that the match starts from flops
  reg                    ack_valid_reg;
  reg  [ `YNK_TID_W-1:0] ack_tag_reg;
  reg  [`YNK_TILE_W-1:0] ack_src_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_valid_reg <= 1'b0;
    end else begin
      ack_valid_reg <= s_ack_valid;
    end
  end

  always @(posedge clk) begin
    if (s_ack_valid) begin
      ack_tag_reg <= s_ack_tag;
      ack_src_reg <= s_ack_src;
    end
  end

  assign ack_slot = ack_tag_reg[`YNK_STAG_SLOT];
  assign ack_gen = ack_tag_reg[`YNK_STAG_GEN];
  assign ack_epoch = ack_tag_reg[`YNK_STAG_EPOCH];
  assign ack_match = (ack_tag_reg[`YNK_TID_W-1:`YNK_STAG_W] == {(`YNK_TID_W - `YNK_STAG_W) {1'b0}}) &&
      live_reg[ack_slot] && !done_reg[ack_slot] && (ack_gen == gen_reg[ack_slot]) &&
      (ack_epoch == cfg_epoch);
  assign cpl_take = m_cpl_valid && m_cpl_ready;
  assign timer_limit = {cfg_snoop_timeout, 4'd0};

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [SLOT_W-1:0] SLOT_ID = slot;

      wire alloc = s_tag_take && (free_slot == SLOT_ID);
      wire ack = ack_valid_reg && ack_match && (ack_slot == SLOT_ID);
      wire retire = cpl_take && (cpl_slot == SLOT_ID);
      wire pending = live_reg[slot] && !done_reg[slot];

      always @(posedge clk) begin
        if (!rst_n) begin
          live_reg[slot]    <= 1'b0;
          done_reg[slot]    <= 1'b0;
          timeout_reg[slot] <= 1'b0;
          gen_reg[slot]     <= {GEN_W{1'b0}};
          remain_reg[slot]  <= {COUNT_W{1'b0}};
          timer_reg[slot]   <= {TIMER_W{1'b0}};
        end else if (alloc) begin
          live_reg[slot]    <= 1'b1;
          done_reg[slot]    <= 1'b0;
          timeout_reg[slot] <= 1'b0;
          remain_reg[slot]  <= expect_reg;
          timer_reg[slot]   <= {TIMER_W{1'b0}};
        end else if (retire) begin
          live_reg[slot] <= 1'b0;
          done_reg[slot] <= 1'b0;
          gen_reg[slot]  <= gen_reg[slot] + 1'b1;
        end else if (pending) begin
          if (remain_reg[slot] == {COUNT_W{1'b0}}) begin
            done_reg[slot] <= 1'b1;
          end else begin
            if (ack) begin
              remain_reg[slot] <= remain_reg[slot] - 1'b1;
            end
            if ((timer_reg[slot] >= timer_limit) && !(ack && (remain_reg[slot] == 1))) begin
              done_reg[slot]    <= 1'b1;
              timeout_reg[slot] <= 1'b1;
            end
          end
          timer_reg[slot] <= timer_reg[slot] + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (alloc) begin
          tid_reg[slot] <= s_tag_tid;
        end
      end
    end
  endgenerate

  assign busy = |live_reg;

  // Log acks that match no live snoop
  assign evt_valid = ack_valid_reg && !ack_match;
  wire unused_tile_bits = ^{own_tile_wide[`YNK_TILE_W+TILE_IDX_W-1:`YNK_TILE_W], coord_x, coord_y};

  assign evt_data = {
    3'd0,
    ack_tag_reg[`YNK_STAG_SLOT],
    own_tile_wide[`YNK_TILE_W-1:0],
    ack_src_reg,
    `YNK_PORT_L,
    `YNK_CLS_C_RSP
  };

endmodule
