package tb_link_ufshc_pkg;
  import tb_top_pkg::*;

  localparam int unsigned MinCharge = mo_link_pkg::MinCharge;

  `include "tb_link_score.svh"

  // Reset and register access to the two link ends, given by the bridge
  virtual class tb_link_access;
    tb_link_score to_device;
    tb_link_score to_host;
    pure virtual task reset_end(int side, int unsigned cycles);
    pure virtual task settle();
    pure virtual task read(int side, logic [11:0] address, output logic [31:0] value);
    pure virtual task write(int side, logic [11:0] address, logic [31:0] value);
  endclass

  tb_link_access g_link;

  `include "tb_link_bridge_tests.svh"
endpackage
