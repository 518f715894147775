// Testbench classes and helpers for the back-to-back pair
package fdl_tb_pkg;
  import fdl_pkg::*;

  `include "fdl_tb_util.svh"
  typedef class fdl_tb_xlat_map;
  `include "fdl_tb_txn.svh"
  `include "fdl_tb_cfg_model.svh"
  `include "fdl_tb_ats_host.svh"
  `include "fdl_tb_err_model.svh"
  `include "fdl_tb_ref.svh"
  `include "fdl_tb_link_mon.svh"

fdl_tb_ref ref_model;
  fdl_tb_link_mon link_mon[2];
  fdl_tb_ats_host ats_host;

  function automatic void env_build();
    ref_model = new();
    ats_host = new();
    ats_host.dev_cfg = ref_model.cfg[DEV];
    ref_model.ats = ats_host;
    for (int s = 0; s < 2; s++) link_mon[s] = new(s, ref_model);
  endfunction
endpackage
