// Tile NI injection
`include "ynk_defs.vh"

module ynk_tni_inject #(
    parameter FLIT_WIDTH = `YNK_FLIT_WIDTH,
    parameter VC_DEPTH   = `YNK_VC_DEPTH
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire [                      `YNK_NUM_VC-1:0] cfg_stop,
    input  wire                                         rtr_rx_empty,
    input  wire [                      `YNK_NUM_VC-1:0] s_valid,
    output wire [                      `YNK_NUM_VC-1:0] s_ready,
    input  wire [`YNK_NUM_VC*`YNK_RF_W(FLIT_WIDTH)-1:0] s_flit,
    output wire                                         m_rtr_valid,
    output wire [            `YNK_RF_W(FLIT_WIDTH)-1:0] m_rtr_flit,
    output wire [                        `YNK_NQ_W-1:0] m_rtr_req,
    input  wire [                      `YNK_NUM_VC-1:0] s_rtr_credit,
    output wire [                      `YNK_NUM_VC-1:0] busy
);

  localparam RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam NUM_VC = `YNK_NUM_VC;
  localparam CREDIT_W = $clog2(VC_DEPTH + 1);
  localparam [CREDIT_W-1:0] CREDIT_FULL = VC_DEPTH[CREDIT_W-1:0];

  reg                       reload_wait_reg;
  reg  [        NUM_VC-1:0] open_reg;
  reg                       out_valid_reg;
  reg  [`YNK_RF_CTRL_W-1:0] out_ctrl_reg;
  reg  [    FLIT_WIDTH-1:0] out_payload_reg;
  reg  [     `YNK_NQ_W-1:0] out_req_reg;
  reg  [          RF_W-1:0] grant_flit;

  wire [        NUM_VC-1:0] has_credit;
  wire [        NUM_VC-1:0] eligible;
  wire [        NUM_VC-1:0] grant;

  wire                      grant_head;
  wire                      grant_tail;
  wire [        NUM_VC-1:0] out_class_onehot;

  // Count credits per class
  genvar vc;
  generate
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin : g_credit
      reg [CREDIT_W-1:0] credit_reg;
      reg [CREDIT_W-1:0] credit_next;

      always @(*) begin
        if (reload_wait_reg) begin
          credit_next = rtr_rx_empty ? CREDIT_FULL : {CREDIT_W{1'b0}};
        end else begin
          credit_next = credit_reg + {{(CREDIT_W - 1) {1'b0}}, s_rtr_credit[vc]} -
              {{(CREDIT_W - 1) {1'b0}}, grant[vc]};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          credit_reg <= {CREDIT_W{1'b0}};
        end else begin
          credit_reg <= credit_next;
        end
      end

      assign has_credit[vc] = credit_reg != {CREDIT_W{1'b0}};
    end
  endgenerate

  // Credits returned before the router input drains belong to flits sent
  // before the reset, so they are ignored and the counters load full instead.
  always @(posedge clk) begin
    if (!rst_n) begin
      reload_wait_reg <= 1'b1;
    end else if (rtr_rx_empty) begin
      reload_wait_reg <= 1'b0;
    end
  end

  // Qualify each class
  assign eligible = s_valid & has_credit & (open_reg | ~cfg_stop);

  // Interleave classes flit by flit
  ynk_rr_arb #(
      .NUM_REQ(NUM_VC)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eligible),
      .advance(1'b1),
      .gnt    (grant)
  );

  assign s_ready = grant;

  // Select the granted flit
  integer i;
  always @(*) begin
    grant_flit = {RF_W{1'b0}};
    for (i = 0; i < NUM_VC; i = i + 1) begin
      grant_flit = grant_flit | ({RF_W{grant[i]}} & s_flit[i*RF_W+:RF_W]);
    end
  end

  assign grant_head = grant_flit[`YNK_RF_HEAD];
  assign grant_tail = grant_flit[`YNK_RF_TAIL];

  // Track packets open per class
  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= {NUM_VC{1'b0}};
    end else if (|grant) begin
      if (grant_tail) begin
        open_reg <= open_reg & ~grant;
      end else if (grant_head) begin
        open_reg <= open_reg | grant;
      end
    end
  end

  // Build the router's request bundle beside the flit
  reg [`YNK_NQ_W-1:0] grant_req;
  always @(*) begin
    grant_req = {`YNK_NQ_W{1'b0}};
    grant_req[`YNK_NQ_CLS] = grant;
    grant_req[`YNK_NQ_PORT] = 6'd1 << grant_flit[`YNK_RF_LA_PORT];
    grant_req[`YNK_NQ_HEAD] = grant_head;
    grant_req[`YNK_NQ_TAIL] = grant_tail;
    grant_req[`YNK_NQ_BCAST] = grant_flit[`YNK_RF_BCAST];
  end

  // Output register into the router's SA stage
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_ctrl_reg  <= {`YNK_RF_CTRL_W{1'b0}};
      out_req_reg   <= {`YNK_NQ_W{1'b0}};
    end else begin
      out_valid_reg <= |grant;
      out_req_reg   <= grant_req;
      if (|grant) begin
        out_ctrl_reg <= grant_flit[`YNK_RF_CTRL_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (|grant) begin
      out_payload_reg <= grant_flit[RF_W-1:`YNK_RF_CTRL_W];
    end
  end

  // The router masks this port with its own copy of the NI reset, so the
  // valid leaves straight from the flop.
  assign m_rtr_valid = out_valid_reg;
  assign m_rtr_flit  = {out_payload_reg, out_ctrl_reg};
  assign m_rtr_req   = out_req_reg;

  // Report classes still in flight
  generate
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin : g_busy
      localparam [`YNK_CLS_WIDTH-1:0] CLASS_CODE = vc;
      assign out_class_onehot[vc] = out_valid_reg && (out_ctrl_reg[`YNK_RF_CLS] == CLASS_CODE);
    end
  endgenerate

  assign busy = open_reg | out_class_onehot;

endmodule
