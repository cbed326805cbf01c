package svl2_tb_pkg;
  import svl2_pkg::*;

  `include "svl2_tb_types.svh"
  `include "svl2_tb_ref.svh"
  `include "svl2_tb_cmo.svh"
  `include "svl2_tb_l1.svh"
  `include "svl2_tb_axi_mem.svh"
  `include "svl2_tb_io_ref.svh"
  `include "svl2_tb_io_master.svh"
endpackage
