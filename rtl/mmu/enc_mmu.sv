// Memory management unit: DTLBs, L2 TLB, page walks, fences and PMP.
module enc_mmu
  import enc_pkg::*;
  import enc_mmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // BROADCASTS
  // verilator lint_off UNUSEDSIGNAL
  // The CSR state and flush carry fields for other units
  input csr_state_t gct_csr_i,
  input flush_t     gct_flush_i,
  // verilator lint_on UNUSEDSIGNAL

  // CSR BUS AND SFENCE
  input  csr_bus_t gct_mmu_csr_i,
  output xlen_t    mmu_gct_csr_rdata_o,
  input  sfence_t  gct_mmu_sfence_i,
  output logic     mmu_gct_sfence_done_o,
  output sfence_t  mmu_ifu_sfence_o,

  // LOAD PIPES
  input  tlb_req_t   [NUM_LS_PIPES-1:0] lsu_mmu_req_i,
  output tlb_resp_t  [NUM_LS_PIPES-1:0] mmu_lsu_resp_o,
  output logic                          mmu_lsu_fill_o,
  output walk_req_t                     mmu_lsu_walk_req_o,
  input  logic                          lsu_mmu_walk_ready_i,
  input  walk_resp_t                    lsu_mmu_walk_resp_i,

  // FETCH
  input  itlb_req_t                       ifu_mmu_itlb_req_i,
  output itlb_fill_t                      mmu_ifu_itlb_fill_o,
  input  pmp_req_t                        ifu_mmu_pmp_i,
  output logic       [FETCH_GRANULES-1:0] mmu_ifu_pmp_fault_o
);

  // ==========================================================================
  // PMP REGISTERS
  // ==========================================================================
  localparam int unsigned CFG_PER_CSR = XLEN / 8;
  localparam int unsigned ONES_W = $clog2(PMP_ADDR_W);

  pmp_cfg_t [NUM_PMP-1:0]                 pmp_cfg_q;
  logic     [NUM_PMP-1:0][PMP_ADDR_W-1:0] pmp_addr_q;
  logic     [NUM_PMP-1:0][    ONES_W-1:0] pmp_ones_q;  // trailing ones of pmpaddr
  logic     [NUM_PMP-1:0][PMP_ADDR_W-1:0] pmp_ignore;

  function automatic pmp_cfg_t legal_cfg(logic [7:0] value);
    pmp_cfg_t cfg;
    cfg          = pmp_cfg_t'(value);
    cfg.reserved = '0;
    // R=0 with W=1 is reserved; the write keeps W clear
    cfg.w        = value[1] && value[0];
    return cfg;
  endfunction

  // Trailing ones of bits 52:0, which size a NAPOT range
  function automatic logic [ONES_W-1:0] trailing_ones(logic [PMP_ADDR_W-1:0] value);
    logic [PMP_ADDR_W-1:0] below;
    logic [    ONES_W-1:0] count;
    count = '0;
    for (int k = 0; k < PMP_ADDR_W - 1; k++) begin
      below = (PMP_ADDR_W'(1) << k) - 1'b1;
      if (!value[k] && (&(value | ~below))) begin
        count = count | ONES_W'(k);
      end
    end
    if (&value[PMP_ADDR_W-2:0]) begin
      count = ONES_W'(PMP_ADDR_W - 1);
    end
    return count;
  endfunction

  // Write enables per entry; a locked entry, or the address below a locked
  // TOR entry, keeps its value
  logic [NUM_PMP-1:0] cfg_write;
  logic [NUM_PMP-1:0] addr_write;

  always_comb begin
    for (int i = 0; i < NUM_PMP; i++) begin
      logic next_tor_locked;
      next_tor_locked = 1'b0;
      if (i + 1 < NUM_PMP) begin
        next_tor_locked = pmp_cfg_q[i+1].lock && (pmp_cfg_q[i+1].mode == PMP_TOR);
      end
      cfg_write[i]  = gct_mmu_csr_i.we && !pmp_cfg_q[i].lock
                      && (gct_mmu_csr_i.addr == ((i < CFG_PER_CSR) ? CSR_PMPCFG0 : CSR_PMPCFG2));
      addr_write[i] = gct_mmu_csr_i.we && !pmp_cfg_q[i].lock && !next_tor_locked
                      && (gct_mmu_csr_i.addr == CSR_PMPADDR0 + 12'(i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pmp_cfg_q  <= '0;
      pmp_addr_q <= '0;
      pmp_ones_q <= '0;
    end else begin
      for (int i = 0; i < NUM_PMP; i++) begin
        if (cfg_write[i]) begin
          pmp_cfg_q[i] <= legal_cfg(gct_mmu_csr_i.wdata[(i%CFG_PER_CSR)*8+:8]);
        end
        if (addr_write[i]) begin
          pmp_addr_q[i] <= gct_mmu_csr_i.wdata[PMP_ADDR_W-1:0];
          pmp_ones_q[i] <= trailing_ones(gct_mmu_csr_i.wdata[PMP_ADDR_W-1:0]);
        end
      end
    end
  end

  // NAPOT leaves out the trailing ones of pmpaddr and the bit above them.
  // The size is counted when pmpaddr is written, to keep the count off the
  // paths from the address registers into the checks.
  always_comb begin
    for (int i = 0; i < NUM_PMP; i++) begin
      for (int k = 0; k < PMP_ADDR_W; k++) begin
        pmp_ignore[i][k] = (pmp_cfg_q[i].mode == PMP_NAPOT) && (ONES_W'(k) <= pmp_ones_q[i]);
      end
    end
  end

  // Read data for the addressed CSR
  always_comb begin
    mmu_gct_csr_rdata_o = '0;
    for (int i = 0; i < NUM_PMP; i++) begin
      if (gct_mmu_csr_i.addr == ((i < CFG_PER_CSR) ? CSR_PMPCFG0 : CSR_PMPCFG2)) begin
        mmu_gct_csr_rdata_o[(i%CFG_PER_CSR)*8+:8] = pmp_cfg_q[i];
      end
      if (gct_mmu_csr_i.addr == CSR_PMPADDR0 + 12'(i)) begin
        mmu_gct_csr_rdata_o = XLEN'(pmp_addr_q[i]);
      end
    end
  end

  // ==========================================================================
  // FENCES
  // ==========================================================================
  fence_op_t                  fence;
  logic                       fence_busy;
  logic                       fence_done;
  logic                       dtlb_sweep_read;
  logic      [DTLB_SET_W-1:0] dtlb_sweep_set;
  logic                       l2_sweep_read;
  logic      [  L2_SET_W-1:0] l2_sweep_set;
  logic                       walkers_idle;

  enc_mmu_fence u_fence (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .gct_mmu_sfence_i(gct_mmu_sfence_i),
    .walkers_idle_i  (walkers_idle),
    .fence_o         (fence),
    .busy_o          (fence_busy),
    .dtlb_read_o     (dtlb_sweep_read),
    .dtlb_set_o      (dtlb_sweep_set),
    .l2_read_o       (l2_sweep_read),
    .l2_set_o        (l2_sweep_set),
    .done_o          (fence_done),
    .ifu_sfence_o    (mmu_ifu_sfence_o)
  );

  assign mmu_gct_sfence_done_o = fence_done;

  // ==========================================================================
  // MISSES, WALKS AND THE FILL STAGE
  // ==========================================================================
  logic      [NUM_LS_PIPES-1:0] ls_miss;
  miss_req_t [NUM_LS_PIPES-1:0] ls_miss_req;
  logic                         fill_valid;
  result_e                      fill_result;
  leaf_t                        fill_leaf;
  gfault_t                      fill_gfault;
  walk_check_t                  fill_check;
  logic      [   NUM_SLOTS-1:0] fill_slots;
  vaddr_t                       fill_vaddr;

  enc_mmu_miss u_miss (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .gct_csr_i           (gct_csr_i),
    .fence_i             (fence),
    .fence_busy_i        (fence_busy),
    .fence_kill_i        (gct_mmu_sfence_i.valid),
    .l2_sweep_read_i     (l2_sweep_read),
    .l2_sweep_set_i      (l2_sweep_set),
    .walkers_idle_o      (walkers_idle),
    .ls_miss_i           (ls_miss),
    .ls_miss_req_i       (ls_miss_req),
    .ifu_mmu_itlb_req_i  (ifu_mmu_itlb_req_i),
    .pmp_cfg_i           (pmp_cfg_q),
    .pmp_addr_i          (pmp_addr_q),
    .pmp_ignore_i        (pmp_ignore),
    .mmu_lsu_walk_req_o  (mmu_lsu_walk_req_o),
    .lsu_mmu_walk_ready_i(lsu_mmu_walk_ready_i),
    .lsu_mmu_walk_resp_i (lsu_mmu_walk_resp_i),
    .fill_valid_o        (fill_valid),
    .fill_result_o       (fill_result),
    .fill_leaf_o         (fill_leaf),
    .fill_gfault_o       (fill_gfault),
    .fill_check_o        (fill_check),
    .fill_slots_o        (fill_slots),
    .fill_vaddr_o        (fill_vaddr)
  );

  logic fill_ls;
  logic fill_ls_leaf;

  assign fill_ls      = fill_valid && (|fill_slots[NUM_SLOTS-1:SLOT_LS0]);
  assign fill_ls_leaf = fill_ls && (fill_result == RESULT_LEAF);

  // Loads waiting on a miss recycle at every end of a load-pipe request. The
  // end of a fence is announced a cycle late, so that a load answered in A1
  // of the fence's last cycle is in the LQ when it comes.
  logic fence_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_done_q <= 1'b0;
    end else begin
      fence_done_q <= fence_done;
    end
  end

  assign mmu_lsu_fill_o = fill_ls || fence_done_q;

  // ==========================================================================
  // TRANSLATION CONTEXT
  // ==========================================================================
  // A V=1 access always takes both stages, either of which may be Bare. A
  // host access is translated below M when satp is on.
  tlb_req_t [NUM_LS_PIPES-1:0] a1_req_q;
  tctx_t    [NUM_LS_PIPES-1:0] a1_ctx;
  vpn_t     [NUM_LS_PIPES-1:0] a1_vpn;
  logic                        host_on;
  logic                        vs_on;
  logic                        g_on;

  assign host_on = (gct_csr_i.satp_mode != SATP_MODE_BARE);
  assign vs_on   = (gct_csr_i.vsatp_mode != SATP_MODE_BARE);
  assign g_on    = (gct_csr_i.hgatp_mode != SATP_MODE_BARE);

  always_comb begin
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      a1_vpn[p] = a1_req_q[p].vaddr[12+:VPN_W];
      a1_ctx[p] = '{kind: KIND_HOST, vmid: '0, asid: gct_csr_i.satp_asid};
      if (a1_req_q[p].ctx.virt) begin
        a1_ctx[p] = '{kind: KIND_GUEST, vmid: gct_csr_i.hgatp_vmid, asid: gct_csr_i.vsatp_asid};
      end
    end
  end

  // ==========================================================================
  // DTLBS
  // ==========================================================================
  logic   [NUM_LS_PIPES-1:0]                 a0_valid;
  logic   [NUM_LS_PIPES-1:0][DTLB_SET_W-1:0] a0_set;
  logic   [NUM_LS_PIPES-1:0]                 a1_drop;
  logic   [NUM_LS_PIPES-1:0]                 dtlb_hit;
  ppn_t   [NUM_LS_PIPES-1:0]                 dtlb_ppn;
  perm_t  [NUM_LS_PIPES-1:0]                 dtlb_perm;
  gperm_t [NUM_LS_PIPES-1:0]                 dtlb_gperm;
  logic   [NUM_LS_PIPES-1:0]                 stlb_hit;
  ppn_t   [NUM_LS_PIPES-1:0]                 stlb_ppn;
  perm_t  [NUM_LS_PIPES-1:0]                 stlb_perm;
  gperm_t [NUM_LS_PIPES-1:0]                 stlb_gperm;

  always_comb begin
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      a0_valid[p] = lsu_mmu_req_i[p].valid;
      a0_set[p]   = lsu_mmu_req_i[p].vaddr[12+:DTLB_SET_W];
    end
  end

  enc_mmu_dtlb u_dtlb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .a0_valid_i  (a0_valid),
    .a0_set_i    (a0_set),
    .a1_vpn_i    (a1_vpn),
    .a1_ctx_i    (a1_ctx),
    .a1_hit_o    (dtlb_hit),
    .a1_ppn_o    (dtlb_ppn),
    .a1_perm_o   (dtlb_perm),
    .a1_gperm_o  (dtlb_gperm),
    .a1_drop_i   (a1_drop & dtlb_hit),
    .fill_valid_i(fill_ls_leaf && (fill_leaf.size == PAGE_4K)),
    .fill_leaf_i (fill_leaf),
    .fence_i     (fence),
    .sweep_read_i(dtlb_sweep_read),
    .sweep_set_i (dtlb_sweep_set)
  );

  enc_mmu_stlb u_stlb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .a1_vpn_i    (a1_vpn),
    .a1_ctx_i    (a1_ctx),
    .a1_hit_o    (stlb_hit),
    .a1_ppn_o    (stlb_ppn),
    .a1_perm_o   (stlb_perm),
    .a1_gperm_o  (stlb_gperm),
    .a1_drop_i   (a1_drop & ~dtlb_hit),
    .fill_valid_i(fill_ls_leaf && (fill_leaf.size != PAGE_4K)),
    .fill_leaf_i (fill_leaf),
    .fence_i     (fence)
  );

  // ==========================================================================
  // FAULT RECORDS
  // ==========================================================================
  // A walk that ends in a fault fills nothing, so the fault waits here for
  // the recycled access. Host records hold VMID 0, like host entries. A
  // walk's fault can depend on the access that started it, so a record
  // answers only an access with the same check.
  typedef struct packed {
    logic        valid;
    result_e     result;
    logic        guest;
    vmid_t       vmid;
    asid_t       asid;
    vpn_t        vpn;
    walk_check_t check;
    gfault_t     gfault;
  } record_t;

  record_t [NUM_RECORDS-1:0] record_q;
  logic                      record_next_q;
  logic                      fill_guest;

  assign fill_guest = (fill_leaf.kind == KIND_GUEST);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q      <= '0;
      record_next_q <= 1'b0;
    end else if (gct_flush_i.valid || fence_busy) begin
      record_q <= '0;
    end else if (fill_ls && (fill_result != RESULT_LEAF)) begin
      record_q[record_next_q] <= '{
          valid: 1'b1,
          result: fill_result,
          guest: fill_guest,
          vmid: fill_guest ? fill_leaf.vmid : '0,
          asid: fill_leaf.asid,
          vpn: fill_leaf.vpn,
          check: fill_check,
          gfault: fill_gfault
      };
      record_next_q <= !record_next_q;
    end
  end

  // ==========================================================================
  // LOAD PIPES
  // ==========================================================================
  for (genvar p = 0; p < NUM_LS_PIPES; p++) begin : g_pipe
    typedef struct packed {
      logic      valid;
      logic      miss;
      logic      refused;  // G-stage bits of a hit entry refused the access
      vpn_t      vpn;
      tctx_t     ctx;
      priv_e     priv;
      logic      hlvx;
      paddr_t    paddr;
      exc_t      exc;
      gfault_t   gfault;
      logic      store;
      mem_size_e size;
    } a2_state_t;

    a2_state_t a1_next;
    a2_state_t a2_q;
    walk_check_t a1_check;
    logic      a1_record_hit;
    result_e   a1_record_result;
    gfault_t   a1_record_gfault;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        a1_req_q[p] <= '0;
      end else begin
        a1_req_q[p] <= lsu_mmu_req_i[p];
      end
    end

    // Check of an access as its walk would make it
    always_comb begin
      a1_check = '{
          priv: a1_req_q[p].ctx.virt ? a1_req_q[p].ctx.priv : gct_csr_i.ls_priv,
          store: a1_req_q[p].store,
          exec: 1'b0,
          hlvx: a1_req_q[p].ctx.hlvx,
          sum: a1_req_q[p].ctx.virt ? gct_csr_i.vs_sum : gct_csr_i.sum,
          vs_mxr: gct_csr_i.vs_mxr || gct_csr_i.mxr,
          mxr: gct_csr_i.mxr
      };
    end

    always_comb begin
      a1_record_hit    = 1'b0;
      a1_record_result = RESULT_PAGE_FAULT;
      a1_record_gfault = '0;
      for (int r = 0; r < NUM_RECORDS; r++) begin
        if (record_q[r].valid && (record_q[r].vpn == a1_vpn[p])
            && (record_q[r].guest == (a1_ctx[p].kind == KIND_GUEST))
            && (record_q[r].vmid == a1_ctx[p].vmid) && (record_q[r].asid == a1_ctx[p].asid)
            && (record_q[r].check == a1_check)) begin
          a1_record_hit    = 1'b1;
          a1_record_result = record_q[r].result;
          a1_record_gfault = record_q[r].gfault;
        end
      end
    end

    // A1: translation and leaf checks in priority order. The VS-stage or
    // host bits fault at once. A refusal by the G-stage bits of a hit is
    // sent to the walk side as a miss, whose walk finds the guest physical
    // address for the guest-page fault.
    always_comb begin
      acc_ctx_t  ctx;
      priv_e     priv;
      logic      store;
      logic      hit;
      ppn_t      ppn;
      perm_t     perm;
      gperm_t    gperm;
      logic      translated;
      logic      identity;
      logic      sv48;
      logic      vs_allow;
      logic      g_allow;
      logic      misfit;
      exc_cause_e page_cause;
      exc_cause_e access_cause;
      exc_cause_e guest_cause;

      ctx          = a1_req_q[p].ctx;
      store        = a1_req_q[p].store;
      // A host access is always an ordinary one, at the load-store privilege
      priv         = ctx.virt ? ctx.priv : gct_csr_i.ls_priv;
      hit          = dtlb_hit[p] || stlb_hit[p];
      ppn          = dtlb_hit[p] ? dtlb_ppn[p] : stlb_ppn[p];
      perm         = dtlb_hit[p] ? dtlb_perm[p] : stlb_perm[p];
      gperm        = dtlb_hit[p] ? dtlb_gperm[p] : stlb_gperm[p];
      page_cause   = store ? EXC_STORE_PAGE : EXC_LOAD_PAGE;
      access_cause = store ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
      guest_cause  = store ? EXC_STORE_GUEST_PAGE : EXC_LOAD_GUEST_PAGE;

      // Mode of this access
      if (ctx.virt) begin
        translated = vs_on;
        identity   = !vs_on && !g_on;
        sv48       = (gct_csr_i.vsatp_mode == SATP_MODE_SV48);
      end else begin
        translated = host_on && (priv != PRIV_M);
        identity   = !translated;
        sv48       = (gct_csr_i.satp_mode == SATP_MODE_SV48);
      end

      // A guest physical address under vsatp Bare must fit the G stage
      misfit = (gct_csr_i.hgatp_mode == HGATP_MODE_SV39X4) ? (|a1_req_q[p].vaddr[63:41])
                                                           : (|a1_req_q[p].vaddr[63:50]);

      // VS-stage or host bits. Under vsatp Bare there is no VS stage, and one
      // entry serves VS and VU.
      if (ctx.virt && !vs_on) begin
        vs_allow = 1'b1;
      end else if (ctx.hlvx) begin
        vs_allow = perm.x && ((priv == PRIV_U) ? perm.u : (!perm.u || gct_csr_i.vs_sum));
      end else if (ctx.virt) begin
        vs_allow =
            leaf_allows(perm, store, priv, gct_csr_i.vs_sum, gct_csr_i.vs_mxr || gct_csr_i.mxr);
      end else begin
        vs_allow = leaf_allows(perm, store, priv, gct_csr_i.sum, gct_csr_i.mxr);
      end

      // G-stage bits of a guest entry
      if (ctx.hlvx) begin
        g_allow = gperm.x;
      end else if (store) begin
        g_allow = gperm.w && gperm.d;
      end else begin
        g_allow = gperm.r || (gperm.x && gct_csr_i.mxr);
      end
      g_allow = g_allow || !ctx.virt;

      a1_next         = '0;
      a1_next.valid   = a1_req_q[p].valid;
      a1_next.store   = store;
      a1_next.size    = a1_req_q[p].size;
      a1_next.vpn     = a1_vpn[p];
      a1_next.ctx     = a1_ctx[p];
      a1_next.priv    = priv;
      a1_next.hlvx    = ctx.hlvx;
      a1_next.paddr   = a1_req_q[p].vaddr[PADDR_W-1:0];
      a1_next.exc.cause = page_cause;
      a1_drop[p]      = 1'b0;
      if (identity) begin
        a1_next.exc.valid = |a1_req_q[p].vaddr[VADDR_W-1:PADDR_W];
        a1_next.exc.cause = access_cause;
      end else if (translated && !canonical(a1_req_q[p].vaddr, sv48)) begin
        a1_next.exc.valid = 1'b1;
      end else if (!translated && misfit) begin
        a1_next.exc.valid        = 1'b1;
        a1_next.exc.cause        = guest_cause;
        a1_next.gfault.gpa_shift = a1_req_q[p].vaddr >> 2;
      end else if (a1_record_hit) begin
        a1_next.exc.valid = 1'b1;
        if (a1_record_result == RESULT_ACCESS_FAULT) begin
          a1_next.exc.cause = access_cause;
        end else if (a1_record_result == RESULT_GUEST_PAGE_FAULT) begin
          a1_next.exc.cause = guest_cause;
          a1_next.gfault    = a1_record_gfault;
          // A walk keeps only the page of a final guest physical address,
          // whose offset is that of the access.
          if (!a1_record_gfault.pte_read) begin
            a1_next.gfault.gpa_shift[9:0] = a1_req_q[p].vaddr[11:2];
          end
        end
      end else if (fence_busy || !hit) begin
        a1_next.miss = 1'b1;
      end else if (!vs_allow) begin
        a1_next.exc.valid = 1'b1;
      end else if (!g_allow) begin
        a1_next.miss    = 1'b1;
        a1_next.refused = 1'b1;
        a1_drop[p]      = a1_req_q[p].valid;
      end else begin
        a1_next.paddr = {ppn, a1_req_q[p].vaddr[11:0]};
      end
      a1_next.exc.valid = a1_next.exc.valid && a1_req_q[p].valid;
      a1_next.miss      = a1_next.miss && a1_req_q[p].valid;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        a2_q <= '0;
      end else begin
        a2_q <= a1_next;
      end
    end

    // A2: PMP on every granule of the access. A doubleword whose two words
    // have different lowest matching entries matches one of them only in
    // part, which the privileged architecture refuses.
    logic [1:0] allow;
    logic       split;

    enc_mmu_pmp_check #(
      .GRANULES(2)
    ) u_pmp (
      .cfg_i   (pmp_cfg_q),
      .addr_i  (pmp_addr_q),
      .ignore_i(pmp_ignore),
      .paddr_i (a2_q.paddr),
      .priv_i  (a2_q.priv),
      .access_i(a2_q.store ? ACCESS_WRITE : ACCESS_READ),
      .allow_o (allow),
      .split_o (split)
    );

    always_comb begin
      logic pmp_fault;
      pmp_fault               = !allow[0] || ((a2_q.size == SIZE_D) && (!allow[1] || split));

      mmu_lsu_resp_o[p]       = '0;
      mmu_lsu_resp_o[p].valid = a2_q.valid;
      mmu_lsu_resp_o[p].miss  = a2_q.miss;
      mmu_lsu_resp_o[p].paddr = a2_q.paddr;
      mmu_lsu_resp_o[p].io    = (a2_q.paddr < IO_LIMIT);
      mmu_lsu_resp_o[p].exc   = a2_q.exc;
      mmu_lsu_resp_o[p].htrap.pte_read  = a2_q.gfault.pte_read;
      mmu_lsu_resp_o[p].htrap.gpa_shift = a2_q.gfault.gpa_shift;
      if (a2_q.valid && !a2_q.exc.valid && !a2_q.miss && pmp_fault) begin
        mmu_lsu_resp_o[p].exc.valid = 1'b1;
        mmu_lsu_resp_o[p].exc.cause = a2_q.store ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
      end
    end

    always_comb begin
      ls_miss[p]                    = a2_q.valid && a2_q.miss;
      ls_miss_req[p].vpn            = a2_q.vpn;
      ls_miss_req[p].ctx            = a2_q.ctx;
      ls_miss_req[p].priv           = a2_q.priv;
      ls_miss_req[p].store          = a2_q.store;
      ls_miss_req[p].hlvx           = a2_q.hlvx;
      ls_miss_req[p].gstage_refused = a2_q.refused;
    end
  end

  // ==========================================================================
  // FETCH
  // ==========================================================================
  // Every granule of the chunk; fetch from I/O space is refused as well
  logic [FETCH_GRANULES-1:0] fetch_allow;
  // verilator lint_off UNUSEDSIGNAL
  // Each fetch granule is judged alone
  logic                      fetch_split;
  // verilator lint_on UNUSEDSIGNAL

  enc_mmu_pmp_check #(
    .GRANULES(FETCH_GRANULES)
  ) u_pmp_fetch (
    .cfg_i   (pmp_cfg_q),
    .addr_i  (pmp_addr_q),
    .ignore_i(pmp_ignore),
    .paddr_i (ifu_mmu_pmp_i.paddr),
    .priv_i  (gct_csr_i.priv),
    .access_i(ACCESS_EXEC),
    .allow_o (fetch_allow),
    .split_o (fetch_split)
  );

  for (genvar g = 0; g < FETCH_GRANULES; g++) begin : g_fetch
    assign mmu_ifu_pmp_fault_o[g] = ifu_mmu_pmp_i.valid
                                    && (!fetch_allow[g] || (ifu_mmu_pmp_i.paddr < IO_LIMIT));
  end

  always_comb begin
    logic fault;
    fault                             = (fill_result != RESULT_LEAF);
    mmu_ifu_itlb_fill_o               = '0;
    mmu_ifu_itlb_fill_o.valid         = fill_valid && fill_slots[SLOT_FETCH];
    mmu_ifu_itlb_fill_o.vaddr         = fill_vaddr;
    mmu_ifu_itlb_fill_o.ppn           = fill_leaf.ppn;
    mmu_ifu_itlb_fill_o.size          = fill_leaf.size;
    mmu_ifu_itlb_fill_o.r             = fill_leaf.perm.r;
    mmu_ifu_itlb_fill_o.w             = fill_leaf.perm.w;
    mmu_ifu_itlb_fill_o.x             = fill_leaf.perm.x;
    mmu_ifu_itlb_fill_o.u             = fill_leaf.perm.u;
    mmu_ifu_itlb_fill_o.g             = fill_leaf.g;
    mmu_ifu_itlb_fill_o.asid          = fill_leaf.asid;
    mmu_ifu_itlb_fill_o.virt          = fill_guest;
    mmu_ifu_itlb_fill_o.vmid          = fill_guest ? fill_leaf.vmid : '0;
    mmu_ifu_itlb_fill_o.piece         = fill_leaf.piece || (fill_leaf.size == PAGE_512G);
    mmu_ifu_itlb_fill_o.exc.valid     = fault;
    mmu_ifu_itlb_fill_o.exc.cause     = EXC_INSTR_PAGE;
    mmu_ifu_itlb_fill_o.htrap.gva     = fault && fill_guest;
    if (fill_result == RESULT_ACCESS_FAULT) begin
      mmu_ifu_itlb_fill_o.exc.cause = EXC_INSTR_ACCESS;
    end else if (fill_result == RESULT_GUEST_PAGE_FAULT) begin
      mmu_ifu_itlb_fill_o.exc.cause       = EXC_INSTR_GUEST_PAGE;
      mmu_ifu_itlb_fill_o.htrap.pte_read  = fill_gfault.pte_read;
      mmu_ifu_itlb_fill_o.htrap.gpa_shift = fill_gfault.gpa_shift;
    end
  end

endmodule
