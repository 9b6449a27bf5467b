// Load-store unit testbench running the exceptions test.
module tb_lsu_exceptions;

  tb_lsu #(
    .DEFAULT_TEST ("exceptions")
  ) u_tb ();

endmodule
