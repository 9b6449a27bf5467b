// Assertions of the instruction fetch unit, bound into enc_ifu.
/* verilator lint_off UNUSEDSIGNAL */  // a checker reads only the fields it checks
/* verilator lint_off SYNCASYNCNET */  // the asynchronous reset also disables the properties
module enc_ifu_chk
  import enc_pkg::*;
  import enc_ifu_pkg::*;
(
  input logic                           clk_i,
  input logic                           rst_ni,
  input logic                           redirect_valid,
  input logic                           restart,
  input logic                           walk_active_q,
  input fence_state_e                   fence_state_q,
  input logic                           miss_idle,
  input logic                           f0_issue,
  input logic                           tag_fill,
  input logic                           data_fill,
  input logic                           deliver,
  input logic                           fault_deliver,
  input logic                           miss_alloc,
  input logic                           miss_free,
  input logic                           tail_pending_q,
  input logic                           resteer,
  input vaddr_t                         expect_pc_q,
  input logic                           fetch_tail_q,
  input logic                           fetch_known,
  input logic                           stop_q,
  input logic                           out_valid_q,
  input fetch_packet_t                  out_q,
  input logic          [WINDOW_PTR_W:0] window_count,
  input fetch_packet_t                  ifu_idu_fetch_o,
  input logic                           ifu_idu_fetch_valid_o,
  input logic                           idu_ifu_fetch_ready_i,
  input iline_req_t                     ifu_dcu_iline_o,
  input logic                           dcu_ifu_iline_ready_i,
  input logic                           gct_ifu_fence_i_i,
  input logic                           ifu_gct_fence_i_done_o,
  input logic                           lsu_gct_sq_empty_i,
  input itlb_req_t                      ifu_mmu_itlb_req_o,
  input logic                           prefetch_probe,
  input logic                           prefetch_reread,
  input logic                           prefetch_alloc,
  input miss_state_e   [  NUM_MISS-1:0] miss_state,
  input logic                           f1_valid_q,
  input logic                           f1_move,
  input logic                           f2_valid_q,
  input logic                           f2_filled_q,
  input logic                           miss_drop,
  input logic                           miss_done,
  input logic          [  NUM_MISS-1:0] miss_busy_hit,
  input logic          [  NUM_MISS-1:0] miss_prefetch,
  input line_t         [  NUM_MISS-1:0] miss_line,
  input line_t                          prefetch_line,
  input prefetch_drop_t                 prefetch_drop,
  input vaddr_t                         f0_pc,
  input vaddr_t                         lookup_pc,
  input vaddr_t                         prefetch_lookup,
  input logic                           prefetch_turn,
  input logic                           page_valid_q,
  input chunk_t                         f1_chunk_q,
  input logic          [     PPN_W-1:0] f1_ppn_q,
  input logic                           f0_translate,
  input logic                           f0_known,
  input logic                           f0_page_fault,
  input logic          [     PPN_W-1:0] f0_ppn,
  input pmp_req_t                       ifu_mmu_pmp_o,
  input pmp_req_t                       prefetch_pmp,
  input logic    [FETCH_GRANULES-1:0]   mmu_ifu_pmp_fault_i,
  input sfence_t                        mmu_ifu_sfence_i,
  input iline_resp_t                    dcu_ifu_iline_i,
  input ic_tag_write_t                  fill_tag_write,
  input hyp_trap_t                      f2_htrap_q,
  input hyp_trap_t                      ifu_gct_fetch_htrap_o,
  input csr_state_t                     gct_csr_i,
  input logic                           itlb_hit,
  input logic                           itlb_hit_guest,
  input logic          [    VMID_W-1:0] itlb_hit_vmid
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // IDU HANDSHAKE
  // ==========================================================================
  a_fetch_hold :
  assert property (
    (out_valid_q && !idu_ifu_fetch_ready_i && !restart) ##1 !restart
    |-> out_valid_q && $stable(
      out_q
  ));

  a_fetch_quiet_redirect :
  assert property (redirect_valid |-> !ifu_idu_fetch_valid_o);

  a_fetch_bytes :
  assert property (
    ifu_idu_fetch_valid_o |-> (ifu_idu_fetch_o.last <= 5'd16)
                              && ({1'b0, ifu_idu_fetch_o.first} < ifu_idu_fetch_o.last)
                              && (ifu_idu_fetch_o.pc[CHUNK_OFF_W-1:0] == '0));

  a_fetch_pred_inside :
  assert property (
    ifu_idu_fetch_valid_o && ifu_idu_fetch_o.pred_taken
    |-> ifu_idu_fetch_o.pred_offset >= ifu_idu_fetch_o.first);

  // A packet cut before a refused granule is followed by that granule's fault
  logic   cut_taken_q;
  vaddr_t cut_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_taken_q <= 1'b0;
      cut_end_q   <= '0;
    end else if (restart) begin
      cut_taken_q <= 1'b0;
    end else if (ifu_idu_fetch_valid_o && idu_ifu_fetch_ready_i) begin
      cut_taken_q <= ifu_idu_fetch_o.pmp_cut;
      cut_end_q   <= ifu_idu_fetch_o.pc + VADDR_W'(ifu_idu_fetch_o.last);
    end
  end

  a_pmp_cut_packet :
  assert property (
    ifu_idu_fetch_valid_o && ifu_idu_fetch_o.pmp_cut
    |-> !ifu_idu_fetch_o.pred_taken && !ifu_idu_fetch_o.exc.valid
        && (ifu_idu_fetch_o.last < 5'd16));

  a_pmp_cut_then_fault :
  assert property (
    cut_taken_q && ifu_idu_fetch_valid_o && !restart
    |-> ifu_idu_fetch_o.exc.valid
        && (ifu_idu_fetch_o.pc + VADDR_W'(ifu_idu_fetch_o.first) == cut_end_q));

  a_stopped_quiet :
  assert property (stop_q && !restart |-> !f0_issue && !deliver);

  // Nothing follows a fetch fault until a redirect, so the trap values
  // given to the GCT are those of the oldest fetch fault
  a_fault_stops :
  assert property (fault_deliver && !restart |=> stop_q);

  a_fetch_htrap_held :
  assert property (!fault_deliver |=> $stable(ifu_gct_fetch_htrap_o));

  // A fetch never hits an entry of the other kind or of another VMID
  a_itlb_hit_same_kind :
  assert property (itlb_hit |-> (itlb_hit_guest == gct_csr_i.virt));

  a_itlb_hit_same_vmid :
  assert property (itlb_hit && gct_csr_i.virt |-> (itlb_hit_vmid == gct_csr_i.hgatp_vmid));

  a_fetch_htrap_taken :
  assert property (fault_deliver |=> (ifu_gct_fetch_htrap_o == $past(f2_htrap_q)));

  a_window_bound :
  assert property (window_count <= (WINDOW_PTR_W + 1)'(WINDOW_DEPTH));

  // F0 starts again at the expected address after a resteer, so the next
  // chunk F2 takes is the one it waits for. A resteer that F0 undoes, as
  // in a resteer loop, fails here.
  logic resteer_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resteer_wait_q <= 1'b0;
    end else if (restart) begin
      resteer_wait_q <= 1'b0;
    end else if (resteer) begin
      resteer_wait_q <= 1'b1;
    end else if (f1_move) begin
      resteer_wait_q <= 1'b0;
    end
  end

  a_resteer_progress :
  assert property (resteer_wait_q && f1_move && !restart
                   |-> (f1_chunk_q == expect_pc_q[VADDR_W-1:CHUNK_OFF_W]));

  a_tail_entry_known :
  assert property (fetch_tail_q |-> fetch_known);

  // ==========================================================================
  // ARRAYS AND MISSES
  // ==========================================================================
  a_read_not_fill :
  assert property (f0_issue |-> !tag_fill && !data_fill && !walk_active_q);

  a_line_hold :
  assert property (
    ifu_dcu_iline_o.valid && !dcu_ifu_iline_ready_i
    |=> ifu_dcu_iline_o.valid && $stable(
      ifu_dcu_iline_o
  ));

  a_alloc_free :
  assert property (miss_alloc |-> miss_free && (fence_state_q == FENCE_IDLE));

  // A chunk goes to F1 only with its translation known
  a_itlb_miss_holds :
  assert property (ifu_mmu_itlb_req_o.valid |-> !f0_issue);

  // ==========================================================================
  // FENCE.I
  // ==========================================================================
  a_fence_pulse :
  assert property (ifu_gct_fence_i_done_o |=> !ifu_gct_fence_i_done_o);

  a_fence_order :
  assert property ((fence_state_q == FENCE_DRAIN) ##1 (fence_state_q == FENCE_WALK) |-> $past(
      lsu_gct_sq_empty_i
  ) && $past(
      miss_idle
  ));

  a_fence_no_fill :
  assert property (fence_state_q == FENCE_WALK |-> !tag_fill && !data_fill);

  a_fence_requested :
  assert property (ifu_gct_fence_i_done_o |-> gct_ifu_fence_i_i || $past(gct_ifu_fence_i_i));

  // ==========================================================================
  // PREFETCH
  // ==========================================================================
  // A probe beside a held F1 chunk needs both buffers without a fill, and
  // F1 is read again and kept in place in the next cycle
  a_prefetch_probe_idle :
  assert property (prefetch_probe |-> !f0_issue && !tag_fill && !data_fill && !walk_active_q
      && (!f1_valid_q || f1_move
          || !((miss_state[0] inside {MISS_REQUEST, MISS_FILL})
               || (miss_state[1] inside {MISS_REQUEST, MISS_FILL}))));

  a_prefetch_reread :
  assert property (prefetch_probe && f1_valid_q && !f1_move
                   |=> prefetch_reread && !f1_move && !prefetch_probe && !tag_fill && !data_fill
                       && !walk_active_q);

  a_prefetch_reread_only :
  assert property (prefetch_reread |-> $past(prefetch_probe && f1_valid_q && !f1_move));

  // Only F0 starts walks, and only for its own address
  a_prefetch_no_walk :
  assert property (ifu_mmu_itlb_req_o.valid |-> ifu_mmu_itlb_req_o.vaddr == f0_pc);

  // A translated probe takes the ITLB's answer for its own address in its
  // turn, else the translation of the last issued chunk in the same page
  a_prefetch_probe_allowed :
  assert property (prefetch_probe && prefetch_turn |-> (lookup_pc == prefetch_lookup)
                   && (!f0_translate || (f0_known && !f0_page_fault)));

  a_prefetch_probe_page :
  assert property (prefetch_probe && !prefetch_turn && f0_translate |-> page_valid_q
      && (prefetch_lookup[VADDR_W-1:12] == f1_chunk_q[CHUNK_W-1:12-CHUNK_OFF_W]));

  logic [PPN_W-1:0] probe_ppn;

  assign probe_ppn = !f0_translate ? prefetch_lookup[PADDR_W-1:12]
                                   : (prefetch_turn ? f0_ppn : f1_ppn_q);

  a_prefetch_pmp_port :
  assert property (prefetch_pmp.valid |-> !f1_move);

  // A prefetch line was translated by the last probe and checked by PMP in
  // the cycle after it, and neither check refused it. A candidate waiting
  // in P2 keeps that check, and no probe starts while it waits.
  logic  probe_q;
  line_t probe_line_q;
  logic  checked_q;
  line_t checked_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_q   <= 1'b0;
      checked_q <= 1'b0;
    end else begin
      probe_q <= prefetch_probe;
      if (probe_q) begin
        checked_q <= ifu_mmu_pmp_o.valid && !f1_move
                     && (ifu_mmu_pmp_o.paddr[PADDR_W-1:LINE_OFF_W] == probe_line_q)
                     && (mmu_ifu_pmp_fault_i == '0) && ({probe_line_q, LINE_OFF_W'(0)} >= IO_LIMIT);
      end else if (prefetch_probe || prefetch_alloc) begin
        checked_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (prefetch_probe) begin
      probe_line_q <= {probe_ppn, prefetch_lookup[11:LINE_OFF_W]};
    end
    if (probe_q) begin
      checked_line_q <= probe_line_q;
    end
  end

  a_prefetch_refused :
  assert property (prefetch_alloc |-> checked_q && !probe_q && (prefetch_line == checked_line_q));

  // A demand miss that found no buffer waits until it allocates
  logic demand_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      demand_wait <= 1'b0;
    end else if (restart || miss_alloc || deliver) begin
      demand_wait <= 1'b0;
    end else if (miss_drop && !f2_filled_q && !miss_done && (miss_busy_hit == '0) && !miss_free) begin
      demand_wait <= 1'b1;
    end
  end

  a_prefetch_leaves_buffer :
  assert property (prefetch_alloc |-> miss_free && !miss_alloc && !demand_wait
      && !(miss_prefetch[0] && (miss_state[0] != MISS_IDLE))
      && !(miss_prefetch[1] && (miss_state[1] != MISS_IDLE)));

  a_prefetch_not_fencing :
  assert property (prefetch_alloc |-> (fence_state_q == FENCE_IDLE) && !gct_ifu_fence_i_i
                                      && !mmu_ifu_sfence_i.valid && !restart);

  a_prefetch_one_line :
  assert property (prefetch_alloc |-> !((miss_state[0] != MISS_IDLE) && (miss_line[0] == prefetch_line))
                                      && !((miss_state[1] != MISS_IDLE) && (miss_line[1] == prefetch_line)));

  // A prefetch fill in flight at a fence writes nothing from then on. The
  // shadow follows allocation itself, since the buffer takes the first idle one.
  logic [NUM_MISS-1:0] shadow_prefetch;
  logic [NUM_MISS-1:0] shadow_kill;
  logic [NUM_MISS-1:0] kill_now;
  logic                fence_event;
  logic                alloc_index;

  assign fence_event = mmu_ifu_sfence_i.valid || gct_ifu_fence_i_i;
  assign alloc_index = (miss_state[0] != MISS_IDLE);

  always_comb begin
    for (int index = 0; index < NUM_MISS; index++) begin
      kill_now[index] = shadow_kill[index] || (shadow_prefetch[index] && fence_event
                        && (miss_state[index] inside {MISS_REQUEST, MISS_FILL}));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_prefetch <= '0;
      shadow_kill     <= '0;
    end else begin
      shadow_kill <= kill_now;
      if (miss_alloc || prefetch_alloc) begin
        shadow_prefetch[alloc_index] <= prefetch_alloc;
        shadow_kill[alloc_index]     <= 1'b0;
      end
    end
  end

  a_prefetch_killed_quiet :
  assert property (dcu_ifu_iline_i.valid && kill_now[dcu_ifu_iline_i.buf_id]
                   |-> !data_fill && !tag_fill);

  a_prefetch_killed_no_install :
  assert property (tag_fill && fill_tag_write.value.valid |-> !kill_now[dcu_ifu_iline_i.buf_id]);

  // ==========================================================================
  // COVERAGE
  // ==========================================================================
  c_prefetch_fill :
  cover property (prefetch_alloc);
  c_prefetch_beside_demand :
  cover property (prefetch_alloc && !miss_idle);
  c_prefetch_beside_held_f1 :
  cover property (prefetch_probe && f1_valid_q && !f1_move);
  c_prefetch_waited :
  cover property (prefetch_alloc && !$past(probe_q));
  c_prefetch_itlb_miss :
  cover property (prefetch_drop.itlb_miss);
  c_prefetch_no_exec :
  cover property (prefetch_drop.no_exec);
  c_prefetch_pmp :
  cover property (prefetch_drop.pmp);
  c_prefetch_killed :
  cover property (dcu_ifu_iline_i.valid && kill_now[dcu_ifu_iline_i.buf_id]);
  c_fault :
  cover property (fault_deliver);
  c_guest_fault :
  cover property (ifu_idu_fetch_valid_o && ifu_idu_fetch_o.exc.valid
                  && (ifu_idu_fetch_o.exc.cause == EXC_INSTR_GUEST_PAGE));
  c_pmp_cut :
  cover property (ifu_idu_fetch_valid_o && ifu_idu_fetch_o.pmp_cut);
  c_both_busy :
  cover property (!miss_free && !miss_idle);
  c_tail :
  cover property (deliver && tail_pending_q);
  c_tail_resteer :
  cover property (resteer && tail_pending_q);
  c_fence_wait :
  cover property ((fence_state_q == FENCE_DRAIN) && !miss_idle);

endmodule

bind enc_ifu enc_ifu_chk u_chk (
  .*,
  .deliver        (u_f2.deliver),
  .tail_pending_q (u_f2.tail_pending_q),
  .out_q          (u_f2.out_q),
  .f2_filled_q    (u_f2.f2_filled_q),
  .miss_drop      (u_f2.miss_drop),
  .miss_busy_hit  (u_f2.miss_busy_hit),
  .itlb_hit       (u_itlb.hit),
  .itlb_hit_guest (u_itlb.hit_entry.guest),
  .itlb_hit_vmid  (u_itlb.hit_entry.vmid)
);
