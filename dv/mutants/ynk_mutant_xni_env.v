// Target NI node behind the register map
`include "ynk_defs.vh"

module ynk_mutant_xni_env (
    input wire clk,
    input wire rst_n,

    input wire [`YNK_NODE_W-1:0] node_id,
    input wire                   xni_reset,

    input  wire [  `YNK_CT_W-1:0] s_ct_word,
    output wire                   m_rd_valid,
    output wire [           31:0] m_rd_data,
    output wire [`YNK_NUM_VC-1:0] idle_out,
    output wire                   evt_pending,

    output wire [          16*16-1:0] xni_quota,
    output wire [               15:0] xni_grant_timeout,
    output wire                       xni_drain_exclude,
    input  wire [    `YNK_NUM_VC-1:0] xni_idle,
    input  wire                       xni_evt_valid,
    input  wire [`YNK_EVT_CODE_W-1:0] xni_evt_code,
    input  wire [`YNK_EVT_DATA_W-1:0] xni_evt_data,
    input  wire                       xni_evt_lost
);

  // Index sets of ynk_part_ctrl for target NI nodes
  localparam [63:0] XNI_READABLE = 64'h001fffff;
  localparam [63:0] XNI_WRITABLE = 64'h0011ffff;
  localparam [63:0] XNI_SHADOWED = 64'h0000ffff;

  // Pass only the reads and writes that the controller lets through
  wire [1:0] env_op = s_ct_word[`YNK_CT_OP];
  wire [`YNK_REG_INDEX_W-1:0] env_reg = s_ct_word[`YNK_CT_REG];
  wire [`YNK_REG_ACTIVE_BIT-1:0] env_index = env_reg[`YNK_REG_ACTIVE_BIT-1:0];
  wire env_active = env_reg[`YNK_REG_ACTIVE_BIT];
  wire env_read_ok = env_active ? XNI_SHADOWED[env_index] : XNI_READABLE[env_index];
  wire env_write_ok = !env_active && XNI_WRITABLE[env_index];
  wire env_legal = (env_op == `YNK_CTOP_READ) ? env_read_ok :
      (env_op == `YNK_CTOP_WRITE) ? env_write_ok : 1'b1;
  wire [`YNK_CT_W-1:0] env_word = env_legal ? s_ct_word : {`YNK_CT_W{1'b0}};

  ynk_xni_node u_node (
      .clk              (clk),
      .rst_n            (rst_n),
      .node_id          (node_id),
      .xni_reset        (xni_reset),
      .s_ct_word        (env_word),
      .m_rd_valid       (m_rd_valid),
      .m_rd_data        (m_rd_data),
      .idle_out         (idle_out),
      .evt_pending      (evt_pending),
      .xni_quota        (xni_quota),
      .xni_grant_timeout(xni_grant_timeout),
      .xni_drain_exclude(xni_drain_exclude),
      .xni_idle         (xni_idle),
      .xni_evt_valid    (xni_evt_valid),
      .xni_evt_code     (xni_evt_code),
      .xni_evt_data     (xni_evt_data),
      .xni_evt_lost     (xni_evt_lost)
  );

endmodule
