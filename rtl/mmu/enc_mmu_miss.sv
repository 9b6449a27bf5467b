// Miss slots, L2 TLB lookup, walkers, PTE cache and the fill stage.
module enc_mmu_miss
  import enc_pkg::*;
  import enc_mmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // verilator lint_off UNUSEDSIGNAL
  // Only privilege, MXR, SUM and the translation registers are read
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
  input miss_req_t [NUM_LS_PIPES-1:0] ls_miss_req_i,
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
  output gfault_t                 fill_gfault_o,
  output walk_check_t             fill_check_o,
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

  // The roots are taken with the miss, so that a walk started later uses
  // the registers its context was built from.
  typedef struct packed {
    slot_state_e          state;
    walk_key_t            key;
    stage_mode_e          s1_mode;
    logic [PTE_PPN_W-1:0] s1_root;
    stage_mode_e          g_mode;
    logic [PTE_PPN_W-1:0] g_root;
    logic                 walker;
  } slot_t;

  slot_t [NUM_SLOTS-1:0] slot_q;

  // Fetch answer without a walk
  vaddr_t fetch_vaddr_q;
  result_e fetch_result_q;
  leaf_t fetch_leaf_q;
  gfault_t fetch_gfault_q;

  logic [NUM_WALKERS-1:0] walker_idle;

  assign walkers_idle_o = &walker_idle;

  function automatic stage_mode_e s1_mode(logic [3:0] mode);
    unique case (mode)
      SATP_MODE_SV39: return STAGE_SV39;
      SATP_MODE_SV48: return STAGE_SV48;
      default:        return STAGE_BARE;
    endcase
  endfunction

  function automatic stage_mode_e g_mode(logic [3:0] mode);
    unique case (mode)
      HGATP_MODE_SV39X4: return STAGE_SV39;
      HGATP_MODE_SV48X4: return STAGE_SV48;
      default:           return STAGE_BARE;
    endcase
  endfunction

  // New slot for a miss in the given context
  // verilator lint_off UNUSEDSIGNAL
  // Only the translation registers, SUM and MXR are taken
  function automatic slot_t new_slot(vpn_t vpn, tctx_t ctx, priv_e priv, logic store, logic exec,
                                     logic hlvx, logic refused, csr_state_t csr);
    slot_t slot;
    slot           = '0;
    slot.state     = SLOT_PEND;
    slot.key.vpn   = vpn;
    slot.key.ctx   = ctx;
    slot.key.check = '{
        priv: priv,
        store: store,
        exec: exec,
        hlvx: hlvx,
        sum: (ctx.kind == KIND_GUEST) ? csr.vs_sum : csr.sum,
        vs_mxr: csr.vs_mxr || csr.mxr,
        mxr: csr.mxr
    };
    slot.key.refused = refused;
    if (ctx.kind == KIND_GUEST) begin
      slot.s1_mode = s1_mode(csr.vsatp_mode);
      slot.s1_root = csr.vsatp_ppn;
      slot.g_mode  = g_mode(csr.hgatp_mode);
      slot.g_root  = csr.hgatp_ppn;
    end else begin
      slot.s1_mode = s1_mode(csr.satp_mode);
      slot.s1_root = csr.satp_ppn;
    end
    return slot;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // M0: LOOKUP SELECT
  // ==========================================================================
  // Walkers go ahead of the slots and take turns between themselves, so a
  // walker waits at most one cycle for the other.
  glookup_req_t [NUM_WALKERS-1:0] walker_lookup;
  logic         [NUM_WALKERS-1:0] walker_grant;
  logic                           turn_q;

  logic                           m0_valid;
  logic                           m0_walker_valid;
  logic                           m0_walker;
  logic                           m0_slot_valid;
  logic [$clog2(NUM_SLOTS)-1:0]   m0_slot;

  always_comb begin
    m0_walker_valid = walker_lookup[0].valid || walker_lookup[1].valid;
    m0_walker       = walker_lookup[1].valid && (!walker_lookup[0].valid || turn_q);
  end

  always_comb begin
    m0_slot_valid = 1'b0;
    m0_slot       = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (slot_q[s].state == SLOT_PEND) begin
        m0_slot_valid = 1'b1;
        m0_slot       = $clog2(NUM_SLOTS)'(s);
      end
    end
  end

  assign m0_valid = !fence_busy_i && (m0_walker_valid || m0_slot_valid);

  always_comb begin
    for (int w = 0; w < NUM_WALKERS; w++) begin
      walker_grant[w] = !fence_busy_i && m0_walker_valid && (m0_walker == w[0]);
    end
  end

  logic                         m1_valid_q;
  logic                         m1_walker_valid_q;
  logic                         m1_walker_q;
  logic [$clog2(NUM_SLOTS)-1:0] m1_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q            <= 1'b0;
      m1_valid_q        <= 1'b0;
      m1_walker_valid_q <= 1'b0;
      m1_walker_q       <= 1'b0;
      m1_slot_q         <= '0;
    end else begin
      m1_valid_q <= m0_valid;
      if (m0_valid) begin
        m1_walker_valid_q <= m0_walker_valid;
        m1_walker_q       <= m0_walker;
        m1_slot_q         <= m0_slot;
      end
      if (|walker_grant) begin
        turn_q <= !m0_walker;
      end
    end
  end

  // ==========================================================================
  // M1: L2 TLB, PTE CACHE AND JOIN
  // ==========================================================================
  logic                       m1_live;
  logic                       m1_slot_live;
  logic                       l2_hit;
  logic                       l2_use;
  logic                       l2_fetch_refused;
  logic                       m1_refused;
  leaf_t                      l2_leaf;
  ptec_hit_t                  ptec_hit;
  vpn_t                       m1_vpn;
  tctx_t                      m1_ctx;
  // verilator lint_off UNUSEDSIGNAL
  // The slot's state and walker are not needed past the lookup
  slot_t                      m1_slot;
  // verilator lint_on UNUSEDSIGNAL

  // Slot reads by index, kept inside the three slots
  logic        [L2_SET_W-1:0] m0_set;

  always_comb begin
    m1_slot = slot_q[0];
    m0_set  = slot_q[0].key.vpn[L2_SET_W-1:0];
    for (int s = 1; s < NUM_SLOTS; s++) begin
      if (m1_slot_q == $clog2(NUM_SLOTS)'(s)) begin
        m1_slot = slot_q[s];
      end
      if (m0_slot == $clog2(NUM_SLOTS)'(s)) begin
        m0_set = slot_q[s].key.vpn[L2_SET_W-1:0];
      end
    end
    if (m0_walker_valid) begin
      m0_set = walker_lookup[m0_walker].vpn[L2_SET_W-1:0];
    end
  end

  // A walker holds its lookup key until the answer
  always_comb begin
    if (m1_walker_valid_q) begin
      m1_vpn = walker_lookup[m1_walker_q].vpn;
      m1_ctx = '{kind: KIND_GSTAGE, vmid: walker_lookup[m1_walker_q].vmid, asid: asid_t'(0)};
    end else begin
      m1_vpn = m1_slot.key.vpn;
      m1_ctx = m1_slot.key.ctx;
    end
  end

  assign m1_live      = m1_valid_q && !fence_busy_i;
  assign m1_slot_live = m1_live && !m1_walker_valid_q;

  // A miss refused by a hit entry's G-stage bits takes no L2 TLB hit. The
  // ITLB keeps no G-stage bits, so the fetch slot refuses a guest entry
  // without G-stage X here and walks for the guest-page fault.
  assign l2_fetch_refused = l2_hit && (m1_slot_q == $clog2(NUM_SLOTS)'(SLOT_FETCH))
                            && (m1_slot.key.ctx.kind == KIND_GUEST) && !l2_leaf.gperm.x;
  assign m1_refused       = m1_slot.key.refused || l2_fetch_refused;
  assign l2_use           = l2_hit && !m1_refused;

  leaf_t                   fill_leaf_q;
  result_e                 fill_result_q;
  logic                    fill_valid_q;
  logic                    fill_from_walk_q;
  logic    [NUM_SLOTS-1:0] fill_slots_q;
  vaddr_t                  fill_vaddr_q;
  gfault_t                 fill_gfault_q;
  walk_check_t             fill_check_q;

  // L2 TLB fills: a finished walk's 4 KiB leaf, else a walker's G-stage leaf
  logic                    walk_fill;
  logic [NUM_WALKERS-1:0]  gfill_valid;
  leaf_t [NUM_WALKERS-1:0] gfill_leaf;
  logic                    l2_fill_valid;
  leaf_t                   l2_fill_leaf;

  assign walk_fill = fill_valid_q && fill_from_walk_q && (fill_result_q == RESULT_LEAF)
                     && (fill_leaf_q.size == PAGE_4K);

  always_comb begin
    l2_fill_valid = walk_fill || (|gfill_valid);
    l2_fill_leaf  = gfill_valid[0] ? gfill_leaf[0] : gfill_leaf[1];
    if (walk_fill) begin
      l2_fill_leaf = fill_leaf_q;
    end
  end

  enc_mmu_l2tlb u_l2tlb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .m0_valid_i  (m0_valid),
    .m0_set_i    (m0_set),
    .m1_vpn_i    (m1_vpn),
    .m1_ctx_i    (m1_ctx),
    .m1_hit_o    (l2_hit),
    .m1_leaf_o   (l2_leaf),
    .fill_valid_i(l2_fill_valid),
    .fill_leaf_i (l2_fill_leaf),
    .fence_i     (fence_i),
    .sweep_read_i(l2_sweep_read_i),
    .sweep_set_i (l2_sweep_set_i)
  );

  ptec_write_t [NUM_WALKERS-1:0] ptec_write;

  enc_mmu_ptec u_ptec (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .vpn_i  (m1_vpn),
    .ctx_i  (m1_ctx),
    .hit_o  (ptec_hit),
    .write_i(ptec_write),
    .fence_i(fence_i)
  );

  // A miss joins a walk for the same page and context, else takes the first
  // idle walker. A walk's fault can depend on the access, because a guest
  // walk checks both leaves and a host walk checks a leaf whose page is out
  // of range. A guest miss and a fetch therefore join only a walk of the
  // same access. A host load or store joins any walk of its page, and when
  // that walk faults for another access the fault record does not answer
  // it, so it misses again and walks for itself.
  logic        [NUM_WALKERS-1:0] walker_joinable;
  walk_key_t   [NUM_WALKERS-1:0] walker_key;
  logic                          join_hit;
  logic                          join_walker;
  logic                          free_hit;
  logic                          free_walker;
  walk_start_t                   start;
  logic                          m1_host_ls;  // host load or store

  assign m1_host_ls = (int'(m1_slot_q) != SLOT_FETCH) && (m1_slot.key.ctx.kind == KIND_HOST);

  always_comb begin
    join_hit    = 1'b0;
    join_walker = 1'b0;
    free_hit    = 1'b0;
    free_walker = 1'b0;
    for (int w = NUM_WALKERS - 1; w >= 0; w--) begin
      if (walker_joinable[w] && (walker_key[w].vpn == m1_slot.key.vpn)
          && (walker_key[w].ctx == m1_slot.key.ctx)
          && (m1_host_ls
              || ((walker_key[w].check == m1_slot.key.check)
                  && (walker_key[w].refused == m1_refused)))) begin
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
    start         = '0;
    start.valid   = m1_slot_live && !l2_use && !join_hit && free_hit;
    start.key     = m1_slot.key;
    start.key.refused = m1_refused;
    start.s1_mode = m1_slot.s1_mode;
    start.g_mode  = m1_slot.g_mode;
    start.g_root  = m1_slot.g_root;
    if (ptec_hit.hit) begin
      start.level     = ptec_hit.level - 1'b1;
      start.table_ppn = ptec_hit.table_ppn;
      start.g         = ptec_hit.g;
    end else begin
      start.level     = (m1_slot.s1_mode == STAGE_SV48) ? LEVEL_W'(3) : LEVEL_W'(2);
      start.table_ppn = m1_slot.s1_root;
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
  gfault_t [NUM_WALKERS-1:0] walker_gfault;
  logic    [NUM_WALKERS-1:0] walker_take;

  for (genvar w = 0; w < NUM_WALKERS; w++) begin : g_walker
    walk_start_t   walker_start;
    glookup_resp_t walker_answer;

    always_comb begin
      walker_start       = start;
      walker_start.valid = start.valid && (free_walker == w[0]);
    end

    always_comb begin
      walker_answer.valid  = m1_live && m1_walker_valid_q && (m1_walker_q == w[0]);
      walker_answer.l2_hit = l2_hit;
      walker_answer.ppn    = l2_leaf.ppn;
      walker_answer.perm   = l2_leaf.perm;
      walker_answer.ptec   = ptec_hit;
    end

    enc_mmu_walker u_walker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (walker_start),
      .kill_i        (fence_kill_i),
      .idle_o        (walker_idle[w]),
      .joinable_o    (walker_joinable[w]),
      .key_o         (walker_key[w]),
      .lookup_o      (walker_lookup[w]),
      .lookup_grant_i(walker_grant[w]),
      .lookup_resp_i (walker_answer),
      .pmp_cfg_i     (pmp_cfg_i),
      .pmp_addr_i    (pmp_addr_i),
      .pmp_ignore_i  (pmp_ignore_i),
      .read_valid_o  (walker_read_valid[w]),
      .read_paddr_o  (walker_read_paddr[w]),
      .read_ready_i  (walker_read_ready[w]),
      .resp_valid_i  (lsu_mmu_walk_resp_i.valid && (lsu_mmu_walk_resp_i.id == w[0])),
      .resp_data_i   (lsu_mmu_walk_resp_i.data),
      .resp_err_i    (lsu_mmu_walk_resp_i.err),
      .ptec_write_o  (ptec_write[w]),
      .gfill_valid_o (gfill_valid[w]),
      .gfill_leaf_o  (gfill_leaf[w]),
      .done_o        (walker_done[w]),
      .result_o      (walker_result[w]),
      .leaf_o        (walker_leaf[w]),
      .gfault_o      (walker_gfault[w]),
      .take_i        (walker_take[w])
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
  gfault_t                 fill_gfault;
  walk_check_t             fill_check;
  logic    [NUM_SLOTS-1:0] fill_slots;
  logic                    fill_from_walk;

  always_comb begin
    fill_load      = 1'b0;
    fill_result    = RESULT_LEAF;
    fill_leaf      = l2_leaf;
    fill_gfault    = '0;
    fill_check     = m1_slot.key.check;
    fill_slots     = '0;
    fill_from_walk = 1'b0;
    walker_take    = '0;
    l2_hit_lost    = m1_slot_live && l2_use;
    if (!fence_busy_i) begin
      if (|walker_done) begin
        for (int w = NUM_WALKERS - 1; w >= 0; w--) begin
          if (walker_done[w]) begin
            fill_load      = 1'b1;
            fill_result    = walker_result[w];
            fill_leaf      = walker_leaf[w];
            fill_gfault    = walker_gfault[w];
            fill_check     = walker_key[w].check;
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
        fill_gfault            = fetch_gfault_q;
        fill_check             = slot_q[SLOT_FETCH].key.check;
        fill_slots[SLOT_FETCH] = 1'b1;
      end else if (m1_slot_live && l2_use) begin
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
      fill_gfault_q    <= '0;
      fill_check_q     <= '0;
      fill_slots_q     <= '0;
      fill_from_walk_q <= 1'b0;
      fill_vaddr_q     <= '0;
    end else begin
      fill_valid_q <= fill_load;
      if (fill_load) begin
        fill_result_q    <= fill_result;
        fill_leaf_q      <= fill_leaf;
        fill_gfault_q    <= fill_gfault;
        fill_check_q     <= fill_check;
        fill_slots_q     <= fill_slots;
        fill_from_walk_q <= fill_from_walk;
        fill_vaddr_q     <= fill_slots[SLOT_FETCH] ? fetch_vaddr_q : '0;
      end
    end
  end

  assign fill_valid_o  = fill_valid_q;
  assign fill_result_o = fill_result_q;
  assign fill_leaf_o   = fill_leaf_q;
  assign fill_gfault_o = fill_gfault_q;
  assign fill_check_o  = fill_check_q;
  assign fill_slots_o  = fill_valid_q ? fill_slots_q : '0;
  assign fill_vaddr_o  = fill_vaddr_q;

  // ==========================================================================
  // SLOTS
  // ==========================================================================
  tctx_t  fetch_ctx;
  slot_t  fetch_slot;
  logic   fetch_take;
  logic   fetch_translate;
  logic   fetch_canonical;
  logic   fetch_wide;
  logic   any_walker_idle;

  always_comb begin
    if (gct_csr_i.virt) begin
      fetch_ctx = '{kind: KIND_GUEST, vmid: gct_csr_i.hgatp_vmid, asid: gct_csr_i.vsatp_asid};
    end else begin
      fetch_ctx = '{kind: KIND_HOST, vmid: vmid_t'(0), asid: gct_csr_i.satp_asid};
    end
  end

  assign fetch_slot = new_slot(
      ifu_mmu_itlb_req_i.vaddr[12+:VPN_W],
      fetch_ctx,
      gct_csr_i.priv,
      1'b0,
      1'b1,
      1'b0,
      1'b0,
      gct_csr_i
  );

  // A guest fetch under vsatp Bare uses its address as the guest physical
  // one, which must fit in the 50 bits a slot keeps.
  assign fetch_translate = (gct_csr_i.priv != PRIV_M)
                           && ((fetch_slot.s1_mode != STAGE_BARE)
                               || (fetch_slot.g_mode != STAGE_BARE));
  assign fetch_canonical = (fetch_slot.s1_mode == STAGE_BARE)
                           || canonical(ifu_mmu_itlb_req_i.vaddr, fetch_slot.s1_mode == STAGE_SV48);
  assign fetch_wide = (fetch_slot.s1_mode == STAGE_BARE) && (|ifu_mmu_itlb_req_i.vaddr[VADDR_W-1:50]);
  assign fetch_take = ifu_mmu_itlb_req_i.valid && !fence_busy_i
                      && (slot_q[SLOT_FETCH].state == SLOT_EMPTY);
  assign any_walker_idle = |walker_idle;

  // Without translation fetch gets its own page with every permission
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_vaddr_q  <= '0;
      fetch_result_q <= RESULT_LEAF;
      fetch_leaf_q   <= '0;
      fetch_gfault_q <= '0;
    end else if (fetch_take) begin
      fetch_vaddr_q      <= ifu_mmu_itlb_req_i.vaddr;
      fetch_leaf_q       <= '0;
      fetch_leaf_q.vpn   <= fetch_slot.key.vpn;
      fetch_leaf_q.kind  <= fetch_ctx.kind;
      fetch_leaf_q.vmid  <= fetch_ctx.vmid;
      fetch_leaf_q.asid  <= fetch_ctx.asid;
      fetch_leaf_q.ppn   <= ifu_mmu_itlb_req_i.vaddr[PADDR_W-1:12];
      fetch_leaf_q.size  <= PAGE_4K;
      fetch_leaf_q.perm  <= '{r: 1'b1, w: 1'b1, x: 1'b1, u: (gct_csr_i.priv == PRIV_U), d: 1'b1};
      fetch_leaf_q.gperm <= '{r: 1'b1, w: 1'b1, x: 1'b1, d: 1'b1};
      fetch_leaf_q.g     <= 1'b1;
      fetch_gfault_q     <= '{pte_read: 1'b0, gpa_shift: {2'b00, ifu_mmu_itlb_req_i.vaddr[VADDR_W-1:2]}};
      if (fetch_translate && fetch_wide) begin
        fetch_result_q <= RESULT_GUEST_PAGE_FAULT;
      end else if (fetch_translate) begin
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

      if (m0_valid && !m0_walker_valid) begin
        slot_q[m0_slot].state <= SLOT_LOOKUP;
      end

      if (l2_hit_lost) begin
        slot_q[m1_slot_q].state <= SLOT_PEND;
      end

      if (m1_slot_live && !l2_use) begin
        slot_q[m1_slot_q].key.refused <= m1_refused;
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
        slot_q[SLOT_FETCH] <= fetch_slot;
        if (!fetch_translate || !fetch_canonical || fetch_wide) begin
          slot_q[SLOT_FETCH].state <= SLOT_READY;
        end
      end

      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        if (ls_miss_i[p] && !fence_busy_i
            && ((slot_q[SLOT_LS0+p].state == SLOT_EMPTY) || fill_slots_o[SLOT_LS0+p])) begin
          slot_q[SLOT_LS0+p] <= new_slot(
              ls_miss_req_i[p].vpn,
              ls_miss_req_i[p].ctx,
              ls_miss_req_i[p].priv,
              ls_miss_req_i[p].store,
              1'b0,
              ls_miss_req_i[p].hlvx,
              ls_miss_req_i[p].gstage_refused,
              gct_csr_i
          );
        end
      end
    end
  end

endmodule
