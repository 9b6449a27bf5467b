// Load-store unit testbench running the review4 test.
module tb_lsu_review4;

  tb_lsu #(
    .DEFAULT_TEST ("review4")
  ) u_tb ();

endmodule
