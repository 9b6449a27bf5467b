// Commit monitor, bound into the core, feeding the scoreboard.
module enc_tb_commit_mon
  import enc_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input complete_t gct_complete,
  input flush_t    gct_flush,
  input redirect_t fxu_redirect,
  input drain_t    lsu_dcu_drain,
  input logic      dcu_lsu_drain_ready,
  input io_req_t   lsu_dcu_io,
  input io_resp_t  dcu_lsu_io_resp,
  input xlen_t     int_prf [NUM_PREG_INT],
  input xlen_t     fp_prf [NUM_PREG_FP]
);

  longint unsigned cycle;
  int unsigned     groups;
  int unsigned     group_sizes [SLOTS+1];
  int unsigned     store_and_load;
  int unsigned     flushes [8];
  logic            io_valid_q;
  bit              io_write_open;
  int unsigned     scalar_mode;

  // Drain bound: cycles from the completion of a store's group to its drain.
  // Up to SQ_DEPTH stores drain one a cycle, each after at most a small fixed
  // number of refusals (taken as 16) before it gets priority, and a store
  // whose line was taken away waits for one ownership round trip through
  // the L2 (20 cycles plus random handshakes and a queued write-back,
  // allowed 200). 16 x 17 + 200 rounds up to 512.
  longint unsigned drain_bound;
  longint unsigned drain_due [$];
  longint unsigned drain_worst;
  bit              drain_late;
  bit              drain_log;

  initial begin
    if (!$value$plusargs("SCALAR=%d", scalar_mode)) begin
      scalar_mode = 0;
    end
    if (!$value$plusargs("DRAIN_BOUND=%d", drain_bound)) begin
      drain_bound = 512;
    end
    drain_log = $test$plusargs("DRAIN_LOG");
  end

  // ==========================================================================
  // COMPLETION
  // ==========================================================================
  int queued;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle             <= 0;
      io_valid_q        <= 1'b0;
      drain_due.delete();
      drain_late = 1'b0;
    end else begin
      cycle <= cycle + 1;

      if (gct_complete.valid) begin
        automatic int instructions = 0;
        groups++;
        for (int s = 0; s < SLOTS; s++) begin
          instructions += int'(gct_complete.slot[s].live && gct_complete.slot[s].first);
        end
        group_sizes[instructions]++;
        store_and_load += int'(gct_complete.n_stores != 0 && gct_complete.n_loads != 0);

        // mdispctl.SCALAR allows one instruction a group
        if (scalar_mode != 0 && instructions > 1 && enc_tb_pkg::scoreboard.synced) begin
          enc_tb_pkg::scoreboard.fail(cycle, $sformatf(
              "group at %h completes %0d instructions in scalar dispatch",
              gct_complete.start_pc, instructions));
        end
        for (int s = 0; s < SLOTS; s++) begin
          automatic complete_slot_t slot = gct_complete.slot[s];
          automatic bit             dst_valid = 1'b0;
          automatic lreg_t          dst = '0;
          automatic logic [63:0]    value = '0;
          if (!(slot.live && slot.first)) begin
            continue;
          end

          // Destination of any micro-op of this instruction
          for (int u = s; u < SLOTS; u++) begin
            automatic complete_slot_t part = gct_complete.slot[u];
            if (u != s && (!part.live || part.first)) begin
              break;
            end
            if (part.dst_valid && !dst_valid) begin
              dst_valid = 1'b1;
              dst       = part.dst;
              value     = part.dst.is_fp ? fp_prf[part.pdst[5:0]] : int_prf[part.pdst];
            end
          end
          if (drain_log) begin
            $display("MONITOR commit %h at cycle %0d", gct_complete.start_pc
                     + 64'(slot.pc_offset), cycle);
          end
          queued = enc_tb_pkg::scoreboard.stores.size();
          enc_tb_pkg::scoreboard.commit(cycle, gct_complete.start_pc + 64'(slot.pc_offset),
                                        dst_valid, dst.is_fp, int'(dst.idx), value);
          // A committed store that must leave through the drain or I/O port
          if (enc_tb_pkg::scoreboard.stores.size() > queued) begin
            drain_due.push_back(cycle);
          end
        end
      end

      if (gct_flush.valid) begin
        flushes[gct_flush.kind]++;
      end

      // Stores leaving in commit order
      queued = enc_tb_pkg::scoreboard.stores.size();
      if (lsu_dcu_drain.valid && dcu_lsu_drain_ready) begin
        enc_tb_pkg::scoreboard.store(cycle, 1'b0, longint'(lsu_dcu_drain.paddr),
                                     lsu_dcu_drain.mask, lsu_dcu_drain.data);
      end
      io_valid_q <= lsu_dcu_io.valid;
      if (lsu_dcu_io.valid && !io_valid_q && lsu_dcu_io.write) begin
        enc_tb_pkg::scoreboard.store(cycle, 1'b1, longint'(lsu_dcu_io.paddr),
                                     io_mask(lsu_dcu_io.paddr, lsu_dcu_io.size),
                                     io_lanes(lsu_dcu_io.paddr, lsu_dcu_io.size,
                                              lsu_dcu_io.data));
        io_write_open = 1'b1;
      end

      // An I/O write answered with an error takes its access fault and never
      // commits, so the scoreboard drops it. I/O accesses go one at a time.
      if (dcu_lsu_io_resp.valid) begin
        if (dcu_lsu_io_resp.err && io_write_open) begin
          enc_tb_pkg::scoreboard.io_write_error(cycle);
        end
        io_write_open = 1'b0;
      end
      if (enc_tb_pkg::scoreboard.stores.size() < queued && drain_due.size() != 0) begin
        if (drain_log) begin
          $display("MONITOR store drained at cycle %0d, %0d cycles after completion", cycle,
                   cycle - drain_due[0]);
        end
        if (cycle - drain_due[0] > drain_worst) begin
          drain_worst = cycle - drain_due[0];
        end
        void'(drain_due.pop_front());
      end

      // Every committed store leaves within the drain bound
      if (drain_due.size() != 0 && !drain_late && cycle > drain_due[0] + drain_bound
          && enc_tb_pkg::scoreboard.stores.size() != 0) begin
        drain_late = 1'b1;
        enc_tb_pkg::scoreboard.fail(cycle, $sformatf(
            "store to %h (pc %h) completed at cycle %0d has not drained after %0d cycles",
            enc_tb_pkg::scoreboard.stores[0].addr, enc_tb_pkg::scoreboard.stores[0].pc,
            drain_due[0], drain_bound));
      end
    end
  end

  // I/O data is taken as right-aligned and moved to its doubleword lanes
  function automatic logic [7:0] io_mask(paddr_t paddr, mem_size_e size);
    return 8'(((1 << (1 << size)) - 1) << paddr[2:0]);
  endfunction

  function automatic logic [63:0] io_lanes(paddr_t paddr, mem_size_e size, xlen_t data);
    logic [63:0] value = data & ((size == SIZE_D) ? '1 : ((64'd1 << (8 << size)) - 1));
    return value << (8 * paddr[2:0]);
  endfunction

  // ==========================================================================
  // MISPREDICTS IN THE LAST SLOT
  // ==========================================================================
  // A branch in the last slot that mispredicts is followed to its group's
  // completion. A trap flush that comes first was taken by an older op of
  // the window, such as a load with a page fault in slot 0.
  gct_tag_t        last_slot_pending [$];
  int unsigned     last_slot_mispredicts;
  int unsigned     last_slot_completed;
  int unsigned     last_slot_trapped;
  logic            last_slot_trap;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_slot_pending.delete();
      last_slot_trap <= 1'b0;
    end else begin
      last_slot_trap <= 1'b0;
      if (gct_flush.valid) begin
        if (gct_flush.kind == FLUSH_TRAP && last_slot_pending.size() != 0) begin
          last_slot_trapped += last_slot_pending.size();
          last_slot_trap    <= 1'b1;
        end
        last_slot_pending.delete();
      end else begin
        if (gct_complete.valid) begin
          foreach (last_slot_pending[i]) begin
            if (last_slot_pending[i] == gct_complete.gct) begin
              last_slot_completed++;
              last_slot_pending.delete(i);
              break;
            end
          end
        end

        // A redirect kills the mispredicts of younger groups and of the
        // later slots of its own
        if (fxu_redirect.valid) begin
          for (int i = last_slot_pending.size() - 1; i >= 0; i--) begin
            if (gct_older(fxu_redirect.gct, last_slot_pending[i])
                || fxu_redirect.gct == last_slot_pending[i]) begin
              last_slot_pending.delete(i);
            end
          end
          if (fxu_redirect.slot == SLOT_W'(SLOTS - 1)) begin
            last_slot_mispredicts++;
            last_slot_pending.push_back(fxu_redirect.gct);
          end
        end
      end
    end
  end

  // ==========================================================================
  // COVER POINTS
  // ==========================================================================
  function automatic int unsigned group_instructions(complete_t complete);
    int unsigned count = 0;
    for (int s = 0; s < SLOTS; s++) begin
      count += int'(complete.slot[s].live && complete.slot[s].first);
    end
    return count;
  endfunction

  int unsigned group_size;
  assign group_size = group_instructions(gct_complete);

  c_group_of_1: cover property (@(posedge clk_i) disable iff (!rst_ni)
    gct_complete.valid && group_size == 1);
  c_group_of_2: cover property (@(posedge clk_i) disable iff (!rst_ni)
    gct_complete.valid && group_size == 2);
  c_group_of_3: cover property (@(posedge clk_i) disable iff (!rst_ni)
    gct_complete.valid && group_size == 3);
  c_group_store_load: cover property (@(posedge clk_i) disable iff (!rst_ni)
    gct_complete.valid && gct_complete.n_stores != 0 && gct_complete.n_loads != 0);
  c_mispredict_last_slot: cover property (@(posedge clk_i) disable iff (!rst_ni)
    fxu_redirect.valid && !gct_flush.valid && fxu_redirect.slot == SLOT_W'(SLOTS - 1));
  c_mispredict_last_slot_trap: cover property (@(posedge clk_i) disable iff (!rst_ni)
    last_slot_trap);
  c_flush_trap: cover property (@(posedge clk_i) disable iff (!rst_ni)
    gct_flush.valid && gct_flush.kind == FLUSH_TRAP);
  c_flush_xret: cover property (@(posedge clk_i) disable iff (!rst_ni)
    gct_flush.valid && gct_flush.kind == FLUSH_XRET);
  c_flush_refetch: cover property (@(posedge clk_i) disable iff (!rst_ni)
    gct_flush.valid && gct_flush.kind == FLUSH_REFETCH);
  c_flush_scalar: cover property (@(posedge clk_i) disable iff (!rst_ni)
    gct_flush.valid && gct_flush.kind == FLUSH_SCALAR);
  c_flush_order: cover property (@(posedge clk_i) disable iff (!rst_ni)
    gct_flush.valid && gct_flush.kind == FLUSH_ORDER);

  // The same counts in the log
  final begin
    $display("MONITOR groups %0d, flushes trap %0d xret %0d refetch %0d scalar %0d order %0d",
             groups, flushes[FLUSH_TRAP], flushes[FLUSH_XRET], flushes[FLUSH_REFETCH],
             flushes[FLUSH_SCALAR], flushes[FLUSH_ORDER]);
    $display("MONITOR groups of 1 %0d, of 2 %0d, of 3 %0d, with a store and a load %0d",
             group_sizes[1], group_sizes[2], group_sizes[3], store_and_load);
    $display("MONITOR mispredicts in the last slot %0d, completed %0d, behind an older trap %0d",
             last_slot_mispredicts, last_slot_completed, last_slot_trapped);
    $display("MONITOR store drain within %0d cycles of completion, bound %0d", drain_worst,
             drain_bound);
  end

endmodule
