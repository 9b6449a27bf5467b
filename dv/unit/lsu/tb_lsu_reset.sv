// Load-store unit testbench running the reset test.
module tb_lsu_reset;

  tb_lsu #(
    .DEFAULT_TEST ("reset")
  ) u_tb ();

endmodule
