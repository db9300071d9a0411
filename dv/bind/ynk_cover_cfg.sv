// Configuration cover points
`include "ynk_defs.vh"

module ynk_cover_log #(
    parameter int ENTRY_WIDTH = 59
) (
    input logic clk,
    input logic rst_n,
    input logic do_push,
    input logic overflow_pulse,
    input logic [ENTRY_WIDTH-1:0] push_entry
);

  wire [`YNK_EVT_CODE_W-1:0] code = push_entry[ENTRY_WIDTH-1-:`YNK_EVT_CODE_W];

  // Every event code reaches the log
  c_log_part_drop :
  cover property (@(posedge clk) disable iff (!rst_n) do_push && code == `YNK_EVT_PART_DROP);
  c_log_conn_drop :
  cover property (@(posedge clk) disable iff (!rst_n) do_push && code == `YNK_EVT_CONN_DROP);
  c_log_noport_drop :
  cover property (@(posedge clk) disable iff (!rst_n) do_push && code == `YNK_EVT_NOPORT_DROP);
  c_log_sink :
  cover property (@(posedge clk) disable iff (!rst_n) do_push && code == `YNK_EVT_SINK);
  c_log_link_fail :
  cover property (@(posedge clk) disable iff (!rst_n) do_push && code == `YNK_EVT_LINK_FAIL);
  c_log_nbr_dead :
  cover property (@(posedge clk) disable iff (!rst_n) do_push && code == `YNK_EVT_NBR_DEAD);
  c_log_stale_rsp :
  cover property (@(posedge clk) disable iff (!rst_n) do_push && code == `YNK_EVT_STALE_RSP);
  c_log_stale_ack :
  cover property (@(posedge clk) disable iff (!rst_n) do_push && code == `YNK_EVT_STALE_ACK);
  c_log_tni_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) do_push && code == `YNK_EVT_TNI_TIMEOUT);
  c_log_msg_reject :
  cover property (@(posedge clk) disable iff (!rst_n) do_push && code == `YNK_EVT_MSG_REJECT);
  c_log_reconf_abort :
  cover property (@(posedge clk) disable iff (!rst_n) do_push && code == `YNK_EVT_RECONF_ABORT);
  c_log_truncated :
  cover property (@(posedge clk) disable iff (!rst_n) do_push && code == `YNK_EVT_TRUNCATED);
  c_log_grant_reclaim :
  cover property (@(posedge clk) disable iff (!rst_n) do_push && code == `YNK_EVT_GRANT_RECLAIM);

  // Event refused by a full log
  c_log_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) overflow_pulse);

endmodule

module ynk_cover_reconf (
    input logic clk,
    input logic rst_n,
    input logic aborted_next,
    input logic [1:0] abort_step_next
);

  // Abort at each drain step
  c_reconf_abort_step0 :
  cover property (@(posedge clk) disable iff (!rst_n) aborted_next && abort_step_next == 2'd0);
  c_reconf_abort_step1 :
  cover property (@(posedge clk) disable iff (!rst_n) aborted_next && abort_step_next == 2'd1);
  c_reconf_abort_step2 :
  cover property (@(posedge clk) disable iff (!rst_n) aborted_next && abort_step_next == 2'd2);
  c_reconf_abort_step3 :
  cover property (@(posedge clk) disable iff (!rst_n) aborted_next && abort_step_next == 2'd3);

endmodule

module ynk_cover_node (
    input logic clk,
    input logic rst_n,
    input logic commit,
    input logic drain_exclude_reg,
    input logic [2:0] lost_add
);

  // Commit reaching a node that is drain excluded
  c_commit_drain_excluded :
  cover property (@(posedge clk) disable iff (!rst_n) commit && drain_exclude_reg);

  // Event lost while another was pending
  c_event_lost :
  cover property (@(posedge clk) disable iff (!rst_n) lost_add != 3'd0);

endmodule

bind ynk_cfg_log ynk_cover_log #(
    .ENTRY_WIDTH(ENTRY_WIDTH)
) u_cover_log (
    .clk           (clk),
    .rst_n         (rst_n),
    .do_push       (do_push),
    .overflow_pulse(overflow_pulse),
    .push_entry    (push_entry)
);

bind ynk_reconf_seq ynk_cover_reconf u_cover_reconf (
    .clk            (clk),
    .rst_n          (rst_n),
    .aborted_next   (aborted_next),
    .abort_step_next(abort_step_next)
);

bind ynk_cfg_node ynk_cover_node u_cover_node (
    .clk              (clk),
    .rst_n            (rst_n),
    .commit           (commit),
    .drain_exclude_reg(drain_exclude_reg),
    .lost_add         (lost_add)
);

bind ynk_xni_node ynk_cover_node u_cover_node (
    .clk              (clk),
    .rst_n            (rst_n),
    .commit           (commit),
    .drain_exclude_reg(drain_exclude_reg),
    .lost_add         ({1'b0, lost_add})
);
