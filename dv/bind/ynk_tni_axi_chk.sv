// Tile NI AXI side checker
`include "ynk_defs.vh"

module ynk_tni_axi_chk #(
    parameter int FLIT_WIDTH   = `YNK_FLIT_WIDTH,
    parameter int DATA_WIDTH   = `YNK_DATA_WIDTH,
    parameter int ADDR_WIDTH   = `YNK_ADDR_WIDTH,
    parameter int AXI_ID_WIDTH = `YNK_AXI_ID_WIDTH,
    parameter int TNI_ENTRIES  = `YNK_TNI_ENTRIES,
    parameter int ENTRY_W      = 6
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // AXI handshakes
    input logic                    awvalid,
    input logic                    awready,
    input logic [AXI_ID_WIDTH-1:0] awid,
    input logic [  ADDR_WIDTH-1:0] awaddr,
    input logic [             7:0] awlen,
    input logic                    wvalid,
    input logic                    wready,
    input logic [  DATA_WIDTH-1:0] wdata,
    input logic                    bvalid,
    input logic                    bready,
    input logic [AXI_ID_WIDTH-1:0] bid,
    input logic [             1:0] bresp,
    input logic                    arvalid,
    input logic                    arready,
    input logic [AXI_ID_WIDTH-1:0] arid,
    input logic [  ADDR_WIDTH-1:0] araddr,
    input logic [             7:0] arlen,
    input logic                    rvalid,
    input logic                    rready,
    input logic [AXI_ID_WIDTH-1:0] rid,
    input logic [  DATA_WIDTH-1:0] rdata,
    input logic [             1:0] rresp,
    input logic                    rlast,

    // Flit streams
    input logic                                mreq_valid,
    input logic                                mreq_ready,
    input logic [`YNK_RF_W(FLIT_WIDTH)-1:0] mreq_flit,
    input logic                                mrsp_ready,

    // Table
    input logic                   alloc_valid,
    input logic [    ENTRY_W-1:0] alloc_entry,
    input logic                   act_valid,
    input logic [            1:0] act_kind,
    input logic [    ENTRY_W-1:0] act_entry,
    input logic                   r_retire_valid,
    input logic [    ENTRY_W-1:0] r_retire_entry,
    input logic                   w_retire_valid,
    input logic [    ENTRY_W-1:0] w_retire_entry,
    input logic [TNI_ENTRIES-1:0] live_vec,

    // Intake queues
    input logic [2:0] intake_queued,
    input logic       intake_head_write,
    input logic [1:0] intake_aw_count,
    input logic [1:0] intake_ar_count
);

  localparam logic [1:0] ACT_GRANT = 2'd3;

  // Address and data channels hold until accepted
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen}));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(wdata));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && !arready |=> arvalid && $stable({arid, araddr, arlen}));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid && !bready |=> bvalid && $stable({bid, bresp}));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid && !rready |=> rvalid && $stable({rid, rdata, rresp, rlast}));
  a_mreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && !mreq_ready |=> mreq_valid && $stable(mreq_flit));

  // M_REQ packets leave whole and back to back
  a_mreq_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && mreq_ready && !mreq_flit[`YNK_RF_TAIL] |=> mreq_valid && !mreq_flit[`YNK_RF_HEAD]);
  a_mreq_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid |-> mreq_flit[`YNK_RF_CLS] == `YNK_CLS_M_REQ);

  // Nothing is accepted before start-up ends
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !awready && !wready && !arready && !mrsp_ready);

  a_closed_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !awready && !wready && !arready && !mrsp_ready && !bvalid && !rvalid);

  // RLAST is low in reset like RVALID, although the R queue storage that holds it is not reset
  a_no_last_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rlast)
  else $error("RLAST high during reset");

  // Intake order covers every queued address, and its head names a waiting one
  a_intake_order_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_queued == 3'(intake_aw_count) + 3'(intake_ar_count));
  a_intake_order_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_queued != 0 |-> (intake_head_write ? intake_aw_count != 0 : intake_ar_count != 0));

  // Entries are allocated free and retired live
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !live_vec[alloc_entry]);
  a_r_retire_live :
  assert property (@(posedge clk) disable iff (!rst_n) r_retire_valid |-> live_vec[r_retire_entry]);
  a_w_retire_live :
  assert property (@(posedge clk) disable iff (!rst_n) w_retire_valid |-> live_vec[w_retire_entry]);
  a_retire_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_retire_valid && w_retire_valid |-> r_retire_entry != w_retire_entry);

  // A response only ever updates a live entry
  a_rsp_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      act_valid && (act_kind != ACT_GRANT) |-> live_vec[act_entry]);

  // Occupancy from allocations and retirements
  int occupancy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= 0;
    end else begin
      occupancy <= occupancy + int'(alloc_valid) - int'(r_retire_valid) - int'(w_retire_valid);
    end
  end

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= TNI_ENTRIES);
  a_occupancy_live :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy == $countones(live_vec));

endmodule
