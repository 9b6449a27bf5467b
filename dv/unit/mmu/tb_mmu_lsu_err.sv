// Page walks through LS1 with the behavioural D-cache, whose fills sometimes end in a bus error.
module tb_mmu_lsu_err;

  tb_mmu_lsu #(
    .FILL_ERRORS (1'b1)
  ) u_tb ();

endmodule
