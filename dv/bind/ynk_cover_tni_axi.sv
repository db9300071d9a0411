// Tile NI AXI side cover points
`include "ynk_defs.vh"

module ynk_cover_intake (
    input logic clk,
    input logic rst_n,
    input logic take,
    input logic [1:0] cmd_burst,
    input logic size_bad,
    input logic type_bad,
    input logic wrap_len_ok,
    input logic wrap_aligned,
    input logic fixed_bad,
    input logic page_cross,
    input logic illegal,
    input logic outside,
    input logic ctrl_off,
    input logic wrap_small,
    input logic split_at_wrap
);

  wire is_wrap = cmd_burst == `YNK_BURST_WRAP;

  // Each burst rule refusing a burst
  c_axi_size_too_large :
  cover property (@(posedge clk) disable iff (!rst_n) take && size_bad);
  c_axi_reserved_burst :
  cover property (@(posedge clk) disable iff (!rst_n) take && type_bad);
  c_axi_wrap_bad_len :
  cover property (@(posedge clk) disable iff (!rst_n) take && is_wrap && !wrap_len_ok);
  c_axi_wrap_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n) take && is_wrap && !wrap_aligned);
  c_axi_fixed_too_long :
  cover property (@(posedge clk) disable iff (!rst_n) take && fixed_bad);
  c_axi_incr_4k_cross :
  cover property (@(posedge clk) disable iff (!rst_n) take && page_cross && cmd_burst == `YNK_BURST_INCR);
  c_axi_outside_window :
  cover property (@(posedge clk) disable iff (!rst_n) take && !illegal && outside);
  c_axi_ctrl_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) take && !illegal && !outside && ctrl_off);

  // Wrap inside one line that splits at its wrap point
  c_axi_wrap_split_in_line :
  cover property (@(posedge clk) disable iff (!rst_n) take && !illegal && wrap_small && split_at_wrap);

endmodule

module ynk_cover_inject (
    input logic clk,
    input logic rst_n,
    input logic drop_next,
    input logic load,
    input logic sel_granted,
    input logic held_by_bucket
);

  // Held request failing the window at injection
  c_tni_resend_window_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) drop_next);

  // Resend that uses a grant
  c_tni_grant_resend :
  cover property (@(posedge clk) disable iff (!rst_n) load && sel_granted);

  // Memory request held by an empty token bucket
  c_tni_token_held :
  cover property (@(posedge clk) disable iff (!rst_n) held_by_bucket);

endmodule

module ynk_cover_rsp (
    input logic clk,
    input logic rst_n,
    input logic head_valid,
    input logic retry,
    input logic stale_valid,
    input logic epoch_ok
);

  // Retry for a live entry
  c_tni_retry :
  cover property (@(posedge clk) disable iff (!rst_n) head_valid && retry && !stale_valid);

  // Stale responses, by epoch and by tag generation
  c_tni_stale_epoch :
  cover property (@(posedge clk) disable iff (!rst_n) head_valid && stale_valid && !epoch_ok);
  c_tni_stale_generation :
  cover property (@(posedge clk) disable iff (!rst_n) head_valid && stale_valid && epoch_ok);

endmodule

bind ynk_tni_axi_intake ynk_cover_intake u_cover_intake (
    .clk          (clk),
    .rst_n        (rst_n),
    .take         (take),
    .cmd_burst    (cmd_burst),
    .size_bad     (size_bad),
    .type_bad     (type_bad),
    .wrap_len_ok  (wrap_len_ok),
    .wrap_aligned (page_offset == aligned_offset),
    .fixed_bad    (fixed_bad),
    .page_cross   (page_cross),
    .illegal      (illegal),
    .outside      (outside),
    .ctrl_off     (ctrl_off),
    .wrap_small   (wrap_small),
    .split_at_wrap(to_wrap_beats < total_beats)
);

bind ynk_tni_axi_inject ynk_cover_inject u_cover_inject (
    .clk           (clk),
    .rst_n         (rst_n),
    .drop_next     (drop_next),
    .load          (load),
    .sel_granted   (sel_granted),
    .held_by_bucket(((next_valid_reg && can_load) || direct_open) && window_ok && !allow)
);

bind ynk_tni_axi_rsp ynk_cover_rsp u_cover_rsp (
    .clk        (clk),
    .rst_n      (rst_n),
    .head_valid (head_valid),
    .retry      (op == `YNK_OP_RETRY),
    .stale_valid(stale_valid),
    .epoch_ok   (epoch == cfg_epoch)
);
