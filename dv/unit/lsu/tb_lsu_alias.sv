// Load-store unit testbench running the random_alias test.
module tb_lsu_alias;

  tb_lsu #(
    .DEFAULT_TEST ("random_alias")
  ) u_tb ();

endmodule
