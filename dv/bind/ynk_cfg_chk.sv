// Partition controller checker
`include "ynk_defs.vh"

module ynk_cfg_chk (
    input logic clk,
    input logic rst_n,

    // APB
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [19:0] paddr,
    input logic [31:0] pwdata,
    input logic        pready,
    input logic        pslverr,
    input logic        init_done,
    input logic [ 6:0] init_count,
    input logic [ 1:0] init_step,

    // Tree and sequencer
    input logic                   grant_init,
    input logic                   commit_grant,
    input logic                   grant_apb,
    input logic                   grant_evt,
    input logic                   grant_isolate,
    input logic                   tree_busy,
    input logic                   rd_valid,
    input logic                   seq_busy,
    input logic [`YNK_NUM_VC-1:0] stop,
    input logic [            5:0] log_count
);

  localparam logic [1:0] IN_DONE = 2'd3;

  // Access phase held until PREADY
  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(paddr) && $stable(pwrite) &&
      $stable(pwdata));
  a_apb_ready_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);
  a_apb_error_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);
  a_apb_init_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !pready);

  // Start-up after exactly the stated number of cycles, masks already broadcast
  a_init_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $rose(init_done) |-> init_count == `YNK_INIT_CYCLES);
  a_init_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> init_step == IN_DONE);

  // One tree word at a time, answers only when one is outstanding
  a_tree_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({grant_init, commit_grant, grant_apb, grant_evt, grant_isolate}));
  a_tree_answer :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> tree_busy);

  // Stop bits only accumulate during a sequence, and every class is stopped at commit
  a_stop_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_busy |-> stop == '0);
  a_stop_grow :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(seq_busy) && stop != '0 |-> (stop & $past(stop)) == $past(stop));
  a_commit_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) commit_grant |-> &stop);

  // Fault log bound
  a_log_bound :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= `YNK_LOG_DEPTH);

endmodule
