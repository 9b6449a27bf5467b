// Interface assertions of the memory management unit, bound into enc_mmu.
// verilator lint_off SYNCASYNCNET
// Assertions sample the reset to disable themselves, which is not a flop
module enc_mmu_chk
  import enc_pkg::*;
(
  // verilator lint_off UNUSEDSIGNAL
  // The checker reads only the fields its properties name
  input logic                          clk_i,
  input logic                          rst_ni,
  input csr_state_t                    gct_csr_i,
  input tlb_req_t   [NUM_LS_PIPES-1:0] lsu_mmu_req_i,
  input tlb_resp_t  [NUM_LS_PIPES-1:0] mmu_lsu_resp_o,
  input sfence_t                       gct_mmu_sfence_i,
  input logic                          mmu_gct_sfence_done_o,
  input walk_req_t                     mmu_lsu_walk_req_o,
  input logic                          lsu_mmu_walk_ready_i,
  input itlb_fill_t                    mmu_ifu_itlb_fill_o
  // verilator lint_on UNUSEDSIGNAL
);

  for (genvar p = 0; p < NUM_LS_PIPES; p++) begin : g_pipe
    // A request in A0 is answered in A2
    a_response_in_a2 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_mmu_req_i[p].valid |=> ##1 mmu_lsu_resp_o[p].valid);

    a_no_response_unasked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mmu_lsu_resp_o[p].valid |-> $past(
        lsu_mmu_req_i[p].valid, 2
    ));

    // An M-mode access is never translated, so it never misses
    a_machine_no_miss :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_mmu_req_i[p].valid && (gct_csr_i.ls_priv == PRIV_M)
      ##1 (gct_csr_i.ls_priv == PRIV_M) |=> !mmu_lsu_resp_o[p].miss);

    a_miss_without_fault :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mmu_lsu_resp_o[p].miss |-> !mmu_lsu_resp_o[p].exc.valid);
  end

  // A PTE read stays on the port until taken, unless a fence withdraws it
  a_walk_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mmu_lsu_walk_req_o.valid && !lsu_mmu_walk_ready_i && !gct_mmu_sfence_i.valid
    |=> mmu_lsu_walk_req_o.valid && $stable(
      mmu_lsu_walk_req_o.paddr
  ) && $stable(
      mmu_lsu_walk_req_o.id
  ));

  a_walk_req_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mmu_lsu_walk_req_o.valid |-> (mmu_lsu_walk_req_o.paddr[2:0] == '0));

  a_sfence_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mmu_gct_sfence_done_o |=> !mmu_gct_sfence_done_o);

  // The fence's first cycle discards fills
  a_no_fill_after_fence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gct_mmu_sfence_i.valid |=> !mmu_ifu_itlb_fill_o.valid);

endmodule

bind enc_mmu enc_mmu_chk u_chk (.*);
