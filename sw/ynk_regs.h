/* Yankton-NoC register map */
#ifndef YNK_REGS_H
#define YNK_REGS_H

#include <stdint.h>

/* Mesh size and APB window */
#define YNK_MESH_X 8u
#define YNK_MESH_Y 8u
#define YNK_NUM_VC 5u
#define YNK_CLS_WIDTH 3u
#define YNK_PORT_WIDTH 3u
#define YNK_NODE_W 7u
#define YNK_NR_W 15u
#define YNK_APB_ADDR_W 20u
#define YNK_INIT_CYCLES 64u
#define YNK_LOG_DEPTH 32u

/* Node windows */
#define YNK_NODE_BASE 0x10000u
#define YNK_NODE_STRIDE 0x00200u
#define YNK_NODE_XNI_BASE 64u
#define YNK_NODE_ALL 127u
#define YNK_REG_ACTIVE_BIT 6u
#define YNK_REG_INDEX_W 7u
#define YNK_ACTIVE_OFFSET 0x100u

#define YNK_NODE_ADDR(node, offset) \
  (YNK_NODE_BASE + (uint32_t)(node) * YNK_NODE_STRIDE + (uint32_t)(offset))
#define YNK_TILE_NODE(x, y) ((uint32_t)(y) * YNK_MESH_X + (uint32_t)(x))
#define YNK_XNI_NODE(k) (YNK_NODE_XNI_BASE + (uint32_t)(k))

/* Message classes */
#define YNK_CLS_C_REQ 0u
#define YNK_CLS_C_SNP 1u
#define YNK_CLS_C_RSP 2u
#define YNK_CLS_M_REQ 3u
#define YNK_CLS_M_RSP 4u

/* Router port codes */
#define YNK_PORT_N 0u
#define YNK_PORT_E 1u
#define YNK_PORT_S 2u
#define YNK_PORT_W 3u
#define YNK_PORT_L 4u
#define YNK_PORT_M 5u
#define YNK_PORT_NONE 7u

/* Direction bits of C, TREE and link masks */
#define YNK_DIR_N 0u
#define YNK_DIR_E 1u
#define YNK_DIR_S 2u
#define YNK_DIR_W 3u

/* Turn bit numbers within the R field */
#define YNK_TURN_NE 0u
#define YNK_TURN_NW 1u
#define YNK_TURN_EN 2u
#define YNK_TURN_ES 3u
#define YNK_TURN_SE 4u
#define YNK_TURN_SW 5u
#define YNK_TURN_WN 6u
#define YNK_TURN_WS 7u

/* Global registers, byte offsets */
#define YNK_G_ID 0x00000u
#define YNK_G_STATUS 0x00004u
#define YNK_G_RECONF_CMD 0x00008u
#define YNK_G_DRAIN_TIMEOUT 0x0000cu
#define YNK_G_IRQ_STATUS 0x00010u
#define YNK_G_IRQ_MASK 0x00014u
#define YNK_G_LOG_COUNT 0x00018u
#define YNK_G_LOG_OVERFLOW 0x0001cu
#define YNK_G_LOG_DATA 0x00020u
#define YNK_G_LOG_INFO 0x00024u
#define YNK_G_LOG_POP 0x00028u
#define YNK_G_RECONF_CYCLES 0x0002cu
#define YNK_G_FUSE_LO 0x00030u
#define YNK_G_FUSE_HI 0x00034u
#define YNK_G_TIMESTAMP 0x00038u
#define YNK_G_ID_VALUE 0x594e4b01u

/* Global register fields */
#define YNK_G_STATUS_INIT_DONE_SHIFT 0u
#define YNK_G_STATUS_INIT_DONE_MASK 0x00000001u
#define YNK_G_STATUS_BUSY_SHIFT 1u
#define YNK_G_STATUS_BUSY_MASK 0x00000002u
#define YNK_G_STATUS_ABORTED_SHIFT 2u
#define YNK_G_STATUS_ABORTED_MASK 0x00000004u
#define YNK_G_STATUS_EPOCH_SHIFT 4u
#define YNK_G_STATUS_EPOCH_MASK 0x000000f0u

