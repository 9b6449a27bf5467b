// Miss slots, L2 TLB lookup, walkers, PTE cache and the fill stage.
module enc_mmu_miss
  import enc_pkg::*;
  import enc_mmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // verilator lint_off UNUSEDSIGNAL
  // Only privilege and satp are read
  input csr_state_t gct_csr_i,
  // verilator lint_on UNUSEDSIGNAL

  // FENCE
  input  fence_op_t                fence_i,
  input  logic                     fence_busy_i,
  input  logic                     fence_kill_i,
  input  logic                     l2_sweep_read_i,
  input  logic      [L2_SET_W-1:0] l2_sweep_set_i,
  output logic                     walkers_idle_o,

  // MISSES
  input logic      [NUM_LS_PIPES-1:0] ls_miss_i,
  input vpn_t      [NUM_LS_PIPES-1:0] ls_miss_vpn_i,
  input itlb_req_t                    ifu_mmu_itlb_req_i,

  // PMP OF THE PTE READS
  input pmp_cfg_t [NUM_PMP-1:0]                 pmp_cfg_i,
  input logic     [NUM_PMP-1:0][PMP_ADDR_W-1:0] pmp_addr_i,
  input logic     [NUM_PMP-1:0][PMP_ADDR_W-1:0] pmp_ignore_i,

  // PTE READS THROUGH LS1
  output walk_req_t  mmu_lsu_walk_req_o,
  input  logic       lsu_mmu_walk_ready_i,
  input  walk_resp_t lsu_mmu_walk_resp_i,

  // FILL STAGE
  output logic                    fill_valid_o,
  output result_e                 fill_result_o,
  output leaf_t                   fill_leaf_o,
  output logic    [NUM_SLOTS-1:0] fill_slots_o,
  output vaddr_t                  fill_vaddr_o
);

  typedef enum logic [2:0] {
    SLOT_EMPTY,
    SLOT_PEND,    // waits for an L2 TLB lookup
    SLOT_LOOKUP,  // lookup in M0 or M1, or its fill in flight
    SLOT_WAIT,    // L2 TLB miss with both walkers busy
    SLOT_WALK,    // attached to a walker
    SLOT_READY    // fetch answered without a walk
  } slot_state_e;

  typedef struct packed {
    slot_state_e          state;
    vpn_t                 vpn;
    asid_t                asid;
    logic [PTE_PPN_W-1:0] root;
    logic                 sv48;
    logic                 walker;
  } slot_t;

  slot_t [NUM_SLOTS-1:0] slot_q;

  // Fetch answer without a walk
  vaddr_t fetch_vaddr_q;
  result_e fetch_result_q;
  leaf_t fetch_leaf_q;

  logic [NUM_WALKERS-1:0] walker_idle;

  assign walkers_idle_o = &walker_idle;

  // ==========================================================================
  // M0: LOOKUP SELECT
  // ==========================================================================
  logic                         m0_valid;
  logic [$clog2(NUM_SLOTS)-1:0] m0_slot;

  always_comb begin
    m0_valid = 1'b0;
    m0_slot  = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (slot_q[s].state == SLOT_PEND) begin
        m0_valid = !fence_busy_i;
        m0_slot  = $clog2(NUM_SLOTS)'(s);
      end
    end
  end

  logic                         m1_valid_q;
  logic [$clog2(NUM_SLOTS)-1:0] m1_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
      m1_slot_q  <= '0;
    end else begin
      m1_valid_q <= m0_valid;
      if (m0_valid) begin
        m1_slot_q <= m0_slot;
      end
    end
  end

  // ==========================================================================
  // M1: L2 TLB, PTE CACHE AND JOIN
  // ==========================================================================
  logic                       m1_live;
  logic                       l2_hit;
  leaf_t                      l2_leaf;
  logic                       ptec_hit;
  // verilator lint_off UNUSEDSIGNAL
  // The slot's state and walker, and the entry's valid bit and tag, are not
  // needed past the lookup
  slot_t                      m1_slot;
  ptec_entry_t                ptec_entry;
  // verilator lint_on UNUSEDSIGNAL

  // Slot reads by index, kept inside the three slots
  logic        [L2_SET_W-1:0] m0_set;

  always_comb begin
    m1_slot = slot_q[0];
    m0_set  = slot_q[0].vpn[L2_SET_W-1:0];
    for (int s = 1; s < NUM_SLOTS; s++) begin
      if (m1_slot_q == $clog2(NUM_SLOTS)'(s)) begin
        m1_slot = slot_q[s];
      end
      if (m0_slot == $clog2(NUM_SLOTS)'(s)) begin
        m0_set = slot_q[s].vpn[L2_SET_W-1:0];
      end
    end
  end
  assign m1_live = m1_valid_q && !fence_busy_i;

  leaf_t                   fill_leaf_q;
  result_e                 fill_result_q;
  logic                    fill_valid_q;
  logic                    fill_from_walk_q;
  logic    [NUM_SLOTS-1:0] fill_slots_q;
  vaddr_t                  fill_vaddr_q;

  enc_mmu_l2tlb u_l2tlb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .m0_valid_i(m0_valid),
    .m0_set_i(m0_set),
    .m1_vpn_i(m1_slot.vpn),
    .m1_asid_i(m1_slot.asid),
    .m1_hit_o(l2_hit),
    .m1_leaf_o(l2_leaf),
    .fill_valid_i (fill_valid_q && fill_from_walk_q && (fill_result_q == RESULT_LEAF)
                   && (fill_leaf_q.size == PAGE_4K)),
    .fill_leaf_i(fill_leaf_q),
    .fence_i(fence_i),
    .sweep_read_i(l2_sweep_read_i),
    .sweep_set_i(l2_sweep_set_i)
  );

  ptec_write_t [NUM_WALKERS-1:0] ptec_write;

  enc_mmu_ptec u_ptec (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .vpn_i  (m1_slot.vpn),
    .asid_i (m1_slot.asid),
    .hit_o  (ptec_hit),
    .entry_o(ptec_entry),
    .write_i(ptec_write),
    .clear_i(fence_i.start)
  );

  // A miss joins a walk for the same page, else takes the first idle walker
  logic        [NUM_WALKERS-1:0] walker_joinable;
  vpn_t        [NUM_WALKERS-1:0] walker_vpn;
  asid_t       [NUM_WALKERS-1:0] walker_asid;
  logic                          join_hit;
  logic                          join_walker;
  logic                          free_hit;
  logic                          free_walker;
  walk_start_t                   start;

  always_comb begin
    join_hit    = 1'b0;
    join_walker = 1'b0;
    free_hit    = 1'b0;
    free_walker = 1'b0;
    for (int w = NUM_WALKERS - 1; w >= 0; w--) begin
      if (walker_joinable[w] && (walker_vpn[w] == m1_slot.vpn)
          && (walker_asid[w] == m1_slot.asid)) begin
        join_hit    = 1'b1;
        join_walker = w[0];
      end
      if (walker_idle[w]) begin
        free_hit    = 1'b1;
        free_walker = w[0];
      end
    end
  end

  always_comb begin
    start       = '0;
    start.valid = m1_live && !l2_hit && !join_hit && free_hit;
    start.vpn   = m1_slot.vpn;
    start.asid  = m1_slot.asid;
    if (ptec_hit) begin
      start.level     = ptec_entry.level - 1'b1;
      start.table_ppn = PTE_PPN_W'(ptec_entry.ppn);
      start.g         = ptec_entry.g;
    end else begin
      start.level     = m1_slot.sv48 ? LEVEL_W'(3) : LEVEL_W'(2);
      start.table_ppn = m1_slot.root;
      start.g         = 1'b0;
    end
  end

  // ==========================================================================
  // WALKERS AND THEIR READ PORT
  // ==========================================================================
  logic    [NUM_WALKERS-1:0] walker_read_valid;
  paddr_t  [NUM_WALKERS-1:0] walker_read_paddr;
  logic    [NUM_WALKERS-1:0] walker_read_ready;
  logic    [NUM_WALKERS-1:0] walker_done;
  result_e [NUM_WALKERS-1:0] walker_result;
  leaf_t   [NUM_WALKERS-1:0] walker_leaf;
  logic    [NUM_WALKERS-1:0] walker_take;

  for (genvar w = 0; w < NUM_WALKERS; w++) begin : g_walker
    walk_start_t walker_start;

    always_comb begin
      walker_start       = start;
      walker_start.valid = start.valid && (free_walker == w[0]);
    end

    enc_mmu_walker u_walker (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (walker_start),
      .kill_i      (fence_kill_i),
      .idle_o      (walker_idle[w]),
      .joinable_o  (walker_joinable[w]),
      .vpn_o       (walker_vpn[w]),
      .asid_o      (walker_asid[w]),
      .pmp_cfg_i   (pmp_cfg_i),
      .pmp_addr_i  (pmp_addr_i),
      .pmp_ignore_i(pmp_ignore_i),
      .read_valid_o(walker_read_valid[w]),
      .read_paddr_o(walker_read_paddr[w]),
      .read_ready_i(walker_read_ready[w]),
      .resp_valid_i(lsu_mmu_walk_resp_i.valid && (lsu_mmu_walk_resp_i.id == w[0])),
      .resp_data_i (lsu_mmu_walk_resp_i.data),
      .resp_err_i  (lsu_mmu_walk_resp_i.err),
      .ptec_write_o(ptec_write[w]),
      .done_o      (walker_done[w]),
      .result_o    (walker_result[w]),
      .leaf_o      (walker_leaf[w]),
      .take_i      (walker_take[w])
    );
  end

  // A request shown on the port stays there until it is taken, unless a
  // fence withdraws it.
  logic owner_valid_q;
  logic owner_q;
  logic port_owner;

  always_comb begin
    if (owner_valid_q) begin
      port_owner = owner_q;
    end else begin
      port_owner = !walker_read_valid[0];
    end
  end

  always_comb begin
    mmu_lsu_walk_req_o       = '0;
    mmu_lsu_walk_req_o.valid = walker_read_valid[port_owner];
    mmu_lsu_walk_req_o.paddr = walker_read_paddr[port_owner];
    mmu_lsu_walk_req_o.id    = port_owner;
    for (int w = 0; w < NUM_WALKERS; w++) begin
      walker_read_ready[w] = lsu_mmu_walk_ready_i && (port_owner == w[0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q <= 1'b0;
      owner_q       <= 1'b0;
    end else begin
      owner_valid_q <= mmu_lsu_walk_req_o.valid && !lsu_mmu_walk_ready_i && !fence_kill_i;
      owner_q       <= port_owner;
    end
  end

  // ==========================================================================
  // FILL STAGE
  // ==========================================================================
  // One result a cycle, a finished walk first, then a fetch answer, then an
  // L2 TLB hit. A walk waits for nothing else, so the walkers always drain.
  // A hit that loses looks the L2 TLB up again.
  logic                    fill_load;
  logic                    l2_hit_lost;
  result_e                 fill_result;
  leaf_t                   fill_leaf;
  logic    [NUM_SLOTS-1:0] fill_slots;
  logic                    fill_from_walk;

  always_comb begin
    fill_load      = 1'b0;
    fill_result    = RESULT_LEAF;
    fill_leaf      = l2_leaf;
    fill_slots     = '0;
    fill_from_walk = 1'b0;
    walker_take    = '0;
    l2_hit_lost    = m1_live && l2_hit;
    if (!fence_busy_i) begin
      if (|walker_done) begin
        for (int w = NUM_WALKERS - 1; w >= 0; w--) begin
          if (walker_done[w]) begin
            fill_load      = 1'b1;
            fill_result    = walker_result[w];
            fill_leaf      = walker_leaf[w];
            fill_from_walk = 1'b1;
            walker_take    = '0;
            walker_take[w] = 1'b1;
            for (int s = 0; s < NUM_SLOTS; s++) begin
              fill_slots[s] = (slot_q[s].state == SLOT_WALK) && (slot_q[s].walker == w[0]);
            end
          end
        end
      end else if (slot_q[SLOT_FETCH].state == SLOT_READY) begin
        fill_load              = 1'b1;
        fill_result            = fetch_result_q;
        fill_leaf              = fetch_leaf_q;
        fill_slots[SLOT_FETCH] = 1'b1;
      end else if (m1_live && l2_hit) begin
        fill_load             = 1'b1;
        fill_slots[m1_slot_q] = 1'b1;
        l2_hit_lost           = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q     <= 1'b0;
      fill_result_q    <= RESULT_LEAF;
      fill_leaf_q      <= '0;
      fill_slots_q     <= '0;
      fill_from_walk_q <= 1'b0;
      fill_vaddr_q     <= '0;
    end else begin
      fill_valid_q <= fill_load;
      if (fill_load) begin
        fill_result_q    <= fill_result;
        fill_leaf_q      <= fill_leaf;
        fill_slots_q     <= fill_slots;
        fill_from_walk_q <= fill_from_walk;
        fill_vaddr_q     <= fill_slots[SLOT_FETCH] ? fetch_vaddr_q : '0;
      end
    end
  end

  assign fill_valid_o  = fill_valid_q;
  assign fill_result_o = fill_result_q;
  assign fill_leaf_o   = fill_leaf_q;
  assign fill_slots_o  = fill_valid_q ? fill_slots_q : '0;
  assign fill_vaddr_o  = fill_vaddr_q;

  // ==========================================================================
  // SLOTS
  // ==========================================================================
  logic translate_fetch;
  logic sv48;
  logic fetch_take;
  logic any_walker_idle;

  assign sv48 = (gct_csr_i.satp_mode == SATP_MODE_SV48);
  assign translate_fetch = (gct_csr_i.satp_mode != SATP_MODE_BARE) && (gct_csr_i.priv != PRIV_M);
  assign fetch_take      = ifu_mmu_itlb_req_i.valid && !fence_busy_i
                           && (slot_q[SLOT_FETCH].state == SLOT_EMPTY);
  assign any_walker_idle = |walker_idle;

  // Without translation fetch gets its own page with every permission
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_vaddr_q  <= '0;
      fetch_result_q <= RESULT_LEAF;
      fetch_leaf_q   <= '0;
    end else if (fetch_take) begin
      fetch_vaddr_q     <= ifu_mmu_itlb_req_i.vaddr;
      fetch_leaf_q      <= '0;
      fetch_leaf_q.vpn  <= ifu_mmu_itlb_req_i.vaddr[PADDR_W-1:12];
      fetch_leaf_q.asid <= gct_csr_i.satp_asid;
      fetch_leaf_q.ppn  <= ifu_mmu_itlb_req_i.vaddr[PADDR_W-1:12];
      fetch_leaf_q.size <= PAGE_4K;
      fetch_leaf_q.perm <= '{r: 1'b1, w: 1'b1, x: 1'b1, u: (gct_csr_i.priv == PRIV_U), d: 1'b1};
      fetch_leaf_q.g    <= 1'b1;
      if (translate_fetch) begin
        fetch_result_q <= RESULT_PAGE_FAULT;
      end else if (|ifu_mmu_itlb_req_i.vaddr[VADDR_W-1:PADDR_W]) begin
        fetch_result_q <= RESULT_ACCESS_FAULT;
      end else begin
        fetch_result_q <= RESULT_LEAF;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (fence_kill_i) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_q[s].state <= SLOT_EMPTY;
      end
    end else begin
      // Ends and walker assignments
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (fill_slots_o[s]) begin
          slot_q[s].state <= SLOT_EMPTY;
        end
        if ((slot_q[s].state == SLOT_WAIT) && any_walker_idle) begin
          slot_q[s].state <= SLOT_PEND;
        end
      end

      if (m0_valid) begin
        slot_q[m0_slot].state <= SLOT_LOOKUP;
      end

      if (l2_hit_lost) begin
        slot_q[m1_slot_q].state <= SLOT_PEND;
      end

      if (m1_live && !l2_hit) begin
        if (join_hit) begin
          slot_q[m1_slot_q].state  <= SLOT_WALK;
          slot_q[m1_slot_q].walker <= join_walker;
        end else if (free_hit) begin
          slot_q[m1_slot_q].state  <= SLOT_WALK;
          slot_q[m1_slot_q].walker <= free_walker;
        end else begin
          slot_q[m1_slot_q].state <= SLOT_WAIT;
        end
      end

      // New misses, a load-pipe slot being free again in the cycle it ends
      if (fetch_take) begin
        slot_q[SLOT_FETCH].vpn  <= ifu_mmu_itlb_req_i.vaddr[PADDR_W-1:12];
        slot_q[SLOT_FETCH].asid <= gct_csr_i.satp_asid;
        slot_q[SLOT_FETCH].root <= gct_csr_i.satp_ppn;
        slot_q[SLOT_FETCH].sv48 <= sv48;
        if (translate_fetch && canonical(ifu_mmu_itlb_req_i.vaddr, sv48)) begin
          slot_q[SLOT_FETCH].state <= SLOT_PEND;
        end else begin
          slot_q[SLOT_FETCH].state <= SLOT_READY;
        end
      end

      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        if (ls_miss_i[p] && !fence_busy_i
            && ((slot_q[SLOT_LS0+p].state == SLOT_EMPTY) || fill_slots_o[SLOT_LS0+p])) begin
          slot_q[SLOT_LS0+p].state <= SLOT_PEND;
          slot_q[SLOT_LS0+p].vpn   <= ls_miss_vpn_i[p];
          slot_q[SLOT_LS0+p].asid  <= gct_csr_i.satp_asid;
          slot_q[SLOT_LS0+p].root  <= gct_csr_i.satp_ppn;
          slot_q[SLOT_LS0+p].sv48  <= sv48;
        end
      end
    end
  end

endmodule
