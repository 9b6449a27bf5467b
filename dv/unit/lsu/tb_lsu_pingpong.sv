// Load-store unit testbench running the setpred_pingpong test.
module tb_lsu_pingpong;

  tb_lsu #(
    .DEFAULT_TEST ("setpred_pingpong")
  ) u_tb ();

endmodule
