// Load-store unit testbench with the real D-cache and MMU, random loads and stores over aliasing pages.
module tb_lsu_dcu;

  tb_lsu #(
    .DEFAULT_TEST ("random_alias")
  ) u_tb ();

endmodule
