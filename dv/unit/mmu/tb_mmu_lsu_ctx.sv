// LSU random test whose every MMU request is checked against the context the LSU model expects.
module tb_mmu_lsu_ctx;

  import enc_pkg::*;
  import lsu_model_pkg::*;

  tb_lsu #(
    .DEFAULT_TEST ("random")
  ) u_tb ();

  // ==========================================================================
  // EXPECTED CONTEXTS
  // ==========================================================================
  // The testbench marks its HLV, HLVX and HSV ops in uop.rm and changes the
  // load-store mode only behind a barrier. Every renamed or issued load or
  // STA adds the context of its marks in the mode of that cycle to the
  // contexts allowed at its address.
  int unsigned     marked;
  int unsigned     mprv_virt;
  bit              coverage_checked;

  function automatic void expect_op(gct_tag_t gct, int slot, fu_e fu, logic [2:0] rm);
    int instr;
    instr = u_tb.find_uop(gct, slot, fu).instr;
    u_tb.model.expect_context(u_tb.prog[instr].addr,
                              lsu_model::access_context(u_tb.gct_csr, rm, fu == FU_LD));
    if (rm[RM_HYP]) begin
      marked++;
    end
    if ((u_tb.gct_csr.priv == PRIV_M) && u_tb.gct_csr.ls_virt) begin
      mprv_virt++;
    end
  endfunction

  always @(negedge u_tb.clk) begin
    if (u_tb.rst_n) begin
      if (u_tb.map_rename.valid) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (u_tb.map_rename.uop[s].uop.valid
              && (u_tb.map_rename.uop[s].uop.fu inside {FU_LD, FU_STA})) begin
            expect_op(u_tb.map_rename.gct, s, u_tb.map_rename.uop[s].uop.fu,
                      u_tb.map_rename.uop[s].uop.rm);
          end
        end
      end
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        if (u_tb.ls_issue[p].valid) begin
          expect_op(u_tb.ls_issue[p].rop.gct, int'(u_tb.ls_issue[p].rop.slot),
                    u_tb.ls_issue[p].rop.uop.fu, u_tb.ls_issue[p].rop.uop.rm);
        end
      end

      // The testbench ends five cycles after its program drains
      if (!coverage_checked && (u_tb.next_instr >= u_tb.prog.size()) && (u_tb.groups.size() == 0)
          && u_tb.sq_empty && (u_tb.model.drain_queue.size() == 0)) begin
        coverage_checked = 1'b1;
        $display("tb_mmu_lsu_ctx: %0d contexts checked (%0d with V=1), %0d marked ops, %0d ops under MPRV with MPV",
                 u_tb.model.contexts_checked, u_tb.model.hyp_contexts_checked, marked, mprv_virt);
        if ((u_tb.model.hyp_contexts_checked == 0) || (marked == 0) || (mprv_virt == 0)) begin
          u_tb.model.errors++;
          $display("tb_mmu_lsu_ctx: no HLV, HLVX, HSV or MPRV context was checked");
        end
      end
    end
  end

  // ==========================================================================
  // CHECK
  // ==========================================================================
  // An op killed in A0 by a flush or redirect still asks the MMU with a
  // stale base, so that cycle and the next are left out
  bit killed_before;

  always @(negedge u_tb.clk) begin
    bit killed;
    killed = u_tb.gct_flush.valid || u_tb.fxu_redirect.valid;
    if (u_tb.rst_n && !killed && !killed_before) begin
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        if (u_tb.mmu_req[p].valid) begin
          void'(u_tb.model.check_context(u_tb.mmu_req[p]));
        end
      end
    end
    killed_before = killed;
  end

  initial begin
    marked = 0;
    mprv_virt = 0;
    killed_before = 1'b0;
    coverage_checked = 1'b0;
  end

endmodule