#define YNK_G_RECONF_CMD_START_SHIFT 0u
#define YNK_G_RECONF_CMD_START_MASK 0x00000001u

#define YNK_G_DRAIN_TIMEOUT_CYCLES_SHIFT 0u
#define YNK_G_DRAIN_TIMEOUT_CYCLES_MASK 0xffffffffu
#define YNK_G_DRAIN_TIMEOUT_RESET 1536u

#define YNK_G_IRQ_LOG_SHIFT 0u
#define YNK_G_IRQ_LOG_MASK 0x00000001u
#define YNK_G_IRQ_OVERFLOW_SHIFT 1u
#define YNK_G_IRQ_OVERFLOW_MASK 0x00000002u
#define YNK_G_IRQ_RECONF_SHIFT 2u
#define YNK_G_IRQ_RECONF_MASK 0x00000004u
#define YNK_G_IRQ_MASK_RESET 0u

#define YNK_G_LOG_COUNT_COUNT_SHIFT 0u
#define YNK_G_LOG_COUNT_COUNT_MASK 0x0000003fu

#define YNK_G_LOG_DATA_DATA_SHIFT 0u
#define YNK_G_LOG_DATA_DATA_MASK 0x00ffffffu
#define YNK_G_LOG_DATA_CODE_SHIFT 24u
#define YNK_G_LOG_DATA_CODE_MASK 0x0f000000u

#define YNK_G_LOG_INFO_TIME_SHIFT 0u
#define YNK_G_LOG_INFO_TIME_MASK 0x00ffffffu
#define YNK_G_LOG_INFO_NODE_SHIFT 24u
#define YNK_G_LOG_INFO_NODE_MASK 0x7f000000u
#define YNK_G_LOG_INFO_VALID_SHIFT 31u
#define YNK_G_LOG_INFO_VALID_MASK 0x80000000u

/* Router and tile NI node registers, word index */
#define YNK_R_MEM_ROUTE 0u
#define YNK_R_DOM_ROUTE 1u
#define YNK_R_PART 2u
#define YNK_R_NODE_CTRL 3u
#define YNK_R_WIN_BASE_LO 4u
#define YNK_R_WIN_BASE_HI 5u
#define YNK_R_WIN_LIMIT_LO 6u
#define YNK_R_WIN_LIMIT_HI 7u
#define YNK_R_CTRL_EN 8u
#define YNK_R_MEMBER_LO 9u
#define YNK_R_MEMBER_HI 10u
#define YNK_R_TOKEN 11u
#define YNK_R_LINK_CFG 12u
#define YNK_R_ARB_CFG 13u
#define YNK_R_TIMEOUTS 14u
#define YNK_R_STATUS 15u
#define YNK_R_EVENT 16u
#define YNK_R_EVENT_LOST 17u
#define YNK_R_MRSP_ROUTE 18u
#define YNK_R_TREE_CTRL 19u
#define YNK_R_TREE_RANGE_NE 20u
#define YNK_R_TREE_RANGE_SW 21u
#define YNK_R_TREE_NUM0 24u
#define YNK_TREE_NUM_REGS 16u

