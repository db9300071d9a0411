// Router input unit checker
`include "ynk_defs.vh"

module ynk_router_input_chk #(
    parameter int FLIT_WIDTH = `YNK_FLIT_WIDTH,
    parameter int VC_DEPTH   = `YNK_VC_DEPTH,
    parameter int NUM_PORTS  = 5
) (
    input logic clk,
    input logic rst_n,
    input logic [`YNK_NUM_VC-1:0] write,
    input logic [`YNK_RF_W(FLIT_WIDTH)-1:0] s_flit,
    input logic pop,
    input logic [`YNK_NUM_VC-1:0] pick,
    input logic sel_synth,
    input logic sel_from_arrival,
    input logic [`YNK_NUM_VC-1:0] has_fifo,
    input logic [`YNK_NUM_VC-1:0] open_reg,
    input logic close,
    input logic [NUM_PORTS-1:0] gnt_out,
    input logic [NUM_PORTS-1:0] req_out,
    input logic cancel,
    input logic credit_valid,
    input logic [$clog2(VC_DEPTH+1)*`YNK_NUM_VC-1:0] counts,
    input logic evt_valid,
    input logic [`YNK_EVT_CODE_W-1:0] evt_code,
    input logic [`YNK_EVT_DATA_W-1:0] evt_data
);

  localparam int NUM_VC = `YNK_NUM_VC;
  localparam int COUNT_W = $clog2(VC_DEPTH + 1);

  // Flits written per VC, head to tail
  logic [NUM_VC-1:0] in_packet;
  always_ff @(posedge clk) begin
    if (!rst_n) in_packet <= '0;
    else
      for (int v = 0; v < NUM_VC; v++)
      if (close) in_packet[v] <= 1'b0;
      else if (write[v]) in_packet[v] <= !s_flit[`YNK_RF_TAIL];
  end

  for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
    wire [COUNT_W-1:0] count = counts[v*COUNT_W+:COUNT_W];
    wire real_pop = pop && pick[v] && !sel_synth;

    // FIFO never overflows or underflows
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= VC_DEPTH)
    else $error("VC %0d holds %0d flits", v, count);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        write[v] && (int'(count) == VC_DEPTH) |-> real_pop)
    else $error("VC %0d written while full", v);

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        real_pop |-> has_fifo[v] || (sel_from_arrival && write[v]))
    else $error("VC %0d popped while empty", v);

    // Packets arrive whole, never interleaved within a VC
    a_head_starts_packet :
    assert property (@(posedge clk) disable iff (!rst_n)
        write[v] && in_packet[v] |-> !s_flit[`YNK_RF_HEAD])
    else $error("VC %0d head inside a packet", v);

    a_body_inside_packet :
    assert property (@(posedge clk) disable iff (!rst_n)
        write[v] && !in_packet[v] |-> s_flit[`YNK_RF_HEAD])
    else $error("VC %0d body flit outside a packet", v);

    // A synthesized tail only closes an open packet on a closing input
    a_synth_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop && pick[v] && sel_synth |-> open_reg[v] && !has_fifo[v])
    else $error("VC %0d synthesized tail without cause", v);
  end

  // One VC per input per cycle, and grants only where requested
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick))
  else $error("more than one VC picked");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt_out & ~req_out) == '0)
  else $error("grant without request");

  a_cancel_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n) cancel |-> gnt_out == '0)
  else $error("cancelled request granted");

  // A credit goes back for each slot freed, and only then
  a_credit_on_pop :
  assert property (@(posedge clk) disable iff (!rst_n) credit_valid == (pop && !sel_synth))
  else $error("credit return does not match the pop");

  // Partition and connectivity drops carry reasons 4 and 3 in their detail
  wire [5:0] evt_detail = evt_data[`YNK_ED_DETAIL];

  a_part_drop_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && evt_code == `YNK_EVT_PART_DROP |-> evt_detail[5:3] == 3'd4)
  else $error("PART_DROP with detail %0d", evt_detail);

  a_conn_drop_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && evt_code == `YNK_EVT_CONN_DROP |-> evt_detail[5:3] == 3'd3)
  else $error("CONN_DROP with detail %0d", evt_detail);

endmodule
