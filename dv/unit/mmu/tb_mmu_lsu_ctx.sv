// LSU random test with hypervisor marks that checks the context of every MMU request.
module tb_mmu_lsu_ctx;

  import enc_pkg::*;
  import lsu_model_pkg::*;

  localparam int unsigned STATE_CYCLES = 200;

  tb_lsu #(
    .DEFAULT_TEST ("random")
  ) u_tb ();

  // ==========================================================================
  // MODES
  // ==========================================================================
  // The CSR state changes only while nothing is in flight, as it does only
  // at a refetch. M with MPRV shows as its load-store mode, MPV being used
  // only where MPP is not M.
  int unsigned     states;
  int unsigned     marked;
  longint unsigned since_change;
  bit              coverage_checked;

  function automatic void new_state();
    csr_state_t csr;
    csr = u_tb.gct_csr;
    case ($urandom_range(0, 6))
      0: {csr.priv, csr.virt, csr.ls_priv, csr.ls_virt} = {PRIV_M, 1'b0, PRIV_M, 1'b0};
      1: {csr.priv, csr.virt, csr.ls_priv, csr.ls_virt} = {PRIV_S, 1'b0, PRIV_S, 1'b0};
      2: {csr.priv, csr.virt, csr.ls_priv, csr.ls_virt} = {PRIV_U, 1'b0, PRIV_U, 1'b0};
      3: {csr.priv, csr.virt, csr.ls_priv, csr.ls_virt} = {PRIV_S, 1'b1, PRIV_S, 1'b1};
      4: {csr.priv, csr.virt, csr.ls_priv, csr.ls_virt} = {PRIV_U, 1'b1, PRIV_U, 1'b1};
      5: {csr.priv, csr.virt, csr.ls_priv, csr.ls_virt} = {PRIV_M, 1'b0, PRIV_S, 1'b1};
      default: {csr.priv, csr.virt, csr.ls_priv, csr.ls_virt} = {PRIV_M, 1'b0, PRIV_U, 1'b1};
    endcase
    csr.spvp = $urandom_range(0, 1);
    csr.hu   = 1'b1;
    u_tb.gct_csr = csr;
    u_tb.model.forget_contexts();
    states++;
    since_change = 0;
  endfunction

  // Plain integer loads and stores of some addresses are HLV, HLVX or HSV,
  // every op at one address alike. V=1 code has none, because there they
  // raise a virtual-instruction exception at decode.
  function automatic logic [2:0] marks_of(int instr);
    logic [2:0]      rm;
    longint unsigned hash;
    rm = '0;
    if (!u_tb.gct_csr.virt && !u_tb.prog[instr].is_fp
        && (u_tb.prog[instr].op inside {MEM_LOAD, MEM_STORE})) begin
      hash = (u_tb.prog[instr].addr * 64'h9E37_79B9_7F4A_7C15) >> 60;
      rm[RM_HYP]  = hash[1:0] != 2'd0;
      rm[RM_HLVX] = rm[RM_HYP] && hash[2] && (u_tb.prog[instr].op == MEM_LOAD);
    end
    return rm;
  endfunction

  function automatic logic [2:0] expect_marks(gct_tag_t gct, int slot, fu_e fu);
    int         instr;
    logic [2:0] rm;
    instr = u_tb.find_uop(gct, slot, fu).instr;
    rm = marks_of(instr);
    u_tb.model.expect_context(u_tb.prog[instr].addr,
                              lsu_model::access_context(u_tb.gct_csr, rm, fu == FU_LD));
    if (rm[RM_HYP]) begin
      marked++;
    end
    return rm;
  endfunction

  // ==========================================================================
  // MARKS AND CHECKS
  // ==========================================================================
  // The marks go on the renamed and the issued op, after the testbench has
  // driven them for the cycle
  always @(negedge u_tb.clk) begin
    if (u_tb.rst_n) begin
      since_change++;
      if (u_tb.map_rename.valid) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (u_tb.map_rename.uop[s].uop.valid
              && (u_tb.map_rename.uop[s].uop.fu inside {FU_LD, FU_STA})) begin
            u_tb.map_rename.uop[s].uop.rm = expect_marks(u_tb.map_rename.gct, s,
                                                         u_tb.map_rename.uop[s].uop.fu);
          end
        end
      end
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        if (u_tb.ls_issue[p].valid) begin
          u_tb.ls_issue[p].rop.uop.rm = expect_marks(u_tb.ls_issue[p].rop.gct,
                                                     int'(u_tb.ls_issue[p].rop.slot),
                                                     u_tb.ls_issue[p].rop.uop.fu);
        end
      end

      if ((since_change > STATE_CYCLES) && (u_tb.groups.size() == 0)
          && !u_tb.map_rename.valid && !u_tb.ls_issue[0].valid && !u_tb.ls_issue[1].valid) begin
        new_state();
      end

      // The testbench ends five cycles after its program drains
      if (!coverage_checked && (u_tb.next_instr >= u_tb.prog.size()) && (u_tb.groups.size() == 0)
          && u_tb.sq_empty && (u_tb.model.drain_queue.size() == 0)) begin
        coverage_checked = 1'b1;
        $display("tb_mmu_lsu_ctx: %0d contexts checked (%0d with V=1), %0d marked ops, %0d modes",
                 u_tb.model.contexts_checked, u_tb.model.hyp_contexts_checked, marked, states);
        if ((u_tb.model.hyp_contexts_checked == 0) || (marked == 0) || (states < 4)) begin
          u_tb.model.errors++;
          $display("tb_mmu_lsu_ctx: too few contexts or modes covered");
        end
      end
    end
  end

  always @(posedge u_tb.clk) begin
    if (u_tb.rst_n) begin
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        if (u_tb.mmu_req[p].valid) begin
          void'(u_tb.model.check_context(u_tb.mmu_req[p]));
        end
      end
    end
  end

  initial begin
    states = 0;
    marked = 0;
    since_change = 0;
    coverage_checked = 1'b0;
    wait (u_tb.model != null);
    @(posedge u_tb.rst_n);
    @(negedge u_tb.clk);
    new_state();
  end

endmodule
