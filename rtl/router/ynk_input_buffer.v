// Input VC buffers
`include "ynk_defs.vh"

module ynk_input_buffer #(
    parameter FLIT_WIDTH = `YNK_FLIT_WIDTH,
    parameter VC_DEPTH   = `YNK_VC_DEPTH,
    parameter PTR_W      = (VC_DEPTH > 1) ? $clog2(VC_DEPTH) : 1
) (
    input wire clk,
    input wire rst_n,

    // Write side
    input wire [          `YNK_NUM_VC-1:0] write,
    input wire [`YNK_RF_W(FLIT_WIDTH)-1:0] s_flit,
    input wire [    `YNK_NUM_VC*PTR_W-1:0] wr_ptrs,

    // VC heads and the flit behind the pick
    input  wire [         `YNK_NUM_VC*PTR_W-1:0] rd_ptrs,
    input  wire [               `YNK_NUM_VC-1:0] has_fifo,
    input  wire [               `YNK_NUM_VC-1:0] synth,
    input  wire [               `YNK_NUM_VC-1:0] pick,
    input  wire [               `YNK_NUM_VC-1:0] deep,
    output reg  [`YNK_NUM_VC*`YNK_RF_CTRL_W-1:0] head_ctrls,
    output reg  [            `YNK_RF_CTRL_W-1:0] behind_ctrl,
    output reg                                   behind_fifo,
    output reg                                   behind_snoop,
    output wire [              `YNK_STAMP_W-1:0] mreq_stamp,
    output wire [              `YNK_STAMP_W-1:0] snoop_stamp,
    output wire [              `YNK_STAMP_W-1:0] crsp_stamp,

    // Switch traversal select, loaded in every cycle
    input  wire [       `YNK_CLS_WIDTH-1:0] st_vc_next,
    input  wire [                PTR_W-1:0] st_slot_next,
    input  wire                             st_synth_next,
    input  wire [      `YNK_PORT_WIDTH-1:0] st_la_next,
    input  wire [       `YNK_RF_CTRL_W-1:0] st_ctrl_next,
    output reg  [`YNK_RF_W(FLIT_WIDTH)-1:0] st_flit
);

  localparam NUM_VC = `YNK_NUM_VC;
  localparam RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam CTRL_W = `YNK_RF_CTRL_W;
  localparam PORT_W = `YNK_PORT_WIDTH;
  localparam CLS_W = `YNK_CLS_WIDTH;
  localparam integer LAST_INDEX = VC_DEPTH - 1;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_INDEX[PTR_W-1:0];

  // Flit storage and packet headers, no reset needed
  reg [RF_W-1:0] buf_mem[0:NUM_VC-1][0:VC_DEPTH-1];
  reg [CTRL_W-1:0] pkt_ctrl_reg[0:NUM_VC-1];

  always @(posedge clk) begin : store_flits
    integer lane;
    for (lane = 0; lane < NUM_VC; lane = lane + 1) begin
      if (write[lane]) begin
        buf_mem[lane][wr_ptrs[lane*PTR_W+:PTR_W]] <= s_flit;
        if (s_flit[`YNK_RF_HEAD]) begin
          pkt_ctrl_reg[lane] <= s_flit[CTRL_W-1:0];
        end
      end
    end
  end

  // Read the head of every VC
  // A VC that is closing shows a synthesized error tail, and an empty VC
  // shows the arriving flit.
  reg [CTRL_W-1:0] head;
  always @(*) begin : read_heads
    integer vc;
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      if (has_fifo[vc]) begin
        head = buf_mem[vc][rd_ptrs[vc*PTR_W+:PTR_W]][CTRL_W-1:0];
      end else if (synth[vc]) begin
        head = pkt_ctrl_reg[vc];
        head[`YNK_RF_HEAD] = 1'b0;
        head[`YNK_RF_TAIL] = 1'b1;
        head[`YNK_RF_ERR] = 1'b1;
      end else begin
        head = s_flit[CTRL_W-1:0];
      end
      head_ctrls[vc*CTRL_W+:CTRL_W] = head;
    end
  end

  // Read the injection stamps of the graded heads
  // The snoop VC reads at the pointer of its group, which is the head
  // whenever the head asks to acquire.
  localparam integer STAMP_AT = CTRL_W + `YNK_STAMP_LSB;
  generate
    if (FLIT_WIDTH >= `YNK_STAMP_LSB + `YNK_STAMP_W) begin : g_stamp
      assign mreq_stamp = has_fifo[`YNK_CLS_M_REQ] ?
          buf_mem[`YNK_CLS_M_REQ][rd_ptrs[`YNK_CLS_M_REQ*PTR_W+:PTR_W]][STAMP_AT+:`YNK_STAMP_W] :
          s_flit[STAMP_AT+:`YNK_STAMP_W];
      assign snoop_stamp = has_fifo[`YNK_CLS_C_SNP] ?
          buf_mem[`YNK_CLS_C_SNP][rd_ptrs[`YNK_CLS_C_SNP*PTR_W+:PTR_W]][STAMP_AT+:`YNK_STAMP_W] :
          s_flit[STAMP_AT+:`YNK_STAMP_W];
      assign crsp_stamp = has_fifo[`YNK_CLS_C_RSP] ?
          buf_mem[`YNK_CLS_C_RSP][rd_ptrs[`YNK_CLS_C_RSP*PTR_W+:PTR_W]][STAMP_AT+:`YNK_STAMP_W] :
          s_flit[STAMP_AT+:`YNK_STAMP_W];
    end else begin : g_no_stamp
      assign mreq_stamp  = {`YNK_STAMP_W{1'b0}};
      assign snoop_stamp = {`YNK_STAMP_W{1'b0}};
      assign crsp_stamp  = {`YNK_STAMP_W{1'b0}};
    end
  endgenerate

  // Select the flit behind the picked head
  // One select feeds both the registered description and the drop check.
  reg [PTR_W-1:0] rd_ptr;
  always @(*) begin : select_behind
    integer vc;
    behind_ctrl  = s_flit[CTRL_W-1:0];
    behind_fifo  = 1'b0;
    behind_snoop = pick[`YNK_CLS_C_SNP];
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      rd_ptr = rd_ptrs[vc*PTR_W+:PTR_W];
      if (pick[vc] && deep[vc]) begin
        behind_ctrl  = buf_mem[vc][(rd_ptr==LAST_SLOT)?{PTR_W{1'b0}} : rd_ptr+1'b1][CTRL_W-1:0];
        behind_fifo  = 1'b1;
        behind_snoop = vc[`YNK_CLS_WIDTH-1:0] == `YNK_CLS_C_SNP;
      end
    end
  end

  // Register the switch traversal select
  // The select loads in every cycle, not only on a grant, to keep the grant
  // off about 40 flop enables. The crossbar reads it only after a grant.
  reg [CLS_W-1:0] st_vc_reg;
  reg [PTR_W-1:0] st_slot_reg;
  reg st_synth_reg;
  reg [PORT_W-1:0] st_la_reg;
  reg [CTRL_W-1:0] st_ctrl_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      st_vc_reg <= {CLS_W{1'b0}};
      st_slot_reg <= {PTR_W{1'b0}};
      st_synth_reg <= 1'b0;
      st_la_reg <= `YNK_PORT_NONE;
      st_ctrl_reg <= {CTRL_W{1'b0}};
    end else begin
      st_vc_reg <= st_vc_next;
      st_slot_reg <= st_slot_next;
      st_synth_reg <= st_synth_next;
      st_la_reg <= st_la_next;
      st_ctrl_reg <= st_ctrl_next;
    end
  end

  // Read the granted flit in ST
  always @(*) begin
    if (st_synth_reg) begin
      st_flit = {{FLIT_WIDTH{1'b0}}, st_ctrl_reg};
    end else begin
      st_flit = buf_mem[st_vc_reg][st_slot_reg];
    end
    if (!st_flit[`YNK_RF_BCAST]) begin
      st_flit[`YNK_RF_LA_PORT] = st_la_reg;
    end
  end

endmodule
