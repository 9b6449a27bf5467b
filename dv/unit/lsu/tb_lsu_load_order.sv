// Load-store unit testbench running the load_order test.
module tb_lsu_load_order;

  tb_lsu #(
    .DEFAULT_TEST ("load_order")
  ) u_tb ();

endmodule
