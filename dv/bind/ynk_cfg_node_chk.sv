// Configuration node checker
`include "ynk_defs.vh"

module ynk_cfg_node_chk (
    input logic clk,
    input logic rst_n,

    // Event record
    input logic                       rd_event,
    input logic                       evt_take,
    input logic                       evt_valid,
    input logic [`YNK_EVT_CODE_W-1:0] evt_code,
    input logic [`YNK_EVT_DATA_W-1:0] evt_data,

    // Reset epoch
    input logic [3:0] epoch
);

  // An empty record reads 0, and a read that meets no new record empties it
  a_event_empty_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !evt_valid |-> evt_code == `YNK_EVT_NONE && evt_data == '0);
  a_event_read_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_event && !evt_take |=> !evt_valid && evt_code == `YNK_EVT_NONE && evt_data == '0);

  // Leaving rst_n is not a tile NI reset
  a_epoch_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !$past(rst_n) |=> epoch == 4'd0);

endmodule
