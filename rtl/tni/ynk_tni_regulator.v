// Memory injection token bucket
`include "ynk_defs.vh"

module ynk_tni_regulator (
    input wire clk,
    input wire rst_n,

    // TOKEN register: rate in 1/256 flit per cycle, depth in flits, enable
    input wire [31:0] cfg_token,

    // Charge of one injected request, in flits
    input wire       charge_valid,
    input wire [2:0] charge_flits,

    output wire allow
);

  localparam RATE_W = 16;
  localparam DEPTH_W = 15;
  localparam FRAC_W = 8;
  localparam LEVEL_W = DEPTH_W + FRAC_W + 2;

  wire                      enable = cfg_token[31];
  wire        [ RATE_W-1:0] rate = cfg_token[15:0];
  wire        [DEPTH_W-1:0] depth = cfg_token[30:16];

  reg signed  [LEVEL_W-1:0] level_reg;
  reg signed  [LEVEL_W-1:0] level_next;

  wire signed [LEVEL_W-1:0] cap = $signed({2'b00, depth, {FRAC_W{1'b0}}});
  wire signed [LEVEL_W-1:0] refill = $signed({{(LEVEL_W - RATE_W) {1'b0}}, rate});
  // Charge one cycle after the injection, to keep the injection decision off
  // the level adder
  reg                       charge_valid_reg;
  reg         [        2:0] charge_flits_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      charge_valid_reg <= 1'b0;
    end else begin
      charge_valid_reg <= charge_valid;
    end
  end

  always @(posedge clk) begin
    charge_flits_reg <= charge_flits;
  end

  wire signed [LEVEL_W-1:0] charge = charge_valid_reg ? $signed(
      {{(LEVEL_W - 3 - FRAC_W) {1'b0}}, charge_flits_reg, {FRAC_W{1'b0}}}
  ) : {LEVEL_W{1'b0}};

  // Clamp to the depth before the refill, so the level can pass the depth by
  // one refill for a cycle
  wire signed [LEVEL_W-1:0] clamped = (level_reg > cap) ? cap : level_reg;

  always @(*) begin
    level_next = clamped + refill - charge;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg <= {LEVEL_W{1'b0}};
    end else if (!enable) begin
      level_reg <= cap;
    end else begin
      level_reg <= level_next;
    end
  end

  assign allow = !enable || (level_reg > 0);

endmodule
