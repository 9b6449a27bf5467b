// Load-store unit testbench running the sta_load_race test.
module tb_lsu_sta_race;

  tb_lsu #(
    .DEFAULT_TEST ("sta_load_race")
  ) u_tb ();

endmodule
