// Target NI waiting list and grants
`include "ynk_defs.vh"

module ynk_xni_grant #(
    parameter MESH_X      = 8,
    parameter MESH_Y      = 8,
    parameter GRANT_SLOTS = 8
) (
    input wire clk,
    input wire rst_n,

    input wire [15:0] cfg_grant_timeout,

    // Refused request joins the waiting list
    input wire                   refuse_valid,
    input wire [`YNK_TILE_W-1:0] refuse_tile,
    input wire [            3:0] refuse_part,

    // Grant offer, taken by the allocator
    input  wire [15:0] eligible,
    output wire        offer_valid,
    output wire [ 3:0] offer_part,
    input  wire        offer_take,

    // Grant message to the packer
    output reg        msg_valid,
    input  wire       msg_ready,
    output reg  [9:0] msg_route,

    // Resend that uses a grant, its tile loaded with the header
    input  wire                   use_load,
    input  wire [`YNK_TILE_W-1:0] use_load_tile,
    input  wire [`YNK_TILE_W-1:0] use_tile,
    output wire                   use_hit,
    output wire [            3:0] use_part,
    input  wire                   use_take,

    // Unused grant reclaimed
    output reg                   reclaim_valid,
    output reg [            3:0] reclaim_part,
    output reg [`YNK_TILE_W-1:0] reclaim_tile,

    output wire [`YNK_TILE_W:0] slots_used,
    output wire [         15:0] waiting
);

  localparam TILES = MESH_X * MESH_Y;
  localparam NUM_PARTS = 16;
  localparam COUNT_WIDTH = 7;
  localparam SLOT_WIDTH = $clog2(GRANT_SLOTS);
  localparam [COUNT_WIDTH-1:0] COUNT_MAX = {COUNT_WIDTH{1'b1}};
  localparam X_BITS = $clog2(MESH_X);
  localparam LEVEL_WIDTH = 3;
  localparam [LEVEL_WIDTH-1:0] LEVEL_MAX = 3'd4;
  localparam TIMER_WIDTH = 16 + 4;
  localparam integer X_MASK_I = MESH_X - 1;
  localparam [`YNK_COORD_W-1:0] X_MASK = X_MASK_I[`YNK_COORD_W-1:0];

  // Waiting tiles. Reset state is kept in flat vectors rather than arrays, because synthesis
  // maps a reset array as a memory whose reset is one more write port, and that netlist
  // stays X through a one-cycle reset.
  reg [TILES*COUNT_WIDTH-1:0] wait_count_reg;
  reg [TILES*4-1:0] wait_part_reg;
  reg [NUM_PARTS-1:0] has_waiters_reg;
  reg [NUM_PARTS-1:0] has_waiters;
  integer i;
  reg [TILES-1:0] part_tiles[0:NUM_PARTS-1];
  integer part_index;
  always @(*) begin
    for (part_index = 0; part_index < NUM_PARTS; part_index = part_index + 1) begin
      for (i = 0; i < TILES; i = i + 1) begin
        part_tiles[part_index][i] =
            (wait_count_reg[i*COUNT_WIDTH+:COUNT_WIDTH] != {COUNT_WIDTH{1'b0}}) &&
            (wait_part_reg[i*4+:4] == part_index[3:0]);
      end
      has_waiters[part_index] = |part_tiles[part_index];
    end
  end

  // Grant slots
  reg [GRANT_SLOTS-1:0] slot_valid_reg;
  reg [`YNK_TILE_W-1:0] slot_tile_reg[0:GRANT_SLOTS-1];
  reg [3:0] slot_part_reg[0:GRANT_SLOTS-1];
  reg [TIMER_WIDTH-1:0] slot_timer_reg[0:GRANT_SLOTS-1];

  // Grants of one tile in order of age. Each slot points to the next older grant of its
  // tile, and only the oldest, marked first, is used by a resend or reclaimed.
  reg [GRANT_SLOTS-1:0] slot_first_reg;
  reg [GRANT_SLOTS-1:0] slot_newest_reg;
  reg [GRANT_SLOTS-1:0] slot_older_valid_reg;
  reg [SLOT_WIDTH-1:0] slot_older_reg[0:GRANT_SLOTS-1];

  // Every grant a tile lets expire doubles the life of its live and later grants, up to 16
  // times the timeout, until the next reset. A far tile whose resends cannot arrive within
  // the timeout would otherwise lose every grant it gets. A longer life costs capacity only
  // when a tile ignores its GRANT.
  reg [TILES*LEVEL_WIDTH-1:0] miss_level_reg;

  // Partition pick, round robin, on registered eligibility
  reg [3:0] part_last_reg;
  reg [NUM_PARTS-1:0] eligible_reg;
  reg [3:0] part_pick_reg;
  reg part_found_reg;
  wire [3:0] part_pick;
  wire part_found;
  wire [NUM_PARTS-1:0] part_candidates = has_waiters_reg & eligible_reg;

  ynk_rr_pick #(
      .WIDTH(NUM_PARTS),
      .INDEX_WIDTH(4)
  ) u_part_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (part_candidates),
      .last (part_last_reg),
      .found(part_found),
      .index(part_pick)
  );

  // Hold the partition while none is eligible
  always @(posedge clk) begin
    if (!rst_n) begin
      eligible_reg   <= {NUM_PARTS{1'b0}};
      part_pick_reg  <= 4'd0;
      part_found_reg <= 1'b0;
    end else begin
      eligible_reg   <= eligible;
      part_found_reg <= part_found;
      if (part_found) part_pick_reg <= part_pick;
    end
  end
  wire [3:0] part_pick_next = part_found ? part_pick : part_pick_reg;

  // Offer and its grant
  reg offer_valid_reg;
  reg [3:0] offer_part_reg;
  reg [`YNK_TILE_W-1:0] offer_tile_reg;
  reg [`YNK_COORD_W-1:0] offer_x_reg;
  reg [`YNK_COORD_W-1:0] offer_y_reg;
  wire grant_fire;

  // Tile pick inside the partition, round robin
  reg [NUM_PARTS*`YNK_TILE_W-1:0] tile_last_reg;
  wire [`YNK_TILE_W-1:0] tile_pick;
  wire tile_found;
  reg [TILES-1:0] tile_candidates;
  integer j;
  always @(*) begin
    for (j = 0; j < TILES; j = j + 1) begin
      tile_candidates[j] = (wait_count_reg[j*COUNT_WIDTH+:COUNT_WIDTH] != {COUNT_WIDTH{1'b0}}) &&
          (wait_part_reg[j*4+:4] == part_pick_reg);
    end
  end

  // Give the pick next cycle's pointer, with this cycle's grant and partition move applied,
  // because it registers its rotation a cycle ahead. A granted tile is then never picked
  // again ahead of the other waiting tiles of its partition.
  wire grant_moves_last = grant_fire && (offer_part_reg == part_pick_next);
  wire [`YNK_TILE_W-1:0] tile_last_next =
      grant_moves_last ? offer_tile_reg : tile_last_reg[part_pick_next*`YNK_TILE_W+:`YNK_TILE_W];

  ynk_rr_pick #(
      .WIDTH(TILES),
      .INDEX_WIDTH(`YNK_TILE_W)
  ) u_tile_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (tile_candidates),
      .last (tile_last_next),
      .found(tile_found),
      .index(tile_pick)
  );

  // Tile number is {y, x} with MESH_X a power of two
  wire [`YNK_TILE_W-1:0] tile_row = tile_pick >> X_BITS;
  wire [`YNK_COORD_W-1:0] tile_pick_x = tile_pick[`YNK_COORD_W-1:0] & X_MASK;
  wire [`YNK_COORD_W-1:0] tile_pick_y = tile_row[`YNK_COORD_W-1:0];
  wire unused_row_bits = ^tile_row;

  // Lowest set slot of a vector, with a found bit on top
  function [SLOT_WIDTH:0] lowest_slot;
    input [GRANT_SLOTS-1:0] slots;
    integer slot;
    begin
      lowest_slot = {(SLOT_WIDTH + 1) {1'b0}};
      for (slot = GRANT_SLOTS - 1; slot >= 0; slot = slot - 1) begin
        if (slots[slot]) lowest_slot = {1'b1, slot[SLOT_WIDTH-1:0]};
      end
    end
  endfunction

  // Free slot
  wire [SLOT_WIDTH-1:0] free_slot;
  wire slot_free;

  assign {slot_free, free_slot} = lowest_slot(~slot_valid_reg);

  // Register the offer, and drop it for a cycle once taken since the pick saw old state
  always @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_reg <= 1'b0;
      offer_part_reg <= 4'd0;
      offer_tile_reg <= {`YNK_TILE_W{1'b0}};
      offer_x_reg <= {`YNK_COORD_W{1'b0}};
      offer_y_reg <= {`YNK_COORD_W{1'b0}};
    end else begin
      offer_valid_reg <= part_found_reg && tile_found && !grant_fire;
      offer_part_reg <= part_pick_reg;
      offer_tile_reg <= tile_pick;
      offer_x_reg <= tile_pick_x;
      offer_y_reg <= tile_pick_y;
    end
  end

  // Offered tile still waiting in the offered partition
  reg [TILES-1:0] offer_match;
  integer t;
  always @(*) begin
    for (t = 0; t < TILES; t = t + 1) begin
      offer_match[t] = (offer_tile_reg == t[`YNK_TILE_W-1:0]) &&
          (wait_count_reg[t*COUNT_WIDTH+:COUNT_WIDTH] != {COUNT_WIDTH{1'b0}}) &&
          (wait_part_reg[t*4+:4] == offer_part_reg);
    end
  end
  wire offer_waiting = |offer_match;

  assign offer_valid = offer_valid_reg && slot_free && !msg_valid && offer_waiting;
  assign offer_part  = offer_part_reg;
  assign grant_fire  = offer_valid && offer_take;

  // Match every slot against the header tile as the header is registered, and keep the
  // match current when a grant fills a slot. Comparing the registered header against 64 slots
  // in the decision cycle put the whole lookup in front of the reclaim and miss-level logic.
  reg [GRANT_SLOTS-1:0] slot_match_reg;
  wire offer_match_load = offer_tile_reg == use_load_tile;
  wire offer_match_held = offer_tile_reg == use_tile;
  integer match_slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_match_reg <= {GRANT_SLOTS{1'b0}};
    end else begin
      for (match_slot = 0; match_slot < GRANT_SLOTS; match_slot = match_slot + 1) begin
        if (grant_fire && (free_slot == match_slot[SLOT_WIDTH-1:0])) begin
          slot_match_reg[match_slot] <= use_load ? offer_match_load : offer_match_held;
        end else if (use_load) begin
          slot_match_reg[match_slot] <= slot_tile_reg[match_slot] == use_load_tile;
        end
      end
    end
  end

  // Promote the next grant of a tile whose first grant was released in the cycle before
  reg used_last_reg;
  reg [SLOT_WIDTH-1:0] used_slot_reg;
  reg [SLOT_WIDTH-1:0] reclaim_slot_reg;
  reg [GRANT_SLOTS-1:0] promote;
  integer older_slot;
  always @(*) begin
    for (older_slot = 0; older_slot < GRANT_SLOTS; older_slot = older_slot + 1) begin
      promote[older_slot] = slot_valid_reg[older_slot] && slot_older_valid_reg[older_slot] &&
          ((used_last_reg && (slot_older_reg[older_slot] == used_slot_reg)) ||
           (reclaim_valid && (slot_older_reg[older_slot] == reclaim_slot_reg)));
    end
  end
  wire [GRANT_SLOTS-1:0] slot_first = slot_first_reg | promote;

  // Grant lookup for a resend, oldest grant of its tile
  wire [GRANT_SLOTS-1:0] use_candidates = slot_valid_reg & slot_match_reg & slot_first;
  wire [SLOT_WIDTH-1:0] use_slot;
  wire use_found;

  assign {use_found, use_slot} = lowest_slot(use_candidates);
  wire use_fire = use_found && use_take;

  assign use_hit  = use_found;
  assign use_part = slot_part_reg[use_slot];

  // Expired slot, picked without regard to the resend. A resend that takes the picked slot
  // holds the reclaim back, and the next expired slot goes a cycle later, to keep the resend
  // lookup out of the pick. A promoted grant can expire only from the cycle after its
  // promotion, once the level raise of the reclaim before it has extended its life.
  reg [GRANT_SLOTS-1:0] expired_vec;
  wire [SLOT_WIDTH-1:0] expired_slot;
  wire expired_any;
  integer n;
  always @(*) begin
    for (n = 0; n < GRANT_SLOTS; n = n + 1) begin
      expired_vec[n] = slot_valid_reg[n] && slot_first_reg[n] &&
          (slot_timer_reg[n] == {TIMER_WIDTH{1'b0}});
    end
  end

  assign {expired_any, expired_slot} = lowest_slot(expired_vec);
  wire expired_found = expired_any && !(use_fire && (use_slot == expired_slot));

  // Waiting list updates
  integer p;
  always @(posedge clk) begin
    if (!rst_n) begin
      wait_count_reg  <= {(TILES * COUNT_WIDTH) {1'b0}};
      wait_part_reg   <= {(TILES * 4) {1'b0}};
      has_waiters_reg <= {NUM_PARTS{1'b0}};
    end else begin
      has_waiters_reg <= has_waiters;
      for (p = 0; p < TILES; p = p + 1) begin
        if (refuse_valid && (refuse_tile == p[`YNK_TILE_W-1:0])) begin
          wait_part_reg[p*4+:4] <= refuse_part;
          if (!(grant_fire && offer_tile_reg == p[`YNK_TILE_W-1:0]) &&
              wait_count_reg[p*COUNT_WIDTH+:COUNT_WIDTH] != COUNT_MAX) begin
            wait_count_reg[p*COUNT_WIDTH+:COUNT_WIDTH] <=
                wait_count_reg[p*COUNT_WIDTH+:COUNT_WIDTH] + 1'b1;
          end
        end else if (grant_fire && offer_tile_reg == p[`YNK_TILE_W-1:0]) begin
          wait_count_reg[p*COUNT_WIDTH+:COUNT_WIDTH] <=
              wait_count_reg[p*COUNT_WIDTH+:COUNT_WIDTH] - 1'b1;
        end
      end
    end
  end

  // Miss levels. Every reclaim raises the level of its tile and extends each live grant of
  // that tile by its old life, so every live grant has the life of the new level. The raise
  // is made from the registered reclaim, a cycle after the expiry, and a grant offered to
  // that tile in the same cycle takes the raised level.
  wire [LEVEL_WIDTH-1:0] reclaim_tile_level = miss_level_reg[reclaim_tile*LEVEL_WIDTH+:LEVEL_WIDTH];
  wire level_raise = reclaim_valid && (reclaim_tile_level != LEVEL_MAX);
  wire [TIMER_WIDTH-1:0] level_extend = {4'd0, cfg_grant_timeout} << reclaim_tile_level;

  integer level_tile;
  always @(posedge clk) begin
    if (!rst_n) begin
      miss_level_reg <= {(TILES * LEVEL_WIDTH) {1'b0}};
    end else begin
      for (level_tile = 0; level_tile < TILES; level_tile = level_tile + 1) begin
        if (level_raise && (reclaim_tile == level_tile[`YNK_TILE_W-1:0])) begin
          miss_level_reg[level_tile*LEVEL_WIDTH+:LEVEL_WIDTH] <=
              miss_level_reg[level_tile*LEVEL_WIDTH+:LEVEL_WIDTH] + 1'b1;
        end
      end
    end
  end

  // Grant life for the offered tile
  wire offer_raise = level_raise && (reclaim_tile == offer_tile_reg);
  wire [LEVEL_WIDTH-1:0] offer_level = miss_level_reg[offer_tile_reg*LEVEL_WIDTH+:LEVEL_WIDTH] +
      {2'd0, offer_raise};
  wire [TIMER_WIDTH-1:0] grant_life = {4'd0, cfg_grant_timeout} << offer_level;

  // Newest live grant of the offered tile, which a new grant follows
  reg [GRANT_SLOTS-1:0] offer_newest;
  reg [SLOT_WIDTH-1:0] offer_newest_slot;
  integer newest_slot;
  always @(*) begin
    offer_newest_slot = {SLOT_WIDTH{1'b0}};
    for (newest_slot = 0; newest_slot < GRANT_SLOTS; newest_slot = newest_slot + 1) begin
      offer_newest[newest_slot] = slot_valid_reg[newest_slot] && slot_newest_reg[newest_slot] &&
          (slot_tile_reg[newest_slot] == offer_tile_reg);
      if (offer_newest[newest_slot]) begin
        offer_newest_slot = offer_newest_slot | newest_slot[SLOT_WIDTH-1:0];
      end
    end
  end
  wire offer_has_grant = |offer_newest;

  // Pointers, slots and messages
  integer q;
  always @(posedge clk) begin
    if (!rst_n) begin
      part_last_reg <= 4'hf;
      tile_last_reg <= {(NUM_PARTS * `YNK_TILE_W) {1'b1}};
      slot_valid_reg <= {GRANT_SLOTS{1'b0}};
      slot_first_reg <= {GRANT_SLOTS{1'b0}};
      slot_newest_reg <= {GRANT_SLOTS{1'b0}};
      slot_older_valid_reg <= {GRANT_SLOTS{1'b0}};
      msg_valid <= 1'b0;
      msg_route <= 10'd0;
      reclaim_valid <= 1'b0;
      reclaim_part <= 4'd0;
      reclaim_tile <= {`YNK_TILE_W{1'b0}};
      reclaim_slot_reg <= {SLOT_WIDTH{1'b0}};
      used_last_reg <= 1'b0;
      used_slot_reg <= {SLOT_WIDTH{1'b0}};
    end else begin
      if (msg_ready) msg_valid <= 1'b0;

      // Count down live grants, and extend those of a tile whose level rises
      for (q = 0; q < GRANT_SLOTS; q = q + 1) begin
        if (level_raise && slot_valid_reg[q] && (slot_tile_reg[q] == reclaim_tile)) begin
          slot_timer_reg[q] <= slot_timer_reg[q] + level_extend -
              {{(TIMER_WIDTH - 1) {1'b0}}, slot_timer_reg[q] != {TIMER_WIDTH{1'b0}}};
        end else if (slot_valid_reg[q] && slot_timer_reg[q] != {TIMER_WIDTH{1'b0}}) begin
          slot_timer_reg[q] <= slot_timer_reg[q] - 1'b1;
        end
      end

      // Take promotions
      slot_first_reg <= slot_first;
      slot_older_valid_reg <= slot_older_valid_reg & ~promote;

      // Release a used or expired grant
      used_last_reg <= use_fire;
      used_slot_reg <= use_slot;
      if (use_fire) slot_valid_reg[use_slot] <= 1'b0;
      reclaim_valid <= expired_found;
      if (expired_found) begin
        slot_valid_reg[expired_slot] <= 1'b0;
        reclaim_part <= slot_part_reg[expired_slot];
        reclaim_tile <= slot_tile_reg[expired_slot];
        reclaim_slot_reg <= expired_slot;
      end

      // Issue a grant behind the newest one of its tile
      if (grant_fire) begin
        part_last_reg <= offer_part_reg;
        tile_last_reg[offer_part_reg*`YNK_TILE_W+:`YNK_TILE_W] <= offer_tile_reg;
        slot_valid_reg[free_slot] <= 1'b1;
        slot_tile_reg[free_slot] <= offer_tile_reg;
        slot_part_reg[free_slot] <= offer_part_reg;
        slot_timer_reg[free_slot] <= grant_life;
        slot_first_reg[free_slot] <= !offer_has_grant;
        slot_newest_reg[free_slot] <= 1'b1;
        slot_older_valid_reg[free_slot] <= offer_has_grant;
        slot_older_reg[free_slot] <= offer_newest_slot;
        if (offer_has_grant) slot_newest_reg[offer_newest_slot] <= 1'b0;
        msg_valid <= 1'b1;
        msg_route <= {offer_part_reg, offer_y_reg, offer_x_reg};
      end
    end
  end

  // Live grant count, a cycle late, which only delays an admission
  reg [`YNK_TILE_W:0] used_count;
  reg [`YNK_TILE_W:0] used_count_reg;
  integer r;
  always @(*) begin
    used_count = {(`YNK_TILE_W + 1) {1'b0}};
    for (r = 0; r < GRANT_SLOTS; r = r + 1) begin
      used_count = used_count + {{`YNK_TILE_W{1'b0}}, slot_valid_reg[r]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) used_count_reg <= {(`YNK_TILE_W + 1) {1'b0}};
    else used_count_reg <= used_count;
  end
  assign slots_used = used_count_reg;
  assign waiting = has_waiters_reg;

endmodule
