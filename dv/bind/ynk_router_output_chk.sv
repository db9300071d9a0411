// Router output unit checker
`include "ynk_defs.vh"

module ynk_router_output_chk #(
    parameter int VC_DEPTH  = `YNK_VC_DEPTH,
    parameter int NUM_PORTS = 5
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] gnt,
    input logic [NUM_PORTS-1:0] acq_here,
    input logic granted,
    input logic gnt_head,
    input logic gnt_tail,
    input logic [`YNK_CLS_WIDTH-1:0] gnt_cls,
    input logic [`YNK_PORT_WIDTH-1:0] gnt_port,
    input logic [`YNK_NUM_VC-1:0] owner_valid,
    input logic [`YNK_PORT_WIDTH*`YNK_NUM_VC-1:0] owners,
    input logic [$clog2(VC_DEPTH+1)*`YNK_NUM_VC-1:0] credits,
    input logic sink,
    input logic [`YNK_SEQ_W-1:0] tx_free,
    input logic st_valid,
    input logic [NUM_PORTS-1:0] st_sel
);

  localparam int NUM_VC = `YNK_NUM_VC;
  localparam int COUNT_W = $clog2(VC_DEPTH + 1);
  localparam int PORT_W = `YNK_PORT_WIDTH;

  wire [COUNT_W-1:0] gnt_credit = credits[gnt_cls*COUNT_W+:COUNT_W];
  wire gnt_owned = owner_valid[gnt_cls];
  wire [PORT_W-1:0] gnt_owner = owners[gnt_cls*PORT_W+:PORT_W];

  // One grant per output per cycle
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt))
  else $error("output granted twice: %b", gnt);

  a_one_acquirer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(acq_here))
  else $error("two broadcasts acquired one output");

  // Credits never above buffer space, never spent without one
  for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
    a_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) int'(credits[v*COUNT_W+:COUNT_W]) <= VC_DEPTH)
    else $error("VC %0d credit count %0d", v, credits[v*COUNT_W+:COUNT_W]);
  end

  a_credit_spent :
  assert property (@(posedge clk) disable iff (!rst_n) granted && !sink |-> gnt_credit != '0)
  else $error("flit granted without a credit");

  // Retry buffer entry for the grant and for the flit in ST
  a_retry_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted && !sink |-> tx_free > {3'b000, st_valid})
  else $error("flit granted without a retry entry");

  // Exclusive ownership of the output VC
  a_unicast_head_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted && gnt_head && (gnt_cls != `YNK_CLS_C_SNP) |-> !gnt_owned)
  else $error("head granted onto an owned VC");

  a_body_from_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted && !gnt_head |-> gnt_owned && (gnt_owner == gnt_port))
  else $error("body flit from a port that does not own the VC");

  a_snoop_acquired :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted && gnt_head && (gnt_cls == `YNK_CLS_C_SNP) |->
      (gnt_owned && (gnt_owner == gnt_port)) || acq_here[gnt_port])
  else $error("snoop copy without the acquired VC");

  // A broadcast takes a port only with credits for a whole packet
  localparam int PKT = (`YNK_MAX_PKT_FLITS < VC_DEPTH) ? `YNK_MAX_PKT_FLITS : VC_DEPTH;

  a_snoop_whole_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|acq_here) && !sink |-> int'(credits[`YNK_CLS_C_SNP*COUNT_W+:COUNT_W]) >= PKT)
  else $error("broadcast acquired without credits for a whole packet");

  // A granted flit is in ST the next cycle
  a_grant_departs :
  assert property (@(posedge clk) disable iff (!rst_n) granted |=> st_valid && (st_sel == $past(
      gnt
  )))
  else $error("granted flit did not reach ST");

endmodule
