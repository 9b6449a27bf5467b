// Load-store unit testbench running the setpred_miss test.
module tb_lsu_setpred_miss;

  tb_lsu #(
    .DEFAULT_TEST ("setpred_miss")
  ) u_tb ();

endmodule
