// Testbench classes and helpers for the back-to-back pair
package fdl_tb_pkg;
  import fdl_pkg::*;

  `include "fdl_tb_util.svh"
  `include "fdl_tb_txn.svh"
  `include "fdl_tb_cfg_model.svh"
  `include "fdl_tb_ref.svh"
  `include "fdl_tb_link_mon.svh"

fdl_tb_ref ref_model;
  fdl_tb_link_mon link_mon[2];

  function automatic void env_build();
    ref_model = new();
    for (int s = 0; s < 2; s++) link_mon[s] = new(s, ref_model);
  endfunction
endpackage
