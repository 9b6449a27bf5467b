// Restart monitor, bound into the core: branch resolve to first dispatch, dispatch stalls, prefetches.
module enc_tb_restart_mon
  import enc_pkg::*;
(
  input logic          clk_i,
  input logic          rst_ni,
  input redirect_t     fxu_redirect,
  input flush_t        gct_flush,
  input idu_redirect_t idu_redirect,
  input disp_group_t   idu_dispatch,
  input prefetch_t     bpu_ifu_prefetch,
  input logic          prefetch_probe,
  input logic          prefetch_alloc,
  input logic          group_held
);

  localparam int unsigned HISTOGRAM = 32;

  longint unsigned cycle;
  longint unsigned resolve_cycle;
  bit              pending;
  int unsigned     mispredicts;
  int unsigned     decode_redirects;
  int unsigned     decode_stops;
  int unsigned     decode_conditional;
  int unsigned     decode_returns;
  int unsigned     abandoned;
  int unsigned     restarts;
  longint unsigned restart_total;
  int unsigned     restart_worst;
  int unsigned     histogram [HISTOGRAM];
  int unsigned     by_branch [logic [63:0]];
  int unsigned     prefetch_hints;
  int unsigned     prefetch_probes;
  int unsigned     prefetch_fills;

  // Dispatch cycles: a group went, a group waited for the back end, or
  // nothing was ready while a restart was pending or otherwise
  longint unsigned dispatch_cycles;
  longint unsigned held_cycles;
  longint unsigned restart_empty_cycles;
  longint unsigned other_empty_cycles;

  // ==========================================================================
  // RESOLVE TO DISPATCH
  // ==========================================================================
  // The mispredict reaches the units one cycle after EX, so the branch
  // resolved in the cycle before fxu_redirect is valid. A GCT flush before
  // the first dispatch removes the restart from the count.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle   <= 0;
      pending <= 1'b0;
    end else begin
      cycle <= cycle + 1;

      if (idu_dispatch.valid) begin
        dispatch_cycles++;
      end else if (group_held) begin
        held_cycles++;
      end else if (pending || fxu_redirect.valid) begin
        restart_empty_cycles++;
      end else begin
        other_empty_cycles++;
      end

      prefetch_hints  += int'(bpu_ifu_prefetch.valid);
      prefetch_probes += int'(prefetch_probe);
      prefetch_fills  += int'(prefetch_alloc);

      if (idu_redirect.valid) begin
        decode_redirects++;
        if (idu_redirect.stop) begin
          decode_stops++;
        end
        if (idu_redirect.br_kind == BRK_COND) begin
          decode_conditional++;
        end
        if (idu_redirect.br_kind == BRK_RET) begin
          decode_returns++;
        end
      end

      if (gct_flush.valid) begin
        if (pending) begin
          abandoned++;
        end
        pending <= 1'b0;
      end else if (fxu_redirect.valid) begin
        mispredicts++;
        by_branch[fxu_redirect.br_pc] = by_branch.exists(fxu_redirect.br_pc)
                                        ? by_branch[fxu_redirect.br_pc] + 1 : 1;
        if (pending) begin
          abandoned++;
        end
        pending       <= 1'b1;
        resolve_cycle <= cycle - 1;
      end else if (pending && idu_dispatch.valid) begin
        automatic int unsigned latency = int'(cycle - resolve_cycle);
        restarts++;
        restart_total += latency;
        if (latency > restart_worst) begin
          restart_worst = latency;
        end
        histogram[(latency < HISTOGRAM) ? latency : HISTOGRAM - 1]++;
        pending <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // REPORT
  // ==========================================================================
  final begin
    automatic string line = "";
    $display("RESTART mispredicts %0d, decode redirects %0d, stops %0d, abandoned %0d",
             mispredicts, decode_redirects, decode_stops, abandoned);
    $display("RESTART decode redirects of surprise conditional branches %0d, of returns %0d",
             decode_conditional, decode_returns);
    $display("PREFETCH hints %0d, probes %0d, fills %0d", prefetch_hints, prefetch_probes,
             prefetch_fills);
    $display("DISPATCH cycles with a group %0d, group held %0d, empty after a mispredict %0d, empty otherwise %0d",
             dispatch_cycles, held_cycles, restart_empty_cycles, other_empty_cycles);
    if (restarts != 0) begin
      $display("RESTART measured %0d, mean %0.2f, worst %0d cycles", restarts,
               real'(restart_total) / real'(restarts), restart_worst);
      for (int i = 0; i < HISTOGRAM; i++) begin
        if (histogram[i] != 0) begin
          line = {line, $sformatf(" %0d:%0d", i, histogram[i])};
        end
      end
      $display("RESTART histogram%s", line);
    end else begin
      $display("RESTART measured 0");
    end

    // Branches with the most mispredicts
    for (int rank = 0; rank < 6 && by_branch.size() != 0; rank++) begin
      automatic logic [63:0] worst_pc = '0;
      automatic int unsigned worst_count = 0;
      foreach (by_branch[pc]) begin
        if (by_branch[pc] > worst_count) begin
          worst_pc    = pc;
          worst_count = by_branch[pc];
        end
      end
      $display("RESTART branch %h mispredicts %0d", worst_pc, worst_count);
      by_branch.delete(worst_pc);
    end
  end

endmodule
