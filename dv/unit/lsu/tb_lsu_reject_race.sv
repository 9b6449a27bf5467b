// Load-store unit testbench running the reject_race test.
module tb_lsu_reject_race;

  tb_lsu #(
    .DEFAULT_TEST ("reject_race")
  ) u_tb ();

endmodule
