// Tile NI eject buffers
`include "ynk_defs.vh"

module ynk_tni_eject #(
    parameter FLIT_WIDTH = `YNK_FLIT_WIDTH,
    parameter VC_DEPTH = `YNK_VC_DEPTH,
    parameter [`YNK_NUM_VC-1:0] BUFFERED = {`YNK_NUM_VC{1'b1}}
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire                                         drain_exclude,
    input  wire                                         s_rtr_valid,
    input  wire [            `YNK_RF_W(FLIT_WIDTH)-1:0] s_rtr_flit,
    output wire [                      `YNK_NUM_VC-1:0] m_rtr_credit,
    output wire [                      `YNK_NUM_VC-1:0] m_valid,
    input  wire [                      `YNK_NUM_VC-1:0] m_ready,
    output wire [`YNK_NUM_VC*`YNK_RF_W(FLIT_WIDTH)-1:0] m_flit,
    output wire [                      `YNK_NUM_VC-1:0] m_cut
);

  localparam RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam NUM_VC = `YNK_NUM_VC;
  localparam PTR_W = (VC_DEPTH > 1) ? $clog2(VC_DEPTH) : 1;
  localparam COUNT_W = $clog2(VC_DEPTH + 1);
  localparam integer VC_LAST = VC_DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = VC_LAST[PTR_W-1:0];
  localparam [COUNT_W-1:0] COUNT_FULL = VC_DEPTH[COUNT_W-1:0];

  wire unused_ready = ^(m_ready & ~BUFFERED);

  // Delay drain exclude by the router's grant-to-NI latency. The router sinks every flit it
  // grants toward the L port while excluded, so in a cycle with exclude_late set no flit
  // arrives, and a packet still open here has lost the rest of its flits.
  reg  exclude_mid_reg;
  reg  exclude_late_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      exclude_mid_reg  <= 1'b0;
      exclude_late_reg <= 1'b0;
    end else begin
      exclude_mid_reg  <= drain_exclude;
      exclude_late_reg <= exclude_mid_reg;
    end
  end

  genvar vc;
  generate
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin : g_vc
      localparam [`YNK_CLS_WIDTH-1:0] CLASS_CODE = vc;

      if (!BUFFERED[vc]) begin : g_sink
        reg credit_reg;

        // Drop flits of a class this NI never receives and return the credit
        always @(posedge clk) begin
          if (!rst_n) begin
            credit_reg <= 1'b0;
          end else begin
            credit_reg <= s_rtr_valid && (s_rtr_flit[`YNK_RF_CLS] == CLASS_CODE);
          end
        end

        assign m_valid[vc] = 1'b0;
        assign m_flit[vc*RF_W+:RF_W] = {RF_W{1'b0}};
        assign m_rtr_credit[vc] = credit_reg;
        assign m_cut[vc] = 1'b0;
      end else begin : g_fifo

        reg  [   RF_W-1:0] mem_reg    [0:VC_DEPTH-1];
        reg  [  PTR_W-1:0] wr_ptr_reg;
        reg  [  PTR_W-1:0] rd_ptr_reg;
        reg  [COUNT_W-1:0] count_reg;
        reg                credit_reg;
        reg                open_reg;

        wire               push;
        wire               pop;
        wire               cut;
        wire               cut_held;
        wire [  PTR_W-1:0] last_ptr;

        // Push arriving flits of this class
        assign push = s_rtr_valid && (s_rtr_flit[`YNK_RF_CLS] == CLASS_CODE) &&
          (count_reg != COUNT_FULL);
        assign pop = m_valid[vc] && m_ready[vc];

        // Find a packet cut short by drain exclude
        assign cut = exclude_late_reg && open_reg;
        assign cut_held = cut && !((count_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1}) && pop);
        assign last_ptr = (wr_ptr_reg == {PTR_W{1'b0}}) ? PTR_LAST : wr_ptr_reg - 1'b1;

        always @(posedge clk) begin
          if (!rst_n) begin
            open_reg <= 1'b0;
          end else if (push) begin
            open_reg <= !s_rtr_flit[`YNK_RF_TAIL];
          end else if (cut) begin
            open_reg <= 1'b0;
          end
        end

        // Store flits, and turn the last one held of a cut packet into an error tail
        always @(posedge clk) begin
          if (push) begin
            mem_reg[wr_ptr_reg] <= s_rtr_flit;
          end
          if (cut_held && (count_reg != {COUNT_W{1'b0}})) begin
            mem_reg[last_ptr][`YNK_RF_TAIL] <= 1'b1;
            mem_reg[last_ptr][`YNK_RF_ERR]  <= 1'b1;
          end
        end

        // Advance pointers and fill level
        always @(posedge clk) begin
          if (!rst_n) begin
            wr_ptr_reg <= {PTR_W{1'b0}};
            rd_ptr_reg <= {PTR_W{1'b0}};
            count_reg  <= {COUNT_W{1'b0}};
          end else begin
            if (push) begin
              wr_ptr_reg <= (wr_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
            end
            if (pop) begin
              rd_ptr_reg <= (rd_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
            end
            count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
          end
        end

        // Return one credit per flit popped
        always @(posedge clk) begin
          if (!rst_n) begin
            credit_reg <= 1'b0;
          end else begin
            credit_reg <= pop;
          end
        end

        assign m_valid[vc] = count_reg != {COUNT_W{1'b0}};
        assign m_flit[vc*RF_W+:RF_W] = mem_reg[rd_ptr_reg];
        assign m_rtr_credit[vc] = credit_reg;

        // Ask the reader to close a cut packet whose flits it has all taken
        assign m_cut[vc] = cut && !(cut_held && (count_reg != {COUNT_W{1'b0}}));
      end
    end
  endgenerate

endmodule
