// Target NI configuration node
`include "ynk_defs.vh"

module ynk_xni_node #(
    parameter XNI_ENTRIES = 64
) (
    input wire clk,
    input wire rst_n,

    input wire [`YNK_NODE_W-1:0] node_id,
    input wire                   xni_reset,

    // Tree word in, read data and status out
    input  wire [  `YNK_CT_W-1:0] s_ct_word,
    output reg                    m_rd_valid,
    output reg  [           31:0] m_rd_data,
    output reg  [`YNK_NUM_VC-1:0] idle_out,
    output wire                   evt_pending,

    // Target NI side
    output wire [          16*16-1:0] xni_quota,
    output wire [               15:0] xni_grant_timeout,
    output wire                       xni_drain_exclude,
    input  wire [    `YNK_NUM_VC-1:0] xni_idle,
    input  wire                       xni_evt_valid,
    input  wire [`YNK_EVT_CODE_W-1:0] xni_evt_code,
    input  wire [`YNK_EVT_DATA_W-1:0] xni_evt_data,
    input  wire                       xni_evt_lost
);

  localparam NUM_PARTS = 16;
  localparam QUOTA_WIDTH = 16;
  localparam QUOTA_MASK = 16'h7f7f;
  localparam integer QUOTA_ENTRIES = XNI_ENTRIES;
  localparam [15:0] QUOTA_RESET = QUOTA_ENTRIES[15:0];
  localparam [15:0] GRANT_TIMEOUT_RESET = 16'd256;
  localparam LOST_WIDTH = 16;

  // Tree word fields
  wire [1:0] ct_op = s_ct_word[`YNK_CT_OP];
  wire [`YNK_NODE_W-1:0] ct_node = s_ct_word[`YNK_CT_NODE];
  wire [`YNK_REG_INDEX_W-1:0] ct_reg = s_ct_word[`YNK_CT_REG];
  wire [31:0] ct_wdata = s_ct_word[`YNK_CT_WDATA];
  wire [`YNK_REG_INDEX_W-1:0] ct_index = {1'b0, ct_reg[`YNK_REG_ACTIVE_BIT-1:0]};
  wire ct_both = ct_reg[`YNK_REG_ACTIVE_BIT];
  wire hit_own = ct_node == node_id;
  wire wr_hit = (ct_op == `YNK_CTOP_WRITE) && hit_own;
  wire rd_hit = (ct_op == `YNK_CTOP_READ) && hit_own;
  wire commit = ct_op == `YNK_CTOP_COMMIT;
  wire unused_wdata = ^ct_wdata[31:16];
  wire quota_index = ct_index < NUM_PARTS;

  // Quota copies and immediate registers
  reg [NUM_PARTS*QUOTA_WIDTH-1:0] quota_shadow_reg;
  reg [NUM_PARTS*QUOTA_WIDTH-1:0] quota_active_reg;
  reg [15:0] grant_timeout_reg;
  reg drain_exclude_reg;
  reg evt_valid_reg;
  reg [`YNK_EVT_CODE_W-1:0] evt_code_reg;
  reg [`YNK_EVT_DATA_W-1:0] evt_data_reg;
  reg [LOST_WIDTH-1:0] evt_lost_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      quota_shadow_reg  <= {NUM_PARTS{QUOTA_RESET}};
      quota_active_reg  <= {NUM_PARTS{QUOTA_RESET}};
      grant_timeout_reg <= GRANT_TIMEOUT_RESET;
      drain_exclude_reg <= 1'b0;
    end else begin
      // Copy shadow to active on commit
      if (commit) quota_active_reg <= quota_shadow_reg;

      // Write one register
      if (wr_hit && quota_index) begin
        quota_shadow_reg[ct_index[3:0]*QUOTA_WIDTH+:QUOTA_WIDTH] <= ct_wdata[15:0] & QUOTA_MASK;
        if (ct_both) begin
          quota_active_reg[ct_index[3:0]*QUOTA_WIDTH+:QUOTA_WIDTH] <= ct_wdata[15:0] & QUOTA_MASK;
        end
      end
      if (wr_hit && (ct_index == `YNK_X_GRANT_TIMEOUT)) grant_timeout_reg <= ct_wdata[15:0];
      if (wr_hit && (ct_index == `YNK_X_NODE_CTRL)) drain_exclude_reg <= ct_wdata[0];
    end
  end

  // Capture events
  wire rd_event = rd_hit && (ct_index == `YNK_X_EVENT) && !ct_both;
  wire rd_lost = rd_hit && (ct_index == `YNK_X_EVENT_LOST) && !ct_both;
  wire evt_take = xni_evt_valid && (!evt_valid_reg || rd_event);
  wire [1:0] lost_add = {1'b0, xni_evt_valid && !evt_take} + {1'b0, xni_evt_lost};
  wire [LOST_WIDTH:0] lost_sum = (rd_lost ? {(LOST_WIDTH + 1) {1'b0}} : {1'b0, evt_lost_reg}) +
      {{(LOST_WIDTH - 1) {1'b0}}, lost_add};

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_valid_reg <= 1'b0;
      evt_code_reg  <= `YNK_EVT_NONE;
      evt_data_reg  <= {`YNK_EVT_DATA_W{1'b0}};
      evt_lost_reg  <= {LOST_WIDTH{1'b0}};
    end else begin
      if (evt_take) begin
        evt_valid_reg <= 1'b1;
        evt_code_reg  <= xni_evt_code;
        evt_data_reg  <= xni_evt_data;
      end else if (rd_event) begin
        evt_valid_reg <= 1'b0;
        evt_code_reg  <= `YNK_EVT_NONE;
        evt_data_reg  <= {`YNK_EVT_DATA_W{1'b0}};
      end
      evt_lost_reg <= lost_sum[LOST_WIDTH] ? {LOST_WIDTH{1'b1}} : lost_sum[LOST_WIDTH-1:0];
    end
  end

  // Read mux
  wire [QUOTA_WIDTH-1:0] quota_shadow_word = quota_shadow_reg[ct_index[3:0]*QUOTA_WIDTH+:QUOTA_WIDTH];
  wire [QUOTA_WIDTH-1:0] quota_active_word = quota_active_reg[ct_index[3:0]*QUOTA_WIDTH+:QUOTA_WIDTH];
  reg [31:0] rd_word;
  always @(*) begin
    rd_word = 32'd0;
    if (quota_index) begin
      rd_word[QUOTA_WIDTH-1:0] = ct_both ? quota_active_word : quota_shadow_word;
    end else begin
      case (ct_index)
        `YNK_X_GRANT_TIMEOUT: rd_word[15:0] = grant_timeout_reg;
        `YNK_X_STATUS: begin
          rd_word[4] = xni_reset;
          rd_word[10:6] = xni_idle;
        end
        `YNK_X_EVENT: rd_word = {3'd0, evt_data_reg, evt_code_reg, evt_valid_reg};
        `YNK_X_EVENT_LOST: rd_word[LOST_WIDTH-1:0] = evt_lost_reg;
        `YNK_X_NODE_CTRL: rd_word[0] = drain_exclude_reg;
        default: rd_word = 32'd0;
      endcase
    end
  end

  // Answer reads and writes once
  always @(posedge clk) begin
    if (!rst_n) begin
      m_rd_valid <= 1'b0;
      m_rd_data  <= 32'd0;
      idle_out   <= {`YNK_NUM_VC{1'b0}};
    end else begin
      m_rd_valid <= rd_hit || wr_hit;
      m_rd_data  <= rd_hit ? rd_word : 32'd0;
      idle_out   <= xni_idle | {`YNK_NUM_VC{drain_exclude_reg}};
    end
  end

  assign xni_quota = quota_active_reg;
  assign xni_grant_timeout = grant_timeout_reg;
  assign xni_drain_exclude = drain_exclude_reg;
  assign evt_pending = evt_valid_reg;

endmodule
