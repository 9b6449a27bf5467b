// Pipe monitor for load-to-use and branch restart, bound into the core.
module enc_tb_pipe_mon
  import enc_pkg::*;
(
  input logic                          clk_i,
  input logic                          rst_ni,
  input ren_group_t                    map_rename,
  input disp_group_t                   idu_dispatch,
  input issue_t [NUM_FX_PIPES-1:0]     isu_fx_issue,
  input issue_t [NUM_LS_PIPES-1:0]     isu_ls_issue,
  input issue_t                        isu_fp_issue,
  input logic [NUM_FX_PIPES-1:0]       isu_fx_kill,
  input logic [NUM_LS_PIPES-1:0]       isu_ls_kill,
  input logic                          isu_fp_kill,
  input logic [NUM_LS_PIPES-1:0]       lsu_isu_reject,
  input enc_lsu_pkg::ls_op_t [NUM_LS_PIPES-1:0] lsu_reject_op,      // A3 op of each pipe
  input enc_lsu_pkg::reject_e [NUM_LS_PIPES-1:0] lsu_reject_reason, // and its reject reason
  input xlen_t [NUM_LS_PIPES-1:0]      fxu_lsu_base,
  input dc_resp_a2_t [NUM_LS_PIPES-1:0] dcu_lsu_resp,
  input tlb_resp_t [NUM_LS_PIPES-1:0]  mmu_lsu_resp,
  input drain_t                        lsu_dcu_drain,
  input logic                          dcu_lsu_drain_ready,
  input redirect_t                     fxu_redirect,
  input flush_t                        gct_flush
);

  localparam int unsigned ISSUE_PORTS = NUM_FX_PIPES + NUM_LS_PIPES + 1;
  localparam int unsigned LOAD_TIMEOUT = 256;

  // Cycles from the accepted drain of a doubleword to the first A1 that reads it from the bank
  localparam int unsigned DRAIN_VISIBLE = 3;

  // ==========================================================================
  // WINDOWS
  // ==========================================================================
  // A window is the code between the marks NAME_begin and NAME_end, or
  // between two symbols named by +PIPE_WINDOW=NAME:BEGIN:END. Its loads and
  // mispredicted branches are counted by PC, so a figure holds whatever
  // completion does.
  typedef struct {
    longint unsigned low;
    longint unsigned high;
  } window_t;

  localparam int unsigned REASONS = 8;

  typedef struct {
    longint unsigned count;
    longint unsigned sum;
    longint unsigned worst;
    longint unsigned rejected;
    longint unsigned accepted_count;  // loads never rejected
    longint unsigned accepted_sum;
    longint unsigned accepted_worst;
    longint unsigned rejects [REASONS];
  } tally_t;

  typedef int unsigned reject_count_t [REASONS];

  window_t windows [string];
  tally_t  load_tally [string];
  tally_t  restart_tally [string];
  bit      windows_read;
  bit      log_loads;

  initial begin
    log_loads = $test$plusargs("PIPE_LOG");
  end

  function automatic void read_window_plusarg(string spec);
    string           fields [$];
    int              start = 0;
    longint unsigned low;
    longint unsigned high;
    for (int i = 0; i <= spec.len(); i++) begin
      if (i == spec.len() || spec.getc(i) == ":") begin
        fields.push_back(spec.substr(start, i - 1));
        start = i + 1;
      end
    end
    if (fields.size() != 3) begin
      $fatal(1, "PIPE_WINDOW=%s is not NAME:BEGIN:END", spec);
    end
    low  = enc_tb_pkg::symbol(fields[1]);
    high = enc_tb_pkg::symbol(fields[2]);
    if (low == '1 || high == '1 || high <= low) begin
      $fatal(1, "PIPE_WINDOW=%s names no range of the program", spec);
    end
    windows[fields[0]] = '{low, high};
  endfunction

  function automatic void read_windows();
    longint unsigned high;
    string           spec;
    foreach (enc_tb_pkg::symbols[name]) begin
      if (name.len() > 15 && name.substr(0, 8) == "enc_mark_"
          && name.substr(name.len() - 6, name.len() - 1) == "_begin") begin
        string stem = name.substr(9, name.len() - 7);
        high = enc_tb_pkg::symbol({"enc_mark_", stem, "_end"});
        if (high != '1) begin
          windows[stem] = '{enc_tb_pkg::symbols[name], high};
        end
      end
    end
    if ($value$plusargs("PIPE_WINDOW=%s", spec)) begin
      read_window_plusarg(spec);
    end
    windows_read = 1'b1;
  endfunction

  function automatic void add(ref tally_t tally [string], input string scope,
                              input longint unsigned cycles, input bit rejected,
                              input reject_count_t rejects);
    if (!tally.exists(scope)) begin
      tally[scope] = '{0, 0, 0, 0, 0, 0, 0, '{default: 0}};
    end
    tally[scope].count++;
    tally[scope].sum += cycles;
    tally[scope].rejected += longint'(rejected);
    if (cycles > tally[scope].worst) begin
      tally[scope].worst = cycles;
    end
    if (!rejected) begin
      tally[scope].accepted_count++;
      tally[scope].accepted_sum += cycles;
      if (cycles > tally[scope].accepted_worst) begin
        tally[scope].accepted_worst = cycles;
      end
    end
    for (int r = 0; r < REASONS; r++) begin
      tally[scope].rejects[r] += rejects[r];
    end
  endfunction

  function automatic void add_scoped(ref tally_t tally [string], input string kind,
                                     input longint unsigned pc, input longint unsigned cycles,
                                     input bit rejected, input reject_count_t rejects);
    add(tally, {"all ", kind}, cycles, rejected, rejects);
    foreach (windows[stem]) begin
      if (pc >= windows[stem].low && pc < windows[stem].high) begin
        add(tally, {stem, " ", kind}, cycles, rejected, rejects);
      end
    end
  endfunction

  function automatic string reason_name(int unsigned reason);
    case (enc_lsu_pkg::reject_e'(reason))
      enc_lsu_pkg::REJ_SET_MISPREDICT: return "set_mispredict";
      enc_lsu_pkg::REJ_MISS:           return "miss";
      enc_lsu_pkg::REJ_BANK_CONFLICT:  return "bank_conflict";
      enc_lsu_pkg::REJ_DATA_NOT_READY: return "data_not_ready";
      enc_lsu_pkg::REJ_TLB_MISS:       return "tlb_miss";
      enc_lsu_pkg::REJ_STORE_ADDRESS:  return "store_address";
      enc_lsu_pkg::REJ_HEAD:           return "head";
      default:                         return "none";
    endcase
  endfunction

  function automatic string reasons(reject_count_t rejects);
    string text = "";
    for (int r = 1; r < REASONS; r++) begin
      if (rejects[r] != 0) begin
        text = {text, $sformatf(" %s x%0d", reason_name(r), rejects[r])};
      end
    end
    return text;
  endfunction

  // ==========================================================================
  // PC OF EACH GROUP
  // ==========================================================================
  longint unsigned cycle;
  vaddr_t          group_pc [GCT_DEPTH];

  function automatic longint unsigned op_pc(ren_uop_t rop);
    return longint'(group_pc[rop.gct.idx]) + longint'(rop.uop.pc_offset);
  endfunction

  function automatic bit younger(ren_uop_t rop, redirect_t redirect);
    return gct_older(redirect.gct, rop.gct)
        || (redirect.gct == rop.gct && rop.slot > redirect.slot);
  endfunction

  // ==========================================================================
  // LOADS
  // ==========================================================================
  typedef struct {
    ren_uop_t        rop;
    longint unsigned issued;
    longint unsigned pc;
    longint unsigned dword;
    bit              addressed;
    bit              from_queue;
    bit              rejected;
    bit              tlb_missed;   // in this issue or an earlier one of the same op
    int unsigned     port;
    dc_resp_a2_t     response;
    reject_count_t   rejects;      // by reason, over the first issue and every recycle
  } load_t;

  load_t           loads [$];
  longint unsigned store_issued [longint unsigned];  // doubleword to last STA issue
  longint unsigned store_drained [longint unsigned]; // doubleword to last accepted drain
  issue_t          ls_rf_q [NUM_LS_PIPES];
  bit              ls_rf_live_q [NUM_LS_PIPES];

  function automatic issue_t port_issue(int unsigned port);
    if (port < NUM_FX_PIPES) begin
      return isu_fx_issue[port];
    end else if (port < NUM_FX_PIPES + NUM_LS_PIPES) begin
      return isu_ls_issue[port - NUM_FX_PIPES];
    end
    return isu_fp_issue;
  endfunction

  function automatic logic port_kill(int unsigned port);
    if (port < NUM_FX_PIPES) begin
      return isu_fx_kill[port];
    end else if (port < NUM_FX_PIPES + NUM_LS_PIPES) begin
      return isu_ls_kill[port - NUM_FX_PIPES];
    end
    return isu_fp_kill;
  endfunction

  function automatic bit reads(ren_uop_t rop, load_t load);
    lreg_t dst = load.rop.uop.dst;
    return (rop.uop.src1_valid && rop.uop.src1.is_fp == dst.is_fp && rop.psrc1 == load.rop.pdst)
        || (rop.uop.src2_valid && rop.uop.src2.is_fp == dst.is_fp && rop.psrc2 == load.rop.pdst)
        || (rop.uop.src3_valid && rop.uop.src3.is_fp == dst.is_fp && rop.psrc3 == load.rop.pdst);
  endfunction

  // A load reads the store queue when an older STA wrote its doubleword and
  // the drain of that store was not yet visible in its A1
  function automatic bit queue_source(longint unsigned dword, longint unsigned a1_cycle);
    if (!store_issued.exists(dword)) begin
      return 1'b0;
    end
    if (!store_drained.exists(dword) || store_drained[dword] < store_issued[dword]) begin
      return 1'b1;
    end
    return store_drained[dword] + DRAIN_VISIBLE > a1_cycle;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loads.delete();
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        ls_rf_live_q[p] = 1'b0;
      end
    end else begin
      cycle <= cycle + 1;
      if (!windows_read) begin
        read_windows();
      end
      if (map_rename.valid) begin
        group_pc[map_rename.gct.idx] <= map_rename.start_pc;
      end

      // Addresses in A0 of the ops that were in RF last cycle
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        if (ls_rf_live_q[p]) begin
          automatic ren_uop_t        rop = ls_rf_q[p].rop;
          automatic longint unsigned dword = (longint'(fxu_lsu_base[p])
                                              + longint'(signed'(rop.uop.imm))) >> 3;
          if (rop.uop.fu == FU_STA) begin
            store_issued[dword] = cycle;
          end
          foreach (loads[i]) begin
            if (!loads[i].addressed && loads[i].port == p && loads[i].issued == cycle - 1) begin
              loads[i].dword      = dword;
              loads[i].addressed  = 1'b1;
              loads[i].from_queue = queue_source(dword, cycle + 1);
            end
          end
        end
      end
      if (lsu_dcu_drain.valid && dcu_lsu_drain_ready) begin
        store_drained[longint'(lsu_dcu_drain.paddr) >> 3] = cycle;
        if (log_loads) begin
          $display("PIPE drain %h at cycle %0d", lsu_dcu_drain.paddr, cycle);
        end
      end

      // Cache answer in A2, rejects in A3
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        foreach (loads[i]) begin
          if (loads[i].port == p && loads[i].issued + 3 == cycle) begin
            loads[i].response   = dcu_lsu_resp[p];
            loads[i].tlb_missed |= mmu_lsu_resp[p].miss;
          end
        end
      end
      // A reject names its load by the A3 op, so that rejects of recycled
      // loads are counted too
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        if (lsu_isu_reject[p]) begin
          foreach (loads[i]) begin
            if (loads[i].rop.gct == lsu_reject_op[p].gct
                && loads[i].rop.slot == lsu_reject_op[p].slot
                && loads[i].rop.pdst == lsu_reject_op[p].pdst
                && loads[i].issued + 4 <= cycle) begin
              loads[i].rejected = 1'b1;
              loads[i].rejects[int'(lsu_reject_reason[p])]++;
            end
          end
        end
      end

      // First surviving issue of an op that reads a load's result
      for (int unsigned port = 0; port < ISSUE_PORTS; port++) begin
        automatic issue_t issue = port_issue(port);
        if (issue.valid && !port_kill(port)) begin
          for (int i = loads.size() - 1; i >= 0; i--) begin
            if (reads(issue.rop, loads[i])) begin
              if (log_loads) begin
                $display("PIPE load %h at %0d dword %h %s%s, A2 hit/way/bank %0b%0b%0b, use %0d",
                         loads[i].pc, loads[i].issued, loads[i].dword << 3,
                         loads[i].from_queue ? "store queue" : "cache",
                         loads[i].rejected ? {" rejected", reasons(loads[i].rejects)} : "",
                         loads[i].response.hit, loads[i].response.set_mispredict,
                         loads[i].response.bank_conflict, cycle - loads[i].issued);
              end
              add_scoped(load_tally, {loads[i].from_queue ? "sq" : "cache",
                                      loads[i].tlb_missed ? "_dtlb_miss" : ""}, loads[i].pc,
                         cycle - loads[i].issued, loads[i].rejected, loads[i].rejects);
              loads.delete(i);
            end
          end
        end
      end

      // New loads in RF
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        automatic issue_t issue = isu_ls_issue[p];
        ls_rf_q[p]      = issue;
        ls_rf_live_q[p] = issue.valid && !isu_ls_kill[p];
        if (ls_rf_live_q[p] && issue.rop.uop.fu == FU_LD && issue.rop.uop.dst_valid) begin
          automatic bit missed_before = 1'b0;
          for (int i = loads.size() - 1; i >= 0; i--) begin
            if (loads[i].rop.pdst == issue.rop.pdst
                && loads[i].rop.uop.dst.is_fp == issue.rop.uop.dst.is_fp) begin
              if (loads[i].rop.gct == issue.rop.gct && loads[i].rop.slot == issue.rop.slot) begin
                missed_before |= loads[i].tlb_missed;
              end
              loads.delete(i);
            end
          end
          loads.push_back('{issue.rop, cycle, op_pc(issue.rop), 0, 1'b0, 1'b0, 1'b0,
                            missed_before, p, '0, '{default: 0}});
        end
      end

      // Flushed loads leave no consumer
      if (gct_flush.valid) begin
        loads.delete();
      end else if (fxu_redirect.valid) begin
        for (int i = loads.size() - 1; i >= 0; i--) begin
          if (younger(loads[i].rop, fxu_redirect)) begin
            loads.delete(i);
          end
        end
      end
      while (loads.size() != 0 && cycle - loads[0].issued > LOAD_TIMEOUT) begin
        void'(loads.pop_front());
      end
    end
  end

  // ==========================================================================
  // BRANCH RESTART
  // ==========================================================================
  // The redirect is registered, so the branch resolved in EX one cycle before it.
  bit              restart_open;
  longint unsigned restart_resolved;
  longint unsigned restart_pc;
  vaddr_t          restart_target;
  longint unsigned restart_wrong_start;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_open <= 1'b0;
    end else begin
      if (gct_flush.valid) begin
        restart_open <= 1'b0;
      end else if (fxu_redirect.valid) begin
        restart_open     <= 1'b1;
        restart_resolved <= cycle - 1;
        restart_pc       <= longint'(fxu_redirect.br_pc);
        restart_target   <= fxu_redirect.target;
      end else if (restart_open && idu_dispatch.valid) begin
        restart_open <= 1'b0;
        if (idu_dispatch.start_pc == restart_target) begin
          add_scoped(restart_tally, "restart", restart_pc, cycle - restart_resolved, 1'b0,
                     '{default: 0});
        end else begin
          restart_wrong_start++;
          $display("PIPE cycle %0d: first group after the redirect of %h starts at %h, not %h",
                   cycle, restart_pc, idu_dispatch.start_pc, restart_target);
        end
      end
    end
  end

  // ==========================================================================
  // REPORT
  // ==========================================================================
  function automatic void print(tally_t tally [string], string figure);
    foreach (tally[scope]) begin
      $display("PIPE %s %s count %0d sum %0d max %0d rejected %0d", figure, scope,
               tally[scope].count, tally[scope].sum, tally[scope].worst,
               tally[scope].rejected);
    end
  endfunction

  // Loads never rejected, and the rejects of every load by reason
  function automatic void print_rejects(tally_t tally [string], string figure);
    foreach (tally[scope]) begin
      string line;
      $display("PIPE %s_accepted %s count %0d sum %0d max %0d", figure, scope,
               tally[scope].accepted_count, tally[scope].accepted_sum,
               tally[scope].accepted_worst);
      line = $sformatf("PIPE %s_rejects %s", figure, scope);
      for (int r = 1; r < REASONS; r++) begin
        line = {line, $sformatf(" %s %0d", reason_name(r), tally[scope].rejects[r])};
      end
      $display("%s", line);
    end
  endfunction

  final begin
    print(load_tally, "load_to_use");
    print_rejects(load_tally, "load_to_use");
    print(restart_tally, "branch_restart");
    $display("PIPE restarts not at the redirect target %0d", restart_wrong_start);
  end

endmodule
