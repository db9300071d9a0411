// Yankton-NoC shared definitions
`ifndef YNK_DEFS_VH
`define YNK_DEFS_VH

// Default sizes
`define YNK_MESH_X          8
`define YNK_MESH_Y          8
`define YNK_FLIT_WIDTH      256
`define YNK_DATA_WIDTH      256
`define YNK_ADDR_WIDTH      40
`define YNK_VC_DEPTH        5
`define YNK_RETRY_DEPTH     8
`define YNK_TNI_ENTRIES     64
`define YNK_XNI_ENTRIES     64
`define YNK_AXI_ID_WIDTH    8
`define YNK_MAX_PKT_FLITS   3
`define YNK_LINE_BYTES      64

// Coordinates and node numbers
`define YNK_COORD_W         3
`define YNK_TILE_W          6
`define YNK_NODE_W          7
`define YNK_NODE_ALL        7'h7f

// Message classes, one VC each
`define YNK_CLS_WIDTH       3
`define YNK_NUM_VC          5
`define YNK_CLS_C_REQ       3'd0
`define YNK_CLS_C_SNP       3'd1
`define YNK_CLS_C_RSP       3'd2
`define YNK_CLS_M_REQ       3'd3
`define YNK_CLS_M_RSP       3'd4

// Router ports
`define YNK_PORT_WIDTH      3
`define YNK_NUM_MESH_PORTS  4
`define YNK_NUM_PORTS       6
`define YNK_PORT_N          3'd0
`define YNK_PORT_E          3'd1
`define YNK_PORT_S          3'd2
`define YNK_PORT_W          3'd3
`define YNK_PORT_L          3'd4
`define YNK_PORT_M          3'd5
`define YNK_PORT_NONE       3'd7

// Mesh direction bit index, same order as the port codes
`define YNK_DIR_N           0
`define YNK_DIR_E           1
`define YNK_DIR_S           2
`define YNK_DIR_W           3

// Router flit, control and route fields below the payload
`define YNK_RF_CLS          2:0
`define YNK_RF_HEAD         3
`define YNK_RF_TAIL         4
`define YNK_RF_ERR          5
`define YNK_RF_DST_X        8:6
`define YNK_RF_DST_Y        11:9
`define YNK_RF_DST_M        12
`define YNK_RF_SRC_X        15:13
`define YNK_RF_SRC_Y        18:16
`define YNK_RF_PART         22:19
`define YNK_RF_BCAST        23
`define YNK_RF_LA_PORT      26:24
`define YNK_RF_DST_NUM      32:27
`define YNK_RF_CTRL_W       33
`define YNK_RF_W(fw)        (`YNK_RF_CTRL_W + (fw))

// NI request bundle, registered by the tile NI and the target NI beside
// their output flit and read by the router's SA stage without decoding
`define YNK_NQ_CLS          4:0
`define YNK_NQ_PORT         10:5
`define YNK_NQ_HEAD         11
`define YNK_NQ_TAIL         12
`define YNK_NQ_BCAST        13
`define YNK_NQ_W            14

// Link flit, link fields below the router flit
`define YNK_LF_VALID        0
`define YNK_LF_HB           1
`define YNK_LF_SEQ          5:2
`define YNK_LF_CRC          21:6
`define YNK_LF_RF_LSB       22
`define YNK_LF_W(fw)        (`YNK_LF_RF_LSB + `YNK_RF_W(fw))
`define YNK_SEQ_W           4
`define YNK_CRC16_POLY      16'h1021
`define YNK_CRC16_INIT      16'hffff

// Link sideband word, receiver to transmitter, every cycle
`define YNK_SB_ACK_SEQ      3:0
`define YNK_SB_NACK_TGL     4
`define YNK_SB_NACK_SEQ     8:5
`define YNK_SB_CREDIT       23:9
`define YNK_SB_CREDIT_LSB   9
`define YNK_SB_CREDIT_CW    3
`define YNK_SB_HBEAT        24
`define YNK_SB_FAIL         25
`define YNK_SB_CRC          33:26
`define YNK_SB_W            34
`define YNK_CRC8_POLY       8'h07
`define YNK_CRC8_INIT       8'hff

// LBDR turn bits, Rxy: leaving through x, may turn to y at the next router
`define YNK_TURN_NE         0
`define YNK_TURN_NW         1
`define YNK_TURN_EN         2
`define YNK_TURN_ES         3
`define YNK_TURN_SE         4
`define YNK_TURN_SW         5
`define YNK_TURN_WN         6
`define YNK_TURN_WS         7

// Routing bundle of one network
`define YNK_NR_C            3:0
`define YNK_NR_R            11:4
`define YNK_NR_DRT          14:12
`define YNK_NR_W            15

// Exported router configuration, to the neighbours and the own NIs
`define YNK_RX_MEM          14:0
`define YNK_RX_DOM          29:15
`define YNK_RX_PART         33:30
`define YNK_RX_MEMBER       34
`define YNK_RX_TREE         38:35
`define YNK_RX_MRSP         53:39
`define YNK_RX_TMODE        54
`define YNK_RX_TPARENT      57:55
`define YNK_RX_TNUM         63:58
`define YNK_RX_TRANGE       111:64
`define YNK_RX_W            112

// Tree routing: per mesh port a number range, low bound below high bound
`define YNK_TNUM_W          6
`define YNK_TR_LO           5:0
`define YNK_TR_HI           11:6
`define YNK_TR_W            12

// Link and arbitration parameters, from the global registers
`define YNK_LC_ERR_THRESH   7:0
`define YNK_LC_LEAK_PERIOD  15:8
`define YNK_LC_HB_TIMEOUT   23:16
`define YNK_LC_ACK_TIMEOUT  31:24
`define YNK_LC_AGE_LIMIT    39:32
`define YNK_LC_STARVE_LIMIT 47:40
`define YNK_LC_W            48
`define YNK_HB_PERIOD       64

// Node events
`define YNK_EVT_CODE_W      4
`define YNK_EVT_DATA_W      24
`define YNK_EVT_NONE        4'd0
`define YNK_EVT_PART_DROP   4'd1
`define YNK_EVT_CONN_DROP   4'd2
`define YNK_EVT_NOPORT_DROP 4'd3
`define YNK_EVT_SINK        4'd4
`define YNK_EVT_LINK_FAIL   4'd5
`define YNK_EVT_NBR_DEAD    4'd6
`define YNK_EVT_STALE_RSP   4'd7
`define YNK_EVT_STALE_ACK   4'd8
`define YNK_EVT_TNI_TIMEOUT 4'd9
`define YNK_EVT_MSG_REJECT  4'd10
`define YNK_EVT_RECONF_ABORT 4'd11
`define YNK_EVT_TRUNCATED   4'd12
`define YNK_EVT_GRANT_RECLAIM 4'd13
`define YNK_EVT_DEST_DROP   4'd14
// event data: class, port, source tile, destination tile, detail
`define YNK_ED_CLS          2:0
`define YNK_ED_PORT         5:3
`define YNK_ED_SRC          11:6
`define YNK_ED_DST          17:12
`define YNK_ED_DETAIL       23:18

// Header payload of memory packets
`define YNK_HM_OP           3:0
`define YNK_HM_DEVICE       4
`define YNK_HM_WRITE        5
`define YNK_HM_TAG          11:6
`define YNK_HM_GEN          15:12
`define YNK_HM_EPOCH        19:16
`define YNK_HM_RESP         21:20
`define YNK_HM_LAST         22
`define YNK_HM_GRANTED      23
`define YNK_HM_SIZE         26:24
`define YNK_HM_BURST        28:27
`define YNK_HM_LEN          39:32
`define YNK_HM_CACHE        43:40
`define YNK_HM_PROT         46:44
`define YNK_HM_QOS          50:47
`define YNK_HM_LOCK         51
`define YNK_HM_REGION       55:52
`define YNK_HM_STAMP        63:56
`define YNK_HM_ADDR         127:64
`define YNK_HM_STRB         191:128
`define YNK_HM_W            192
`define YNK_OP_RD           4'd0
`define YNK_OP_WR           4'd1
`define YNK_OP_RDATA        4'd2
`define YNK_OP_WACK         4'd3
`define YNK_OP_RETRY        4'd4
`define YNK_OP_GRANT        4'd5

// Injection stamp of M_REQ heads, in ticks of 128 network cycles
`define YNK_STAMP_W         8
`define YNK_STAMP_LSB       56
`define YNK_TICK_SHIFT      7
`define YNK_NET_TIME_W      15
`define YNK_AGE_W           3
`define YNK_SNOOP_AGE_W     6

// Header payload of coherence packets
`define YNK_HC_OP           3:0
`define YNK_HC_BEATS        5:4
`define YNK_HC_TID          31:16
`define YNK_HC_TUSER        47:32
`define YNK_HC_TDEST        53:48
`define YNK_HC_STAMP        63:56
`define YNK_HC_KEEP0        95:64
`define YNK_HC_KEEP1        127:96
`define YNK_HC_SNP_TAG      143:128
`define YNK_HC_W            144
`define YNK_OP_MSG          4'd0
`define YNK_OP_SNOOP        4'd1
`define YNK_OP_SNOOP_ACK    4'd2

// Coherence streams
`define YNK_TID_W           16
`define YNK_TUSER_W         16
`define YNK_TUSER_ACK       15
`define YNK_TUSER_ERR       14
// snoop tag: slot, generation, reset epoch
`define YNK_STAG_SLOT       2:0
`define YNK_STAG_GEN        7:3
`define YNK_STAG_EPOCH      11:8
`define YNK_STAG_W          12
`define YNK_SNOOP_SLOTS     8

// AXI responses and bursts
`define YNK_RESP_OKAY       2'b00
`define YNK_RESP_EXOKAY     2'b01
`define YNK_RESP_SLVERR     2'b10
`define YNK_RESP_DECERR     2'b11
`define YNK_BURST_FIXED     2'b00
`define YNK_BURST_INCR      2'b01
`define YNK_BURST_WRAP      2'b10

// APB map
`define YNK_APB_ADDR_W      20
`define YNK_INIT_CYCLES     64
`define YNK_NODE_BASE       20'h10000
`define YNK_NODE_STRIDE     20'h00200
`define YNK_NODE_XNI_BASE   7'd64
`define YNK_REG_ACTIVE_BIT  6
`define YNK_REG_INDEX_W     7

// Global registers, byte offsets
`define YNK_G_ID            20'h00000
`define YNK_G_STATUS        20'h00004
`define YNK_G_RECONF_CMD    20'h00008
`define YNK_G_DRAIN_TIMEOUT 20'h0000c
`define YNK_G_IRQ_STATUS    20'h00010
`define YNK_G_IRQ_MASK      20'h00014
`define YNK_G_LOG_COUNT     20'h00018
`define YNK_G_LOG_OVERFLOW  20'h0001c
`define YNK_G_LOG_DATA      20'h00020
`define YNK_G_LOG_INFO      20'h00024
`define YNK_G_LOG_POP       20'h00028
`define YNK_G_RECONF_CYCLES 20'h0002c
`define YNK_G_FUSE_LO       20'h00030
`define YNK_G_FUSE_HI       20'h00034
`define YNK_G_TIMESTAMP     20'h00038
`define YNK_G_ID_VALUE      32'h594e4b01
`define YNK_LOG_DEPTH       32

// Router and tile NI node registers, word index
`define YNK_R_MEM_ROUTE     7'd0
`define YNK_R_DOM_ROUTE     7'd1
`define YNK_R_PART          7'd2
`define YNK_R_NODE_CTRL     7'd3
`define YNK_R_WIN_BASE_LO   7'd4
`define YNK_R_WIN_BASE_HI   7'd5
`define YNK_R_WIN_LIMIT_LO  7'd6
`define YNK_R_WIN_LIMIT_HI  7'd7
`define YNK_R_CTRL_EN       7'd8
`define YNK_R_MEMBER_LO     7'd9
`define YNK_R_MEMBER_HI     7'd10
`define YNK_R_TOKEN         7'd11
`define YNK_R_LINK_CFG      7'd12
`define YNK_R_ARB_CFG       7'd13
`define YNK_R_TIMEOUTS      7'd14
`define YNK_R_STATUS        7'd15
`define YNK_R_EVENT         7'd16
`define YNK_R_EVENT_LOST    7'd17
`define YNK_R_MRSP_ROUTE    7'd18
`define YNK_R_TREE_CTRL     7'd19
`define YNK_R_TREE_RANGE_NE 7'd20
`define YNK_R_TREE_RANGE_SW 7'd21
`define YNK_R_TREE_NUM0     7'd24
`define YNK_TREE_NUM_REGS   16

// Fields of the TREE_CTRL register
`define YNK_TC_MODE         0
`define YNK_TC_PARENT       3:1
`define YNK_TC_NUM          9:4

// Fields of the TREE_RANGE registers, first and second port
`define YNK_TRR_FIRST       11:0
`define YNK_TRR_SECOND      27:16

// TREE_NUM registers, four tiles a word, one byte each
`define YNK_TN_PER_REG      4
`define YNK_TN_STRIDE       8

// Fields of the PART register
`define YNK_PART_ID         3:0
`define YNK_PART_MEMBER     4
`define YNK_PART_TREE       8:5
`define YNK_PART_TRANSIT    9

// Target NI node registers, word index
`define YNK_X_QUOTA0        7'd0
`define YNK_X_GRANT_TIMEOUT 7'd16
`define YNK_X_STATUS        7'd17
`define YNK_X_EVENT         7'd18
`define YNK_X_EVENT_LOST    7'd19
`define YNK_X_NODE_CTRL     7'd20

// Configuration tree word, controller to nodes
`define YNK_CT_OP           1:0
`define YNK_CT_NODE         8:2
`define YNK_CT_REG          15:9
`define YNK_CT_WDATA        47:16
`define YNK_CT_W            48
`define YNK_CTOP_NONE       2'd0
`define YNK_CTOP_WRITE      2'd1
`define YNK_CTOP_READ       2'd2
`define YNK_CTOP_COMMIT     2'd3

`endif
