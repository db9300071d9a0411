// Top-level testbench classes
`include "ynk_defs.vh"

package ynk_tb_pkg;
  import ynk_model_pkg::*;

  longint ynk_tb_cycle;
  longint ynk_tb_limit = 400000;
  longint ynk_tb_ar0_cycle;
  longint ynk_tb_head_cycle[8];

  // Port assertions of the harness that count toward the verdict instead of stopping the run.
  // Each kind of failure is printed the first time it is seen.
  int ynk_tb_port_faults;
  int ynk_tb_port_shown[string];

  function automatic void ynk_tb_port_fault(string what);
    ynk_tb_port_faults++;
    if (!ynk_tb_port_shown.exists(what)) $display("[%0d] ERROR: %s", ynk_tb_cycle, what);
    ynk_tb_port_shown[what] = 1;
  endfunction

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
