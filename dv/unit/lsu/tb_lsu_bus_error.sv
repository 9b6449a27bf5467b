// Load-store unit testbench running the bus_error test.
module tb_lsu_bus_error;

  tb_lsu #(
    .DEFAULT_TEST ("bus_error")
  ) u_tb ();

endmodule