/* Router and tile NI node registers, byte offsets */
#define YNK_R_MEM_ROUTE_OFFSET 0x00u
#define YNK_R_DOM_ROUTE_OFFSET 0x04u
#define YNK_R_PART_OFFSET 0x08u
#define YNK_R_NODE_CTRL_OFFSET 0x0cu
#define YNK_R_WIN_BASE_LO_OFFSET 0x10u
#define YNK_R_WIN_BASE_HI_OFFSET 0x14u
#define YNK_R_WIN_LIMIT_LO_OFFSET 0x18u
#define YNK_R_WIN_LIMIT_HI_OFFSET 0x1cu
#define YNK_R_CTRL_EN_OFFSET 0x20u
#define YNK_R_MEMBER_LO_OFFSET 0x24u
#define YNK_R_MEMBER_HI_OFFSET 0x28u
#define YNK_R_TOKEN_OFFSET 0x2cu
#define YNK_R_LINK_CFG_OFFSET 0x30u
#define YNK_R_ARB_CFG_OFFSET 0x34u
#define YNK_R_TIMEOUTS_OFFSET 0x38u
#define YNK_R_STATUS_OFFSET 0x3cu
#define YNK_R_EVENT_OFFSET 0x40u
#define YNK_R_EVENT_LOST_OFFSET 0x44u
#define YNK_R_MRSP_ROUTE_OFFSET 0x48u
#define YNK_R_TREE_CTRL_OFFSET 0x4cu
#define YNK_R_TREE_RANGE_NE_OFFSET 0x50u
#define YNK_R_TREE_RANGE_SW_OFFSET 0x54u
#define YNK_R_TREE_NUM0_OFFSET 0x60u

/* MEM_ROUTE, DOM_ROUTE and MRSP_ROUTE fields */
#define YNK_NR_C_SHIFT 0u
#define YNK_NR_C_MASK 0x0000000fu
#define YNK_NR_R_SHIFT 4u
#define YNK_NR_R_MASK 0x00000ff0u
#define YNK_NR_DRT_SHIFT 12u
#define YNK_NR_DRT_MASK 0x00007000u

/* XY turn bits: EN, ES, WN and WS set */
#define YNK_NR_R_XY 0xccu

/* Links that exist at (x, y) */
#define YNK_MESH_LINKS(x, y)                              \
  ((((y) < YNK_MESH_Y - 1u) ? (1u << YNK_DIR_N) : 0u) |   \
   (((x) < YNK_MESH_X - 1u) ? (1u << YNK_DIR_E) : 0u) |   \
   (((y) > 0u) ? (1u << YNK_DIR_S) : 0u) |                \
   (((x) > 0u) ? (1u << YNK_DIR_W) : 0u))

#define YNK_R_ROUTE_RESET(x, y)                        \
  ((YNK_PORT_NONE << YNK_NR_DRT_SHIFT) |               \
   (YNK_NR_R_XY << YNK_NR_R_SHIFT) | YNK_MESH_LINKS(x, y))

/* PART fields */
#define YNK_R_PART_ID_SHIFT 0u
#define YNK_R_PART_ID_MASK 0x0000000fu
#define YNK_R_PART_MEMBER_SHIFT 4u
#define YNK_R_PART_MEMBER_MASK 0x00000010u
#define YNK_R_PART_TREE_SHIFT 5u
#define YNK_R_PART_TREE_MASK 0x000001e0u
#define YNK_R_PART_TRANSIT_SHIFT 9u
#define YNK_R_PART_TRANSIT_MASK 0x00000200u

/* Default tree: row 0 and every column */
#define YNK_TREE_RESET(x, y)                                       \
  ((((y) < YNK_MESH_Y - 1u) ? (1u << YNK_DIR_N) : 0u) |            \
   ((((y) == 0u) && ((x) < YNK_MESH_X - 1u)) ? (1u << YNK_DIR_E)   \
                                              : 0u) |              \
   (((y) > 0u) ? (1u << YNK_DIR_S) : 0u) |                         \
   ((((y) == 0u) && ((x) > 0u)) ? (1u << YNK_DIR_W) : 0u))

#define YNK_R_PART_RESET(x, y, fused)                          \
  (((fused) ? YNK_R_PART_TRANSIT_MASK : YNK_R_PART_MEMBER_MASK) | \
   (YNK_TREE_RESET(x, y) << YNK_R_PART_TREE_SHIFT))

