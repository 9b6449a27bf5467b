// Load-store unit testbench running the atomics test.
module tb_lsu_atomics;

  tb_lsu #(
    .DEFAULT_TEST ("atomics")
  ) u_tb ();

endmodule
