// Load-store unit testbench running the fwd3 test.
module tb_lsu_fwd3;

  tb_lsu #(
    .DEFAULT_TEST ("fwd3")
  ) u_tb ();

endmodule
