// Load-store unit testbench running the review13 test.
module tb_lsu_review13;

  tb_lsu #(
    .DEFAULT_TEST ("review13")
  ) u_tb ();

endmodule
