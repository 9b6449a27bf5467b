// Load-store unit testbench running the review10 test.
module tb_lsu_review10;

  tb_lsu #(
    .DEFAULT_TEST ("review10")
  ) u_tb ();

endmodule
