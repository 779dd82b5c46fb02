package tb_ldpc_pkg;
  import kfec_pkg::*;
  import kfec_ref_pkg::*;

  `include "kfec_tb_util.svh"
  `include "tb_ldpc_block.svh"
  `include "tb_ldpc_agents.svh"
  `include "tb_ldpc_env.svh"

endpackage
