// Router output unit
`include "ynk_defs.vh"

module ynk_output_unit #(
    parameter VC_DEPTH  = `YNK_VC_DEPTH,
    parameter NUM_PORTS = 5,
    parameter OUT_PORT  = 0
) (
    input wire clk,
    input wire rst_n,

    // Counted grants to this output and the granted flits
    input wire [               NUM_PORTS-1:0] gnt,
    input wire [NUM_PORTS*`YNK_CLS_WIDTH-1:0] in_cls,
    input wire [               NUM_PORTS-1:0] in_head,
    input wire [               NUM_PORTS-1:0] in_tail,
    input wire [               NUM_PORTS-1:0] acq_here,

    // Downstream state
    input wire [`YNK_NUM_VC*`YNK_SB_CREDIT_CW-1:0] credit_ret,
    input wire [                   `YNK_SEQ_W-1:0] tx_free,
    input wire                                     sink,
    input wire                                     reload,

    // State for the allocator
    output wire [`YNK_NUM_VC-1:0] credit_ok,
    output wire [`YNK_NUM_VC-1:0] pkt_ok,
    output wire [`YNK_NUM_VC-1:0] vc_free,
    output wire                   tx_ok,

    // Switch traversal
    output reg                    st_valid,
    output reg  [  NUM_PORTS-1:0] st_sel,
    output reg                    st_sink,
    output wire [`YNK_NUM_VC-1:0] cls_busy,

    // Sink events
    output reg                       evt_valid,
    output reg [`YNK_EVT_CODE_W-1:0] evt_code,
    output reg [`YNK_EVT_DATA_W-1:0] evt_data
);

  localparam NP = NUM_PORTS;
  localparam NUM_VC = `YNK_NUM_VC;
  localparam CLS_W = `YNK_CLS_WIDTH;
  localparam CW = `YNK_SB_CREDIT_CW;
  localparam COUNT_W = $clog2(VC_DEPTH + 1);
  localparam PORT_W = `YNK_PORT_WIDTH;
  localparam integer DEPTH_INT = VC_DEPTH;
  localparam integer PKT_INT = (`YNK_MAX_PKT_FLITS < VC_DEPTH) ? `YNK_MAX_PKT_FLITS : VC_DEPTH;
  localparam [COUNT_W-1:0] FULL = DEPTH_INT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] PKT_CREDITS = PKT_INT[COUNT_W-1:0];
  localparam integer OUT_PORT_INT = OUT_PORT;
  localparam SUM_W = ((COUNT_W > CW) ? COUNT_W : CW) + 1;
  localparam [PORT_W-1:0] OUT_PORT_CODE = OUT_PORT_INT[PORT_W-1:0];

  // Credit counters and VC owners
  reg [COUNT_W-1:0] credit_reg[0:NUM_VC-1];
  reg [NUM_VC-1:0] owner_valid_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // owner is read by the bound checker
  reg [PORT_W-1:0] owner_reg[0:NUM_VC-1];
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode the granted flit
  reg [CLS_W-1:0] gnt_cls;
  reg gnt_head;
  reg gnt_tail;
  reg [PORT_W-1:0] gnt_port;
  always @(*) begin : decode_granted
    integer input_port;
    gnt_cls  = {CLS_W{1'b0}};
    gnt_head = 1'b0;
    gnt_tail = 1'b0;
    gnt_port = {PORT_W{1'b0}};
    for (input_port = 0; input_port < NP; input_port = input_port + 1) begin
      if (gnt[input_port]) begin
        gnt_cls  = in_cls[input_port*CLS_W+:CLS_W];
        gnt_head = in_head[input_port];
        gnt_tail = in_tail[input_port];
        gnt_port = input_port[PORT_W-1:0];
      end
    end
  end

  wire granted = |gnt;

  // Decode broadcast acquisition of the snoop VC
  reg acq_any;
  reg [PORT_W-1:0] acq_port;
  always @(*) begin : decode_broadcast
    integer input_port;
    acq_any  = 1'b0;
    acq_port = {PORT_W{1'b0}};
    for (input_port = 0; input_port < NP; input_port = input_port + 1) begin
      if (acq_here[input_port]) begin
        acq_any  = 1'b1;
        acq_port = input_port[PORT_W-1:0];
      end
    end
  end

  // Add returned credits, then subtract the grant
  // Both sums are formed ahead of the grant, which only picks one of them.
  // The carry is dropped because a count never passes VC_DEPTH.
  reg [NUM_VC-1:0] take;
  always @(*) begin : decode_taken
    integer vc;
    integer input_port;
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      take[vc] = 1'b0;
      for (input_port = 0; input_port < NP; input_port = input_port + 1) begin
        if (gnt[input_port] && (in_cls[input_port*CLS_W+:CLS_W] == vc[CLS_W-1:0])) begin
          take[vc] = 1'b1;
        end
      end
    end
  end

  // Keep sinking a VC until the packet that owned it at sink start has gone
  reg  [NUM_VC-1:0] hold_reg;
  reg  [NUM_VC-1:0] hold_next;
  wire [NUM_VC-1:0] vc_sink = {NUM_VC{sink}} | hold_reg;
  always @(*) begin : hold_next_calc
    integer vc;
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      if (take[vc] && gnt_tail) begin
        hold_next[vc] = 1'b0;
      end else if ((take[vc] && gnt_head) || (acq_any && (vc[CLS_W-1:0] == `YNK_CLS_C_SNP))) begin
        hold_next[vc] = vc_sink[vc];
      end else begin
        hold_next[vc] = vc_sink[vc] && owner_valid_reg[vc];
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // carry bits, see above
  reg [  SUM_W-1:0] credit_keep;
  reg [  SUM_W-1:0] credit_less;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [COUNT_W-1:0] credit_next [0:NUM_VC-1];
  always @(*) begin : credit_next_calc
    integer vc;
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      credit_keep = {{(SUM_W - COUNT_W) {1'b0}}, credit_reg[vc]} +
          {{(SUM_W - CW) {1'b0}}, credit_ret[vc*CW+:CW]};
      credit_less = credit_keep - 1'b1;
      if (reload) begin
        credit_next[vc] = FULL;
      end else if (take[vc] && !vc_sink[vc]) begin
        credit_next[vc] = credit_less[COUNT_W-1:0];
      end else begin
        credit_next[vc] = credit_keep[COUNT_W-1:0];
      end
    end
  end

  // Update counters and owners
  always @(posedge clk) begin : update_counters
    integer vc;
    if (!rst_n) begin
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        credit_reg[vc] <= FULL;
        owner_reg[vc]  <= {PORT_W{1'b0}};
      end
      owner_valid_reg <= {NUM_VC{1'b0}};
      hold_reg <= {NUM_VC{1'b0}};
    end else begin
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        credit_reg[vc] <= credit_next[vc];
      end
      hold_reg <= hold_next;

      if (acq_any) begin
        owner_valid_reg[`YNK_CLS_C_SNP] <= 1'b1;
        owner_reg[`YNK_CLS_C_SNP] <= acq_port;
      end
      if (granted) begin
        if (gnt_tail) begin
          owner_valid_reg[gnt_cls] <= 1'b0;
        end else if (gnt_head) begin
          owner_valid_reg[gnt_cls] <= 1'b1;
          owner_reg[gnt_cls] <= gnt_port;
        end
      end
    end
  end

  // Export state to the allocator
  genvar lane;
  generate
    for (lane = 0; lane < NUM_VC; lane = lane + 1) begin : g_state
      assign credit_ok[lane] = sink || (credit_reg[lane] != {COUNT_W{1'b0}});
      assign pkt_ok[lane] = sink || (credit_reg[lane] >= PKT_CREDITS);
      assign vc_free[lane] = !owner_valid_reg[lane];
    end
  endgenerate

  // One retry entry is already spoken for by the flit in ST
  assign tx_ok = sink || (tx_free > {{(`YNK_SEQ_W - 1) {1'b0}}, st_valid});

  // Register the ST select
  reg [CLS_W-1:0] st_cls;
  always @(posedge clk) begin
    if (!rst_n) begin
      st_valid <= 1'b0;
      st_sel   <= {NP{1'b0}};
      st_sink  <= 1'b0;
      st_cls   <= {CLS_W{1'b0}};
    end else begin
      st_valid <= granted;
      st_sel   <= gnt;
      st_sink  <= sink || (|(take & hold_reg));
      st_cls   <= gnt_cls;
    end
  end

  generate
    for (lane = 0; lane < NUM_VC; lane = lane + 1) begin : g_busy
      assign cls_busy[lane] = st_valid && (st_cls == lane);
    end
  endgenerate

  // Log each packet head that goes into the sink
  always @(posedge clk) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
      evt_code  <= `YNK_EVT_NONE;
      evt_data  <= {`YNK_EVT_DATA_W{1'b0}};
    end else begin
      evt_valid <= granted && sink && gnt_head;
      evt_code  <= (OUT_PORT_INT >= `YNK_NUM_MESH_PORTS) ? `YNK_EVT_SINK : `YNK_EVT_CONN_DROP;
      evt_data  <= {{(`YNK_EVT_DATA_W - PORT_W - CLS_W) {1'b0}}, OUT_PORT_CODE, gnt_cls};
    end
  end

endmodule
