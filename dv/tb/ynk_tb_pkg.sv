// Top-level testbench classes
`include "ynk_defs.vh"

package ynk_tb_pkg;
  import ynk_model_pkg::*;

  longint ynk_tb_cycle;
  longint ynk_tb_limit = 400000;
  longint ynk_tb_ar0_cycle;
  longint ynk_tb_head_cycle[8];

  // Bus handles, filled by the harness
  virtual ynk_axi_if ynk_tile_axi_vif[64];
  virtual ynk_axi_if ynk_ctrl_axi_vif[8];
  virtual ynk_axis_if ynk_tile_tx_vif[192];
  virtual ynk_axis_if ynk_tile_rx_vif[192];
  virtual ynk_apb_if ynk_apb_vif;
  virtual ynk_ctl_if ynk_ctl_vif;

  typedef class axis_master;

  `include "ynk_scoreboard.svh"
  `include "ynk_axi_bfm.svh"
  `include "ynk_axis_bfm.svh"
  `include "ynk_env.svh"
  `include "ynk_tests.svh"
endpackage
