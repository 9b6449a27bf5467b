// Load-store unit testbench running the review1 test.
module tb_lsu_review1;

  tb_lsu #(
    .DEFAULT_TEST ("review1")
  ) u_tb ();

endmodule
