// Load-store unit testbench running the io test.
module tb_lsu_io;

  tb_lsu #(
    .DEFAULT_TEST ("io")
  ) u_tb ();

endmodule