/* NODE_CTRL fields, also in target NI nodes */
#define YNK_NODE_CTRL_DRAIN_EXCLUDE_SHIFT 0u
#define YNK_NODE_CTRL_DRAIN_EXCLUDE_MASK 0x00000001u
#define YNK_NODE_CTRL_RESET 0u

/* Window and controller enable */
#define YNK_R_WIN_BASE_LO_RESET 0x00000000u
#define YNK_R_WIN_BASE_HI_RESET 0x00000000u
#define YNK_R_WIN_LIMIT_LO_RESET 0xffffffffu
#define YNK_R_WIN_LIMIT_HI_RESET 0x000000ffu
#define YNK_R_WIN_HI_MASK 0x000000ffu
#define YNK_R_CTRL_EN_MASK 0x000000ffu
#define YNK_R_CTRL_EN_RESET 0x000000ffu

/* TOKEN fields */
#define YNK_R_TOKEN_RATE_SHIFT 0u
#define YNK_R_TOKEN_RATE_MASK 0x0000ffffu
#define YNK_R_TOKEN_DEPTH_SHIFT 16u
#define YNK_R_TOKEN_DEPTH_MASK 0x7fff0000u
#define YNK_R_TOKEN_ENABLE_SHIFT 31u
#define YNK_R_TOKEN_ENABLE_MASK 0x80000000u
#define YNK_R_TOKEN_RESET 0u

/* LINK_CFG fields */
#define YNK_R_LINK_CFG_ERR_THRESH_SHIFT 0u
#define YNK_R_LINK_CFG_ERR_THRESH_MASK 0x000000ffu
#define YNK_R_LINK_CFG_LEAK_PERIOD_SHIFT 8u
#define YNK_R_LINK_CFG_LEAK_PERIOD_MASK 0x0000ff00u
#define YNK_R_LINK_CFG_HB_TIMEOUT_SHIFT 16u
#define YNK_R_LINK_CFG_HB_TIMEOUT_MASK 0x00ff0000u
#define YNK_R_LINK_CFG_ACK_TIMEOUT_SHIFT 24u
#define YNK_R_LINK_CFG_ACK_TIMEOUT_MASK 0xff000000u
#define YNK_R_LINK_CFG_RESET 0x20404008u

/* ARB_CFG fields */
#define YNK_R_ARB_CFG_AGE_LIMIT_SHIFT 0u
#define YNK_R_ARB_CFG_AGE_LIMIT_MASK 0x000000ffu
#define YNK_R_ARB_CFG_STARVE_LIMIT_SHIFT 8u
#define YNK_R_ARB_CFG_STARVE_LIMIT_MASK 0x0000ff00u
#define YNK_R_ARB_CFG_RESET 0x00001040u

/* TIMEOUTS fields */
#define YNK_R_TIMEOUTS_ENTRY_SHIFT 0u
#define YNK_R_TIMEOUTS_ENTRY_MASK 0x0000ffffu
#define YNK_R_TIMEOUTS_SNOOP_SHIFT 16u
#define YNK_R_TIMEOUTS_SNOOP_MASK 0xffff0000u
#define YNK_R_TIMEOUTS_RESET 0x01000400u

/* Router node STATUS fields */
#define YNK_R_STATUS_LINK_FAILED_SHIFT 0u
#define YNK_R_STATUS_LINK_FAILED_MASK 0x0000000fu
#define YNK_R_STATUS_NI_RESET_SHIFT 4u
#define YNK_R_STATUS_NI_RESET_MASK 0x00000010u
#define YNK_R_STATUS_FUSED_SHIFT 5u
#define YNK_R_STATUS_FUSED_MASK 0x00000020u
#define YNK_R_STATUS_IDLE_SHIFT 6u
#define YNK_R_STATUS_IDLE_MASK 0x000007c0u
#define YNK_R_STATUS_EPOCH_SHIFT 11u
#define YNK_R_STATUS_EPOCH_MASK 0x00007800u

