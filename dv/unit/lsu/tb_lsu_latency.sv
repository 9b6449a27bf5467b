// Load-store unit testbench running the latency test.
module tb_lsu_latency;

  tb_lsu #(
    .DEFAULT_TEST ("latency")
  ) u_tb ();

endmodule
