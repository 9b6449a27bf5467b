// Load-store unit testbench running the disjoint test.
module tb_lsu_disjoint;

  tb_lsu #(
    .DEFAULT_TEST ("disjoint")
  ) u_tb ();

endmodule