/* EVENT fields, also in target NI nodes */
#define YNK_EVENT_VALID_SHIFT 0u
#define YNK_EVENT_VALID_MASK 0x00000001u
#define YNK_EVENT_CODE_SHIFT 1u
#define YNK_EVENT_CODE_MASK 0x0000001eu
#define YNK_EVENT_DATA_SHIFT 5u
#define YNK_EVENT_DATA_MASK 0x1fffffe0u
#define YNK_EVENT_LOST_COUNT_SHIFT 0u
#define YNK_EVENT_LOST_COUNT_MASK 0x0000ffffu

/* Target NI node registers, word index */
#define YNK_X_QUOTA0 0u
#define YNK_X_GRANT_TIMEOUT 16u
#define YNK_X_STATUS 17u
#define YNK_X_EVENT 18u
#define YNK_X_EVENT_LOST 19u
#define YNK_X_NODE_CTRL 20u
#define YNK_X_NUM_QUOTA 16u

/* Target NI node registers, byte offsets */
#define YNK_X_QUOTA0_OFFSET 0x00u
#define YNK_X_QUOTA_OFFSET(part) (4u * (YNK_X_QUOTA0 + (uint32_t)(part)))
#define YNK_X_GRANT_TIMEOUT_OFFSET 0x40u
#define YNK_X_STATUS_OFFSET 0x44u
#define YNK_X_EVENT_OFFSET 0x48u
#define YNK_X_EVENT_LOST_OFFSET 0x4cu
#define YNK_X_NODE_CTRL_OFFSET 0x50u

/* Target NI fields */
#define YNK_X_QUOTA_LIMIT_SHIFT 0u
#define YNK_X_QUOTA_LIMIT_MASK 0x0000007fu
#define YNK_X_QUOTA_RESERVE_SHIFT 8u
#define YNK_X_QUOTA_RESERVE_MASK 0x00007f00u
#define YNK_X_QUOTA_RESET 0x00000040u
#define YNK_X_GRANT_TIMEOUT_CYCLES_SHIFT 0u
#define YNK_X_GRANT_TIMEOUT_CYCLES_MASK 0x0000ffffu
#define YNK_X_GRANT_TIMEOUT_RESET 256u
#define YNK_X_STATUS_NI_RESET_SHIFT 4u
#define YNK_X_STATUS_NI_RESET_MASK 0x00000010u
#define YNK_X_STATUS_IDLE_SHIFT 6u
#define YNK_X_STATUS_IDLE_MASK 0x000007c0u

/* Event codes */
#define YNK_EVT_CODE_W 4u
#define YNK_EVT_DATA_W 24u
#define YNK_EVT_NONE 0u
#define YNK_EVT_PART_DROP 1u
#define YNK_EVT_CONN_DROP 2u
#define YNK_EVT_NOPORT_DROP 3u
#define YNK_EVT_SINK 4u
#define YNK_EVT_LINK_FAIL 5u
#define YNK_EVT_NBR_DEAD 6u
#define YNK_EVT_STALE_RSP 7u
#define YNK_EVT_STALE_ACK 8u
#define YNK_EVT_TNI_TIMEOUT 9u
#define YNK_EVT_MSG_REJECT 10u
#define YNK_EVT_RECONF_ABORT 11u
#define YNK_EVT_TRUNCATED 12u
#define YNK_EVT_GRANT_RECLAIM 13u
#define YNK_EVT_DEST_DROP 14u

/* Event data fields */
#define YNK_ED_CLS_SHIFT 0u
#define YNK_ED_CLS_MASK 0x00000007u
#define YNK_ED_PORT_SHIFT 3u
#define YNK_ED_PORT_MASK 0x00000038u
#define YNK_ED_SRC_SHIFT 6u
#define YNK_ED_SRC_MASK 0x00000fc0u
#define YNK_ED_DST_SHIFT 12u
#define YNK_ED_DST_MASK 0x0003f000u
#define YNK_ED_DETAIL_SHIFT 18u
#define YNK_ED_DETAIL_MASK 0x00fc0000u

#endif
