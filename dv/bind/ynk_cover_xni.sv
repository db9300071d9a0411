// Target NI cover points
`include "ynk_defs.vh"

module ynk_cover_xni (
    input logic clk,
    input logic rst_n,
    input logic ni_reset,
    input logic s_rtr_valid,
    input logic decide,
    input logic accept,
    input logic refuse,
    input logic accept_grant,
    input logic hdr_granted,
    input logic use_hit,
    input logic [3:0] hdr_part,
    input logic at_quota,
    input logic under_reservation
);

  // Partition most recently refused at its quota
  logic refused_valid_reg;
  logic [3:0] refused_part_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || ni_reset) begin
      refused_valid_reg <= 1'b0;
      refused_part_reg  <= 4'd0;
    end else if (refuse && at_quota) begin
      refused_valid_reg <= 1'b1;
      refused_part_reg  <= hdr_part;
    end
  end

  // Retry and grant outcomes
  c_xni_retry :
  cover property (@(posedge clk) disable iff (ni_reset) refuse);
  c_xni_grant_used :
  cover property (@(posedge clk) disable iff (ni_reset) accept && accept_grant);
  c_xni_granted_without_reservation :
  cover property (@(posedge clk) disable iff (ni_reset) decide && hdr_granted && !use_hit);

  // One partition refused at its quota, another admitted under its reservation
  c_xni_quota_refused_reserved_accepted :
  cover property (@(posedge clk) disable iff (ni_reset)
      accept && !accept_grant && under_reservation && refused_valid_reg && (hdr_part != refused_part_reg));

  // Request flit in the first slot after the target NI reset ends. The router
  // output register adds a cycle, so the second cycle counts too.
  c_xni_first_after_ctrl_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
      !ni_reset && ($past(ni_reset) || $past(ni_reset, 2)) && s_rtr_valid);

endmodule

module ynk_cover_xni_grant (
    input logic clk,
    input logic rst_n,
    input logic reclaim_valid
);

  // Unused grant taken back
  c_xni_grant_reclaimed :
  cover property (@(posedge clk) disable iff (!rst_n) reclaim_valid);

endmodule

bind ynk_target_ni ynk_cover_xni u_cover_xni (
    .clk              (clk),
    .rst_n            (rst_n),
    .ni_reset         (ni_reset),
    .s_rtr_valid      (s_rtr_valid),
    .decide           (decide),
    .accept           (accept),
    .refuse           (refuse),
    .accept_grant     (accept_grant),
    .hdr_granted      (hdr_granted_reg),
    .use_hit          (use_hit),
    .hdr_part         (hdr_part_reg),
    .at_quota         (count_reg[hdr_part_reg] >= cfg_quota[hdr_part_reg*16+:COUNT_WIDTH]),
    .under_reservation(count_reg[hdr_part_reg] < cfg_quota[hdr_part_reg*16+8+:COUNT_WIDTH])
);

bind ynk_xni_grant ynk_cover_xni_grant u_cover_xni_grant (
    .clk          (clk),
    .rst_n        (rst_n),
    .reclaim_valid(reclaim_valid)
);
