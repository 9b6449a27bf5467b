// Memory management unit: Bare-mode translation, PMP registers and checks.
module enc_mmu
  import enc_pkg::*;
  import enc_mmu_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // BROADCASTS
  // verilator lint_off UNUSEDSIGNAL
  // Only privilege and translation mode matter until the TLBs are built
  input  csr_state_t                        gct_csr_i,
  input  flush_t                            gct_flush_i,
  // verilator lint_on UNUSEDSIGNAL

  // CSR BUS AND SFENCE
  input  csr_bus_t                          gct_mmu_csr_i,
  output xlen_t                             mmu_gct_csr_rdata_o,
  input  sfence_t                           gct_mmu_sfence_i,
  output logic                              mmu_gct_sfence_done_o,
  output sfence_t                           mmu_ifu_sfence_o,

  // LOAD PIPES
  input  tlb_req_t  [NUM_LS_PIPES-1:0]      lsu_mmu_req_i,
  output tlb_resp_t [NUM_LS_PIPES-1:0]      mmu_lsu_resp_o,
  output logic                              mmu_lsu_fill_o,
  output walk_req_t                         mmu_lsu_walk_req_o,
  // verilator lint_off UNUSEDSIGNAL
  // Walker reads come with the table walkers
  input  logic                              lsu_mmu_walk_ready_i,
  input  walk_resp_t                        lsu_mmu_walk_resp_i,
  // verilator lint_on UNUSEDSIGNAL

  // FETCH
  input  itlb_req_t                         ifu_mmu_itlb_req_i,
  output itlb_fill_t                        mmu_ifu_itlb_fill_o,
  input  pmp_req_t                          ifu_mmu_pmp_i,
  output logic                              mmu_ifu_pmp_fault_o
);

  // ==========================================================================
  // PMP REGISTERS
  // ==========================================================================
  localparam int unsigned CFG_PER_CSR = XLEN / 8;

  pmp_cfg_t [NUM_PMP-1:0]                  pmp_cfg_q;
  logic     [NUM_PMP-1:0][PMP_ADDR_W-1:0]  pmp_addr_q;

  function automatic pmp_cfg_t legal_cfg(logic [7:0] value);
    pmp_cfg_t cfg;
    cfg          = pmp_cfg_t'(value);
    cfg.reserved = '0;
    // R=0 with W=1 is reserved; the write keeps W clear
    cfg.w        = value[1] && value[0];
    return cfg;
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
    end else begin
      for (int i = 0; i < NUM_PMP; i++) begin
        if (cfg_write[i]) begin
          pmp_cfg_q[i] <= legal_cfg(gct_mmu_csr_i.wdata[(i % CFG_PER_CSR)*8 +: 8]);
        end
        if (addr_write[i]) begin
          pmp_addr_q[i] <= gct_mmu_csr_i.wdata[PMP_ADDR_W-1:0];
        end
      end
    end
  end

  // Read data for the addressed CSR
  always_comb begin
    mmu_gct_csr_rdata_o = '0;
    for (int i = 0; i < NUM_PMP; i++) begin
      if (gct_mmu_csr_i.addr == ((i < CFG_PER_CSR) ? CSR_PMPCFG0 : CSR_PMPCFG2)) begin
        mmu_gct_csr_rdata_o[(i % CFG_PER_CSR)*8 +: 8] = pmp_cfg_q[i];
      end
      if (gct_mmu_csr_i.addr == CSR_PMPADDR0 + 12'(i)) begin
        mmu_gct_csr_rdata_o = XLEN'(pmp_addr_q[i]);
      end
    end
  end

  // ==========================================================================
  // LOAD PIPE TRANSLATION
  // ==========================================================================
  // Translated modes fault until the TLBs and walkers are built, so no
  // access ever runs untranslated by mistake.
  logic ls_translated;
  logic fetch_translated;

  assign ls_translated    = (gct_csr_i.satp_mode != SATP_MODE_BARE)
                            && (gct_csr_i.ls_priv != PRIV_M);
  assign fetch_translated = (gct_csr_i.satp_mode != SATP_MODE_BARE)
                            && (gct_csr_i.priv != PRIV_M);

  for (genvar p = 0; p < NUM_LS_PIPES; p++) begin : g_pipe
    // verilator lint_off UNUSEDSIGNAL
    // The exec flag is for checks without a walk, never set by the load pipes
    tlb_req_t  a1_req_q;
    // verilator lint_on UNUSEDSIGNAL
    logic      a1_allow;
    logic      a1_range_fault;
    tlb_resp_t a2_resp_q;
    paddr_t    a1_paddr;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        a1_req_q <= '0;
      end else begin
        a1_req_q <= lsu_mmu_req_i[p];
      end
    end

    assign a1_paddr       = a1_req_q.vaddr[PADDR_W-1:0];
    assign a1_range_fault = |a1_req_q.vaddr[VADDR_W-1:PADDR_W];

    enc_mmu_pmp_check u_pmp (
      .cfg_i    (pmp_cfg_q),
      .addr_i   (pmp_addr_q),
      .paddr_i  (a1_paddr),
      .priv_i   (gct_csr_i.ls_priv),
      .access_i (a1_req_q.store ? ACCESS_WRITE : ACCESS_READ),
      .allow_o  (a1_allow)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        a2_resp_q <= '0;
      end else begin
        a2_resp_q           <= '0;
        a2_resp_q.valid     <= a1_req_q.valid;
        a2_resp_q.miss      <= 1'b0;
        a2_resp_q.paddr     <= a1_paddr;
        a2_resp_q.io        <= (a1_paddr < IO_LIMIT);
        a2_resp_q.exc.valid <= a1_req_q.valid
                               && (a1_range_fault || ls_translated || !a1_allow);
        a2_resp_q.exc.cause <= a1_req_q.store ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
      end
    end

    assign mmu_lsu_resp_o[p] = a2_resp_q;
  end

  // ==========================================================================
  // FETCH
  // ==========================================================================
  logic fetch_allow;

  enc_mmu_pmp_check u_pmp_fetch (
    .cfg_i    (pmp_cfg_q),
    .addr_i   (pmp_addr_q),
    .paddr_i  (ifu_mmu_pmp_i.paddr),
    .priv_i   (gct_csr_i.priv),
    .access_i (ACCESS_EXEC),
    .allow_o  (fetch_allow)
  );

  // Fetch from I/O space is refused as well
  assign mmu_ifu_pmp_fault_o = ifu_mmu_pmp_i.valid
                               && (!fetch_allow || (ifu_mmu_pmp_i.paddr < IO_LIMIT));

  // Bare-mode ITLB fill one cycle after the miss. The page carries every
  // permission and the U bit of the current mode, so the fetch checks pass.
  itlb_fill_t itlb_fill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itlb_fill_q <= '0;
    end else begin
      itlb_fill_q           <= '0;
      itlb_fill_q.valid     <= ifu_mmu_itlb_req_i.valid;
      itlb_fill_q.vaddr     <= ifu_mmu_itlb_req_i.vaddr;
      itlb_fill_q.ppn       <= ifu_mmu_itlb_req_i.vaddr[PADDR_W-1:12];
      itlb_fill_q.size      <= PAGE_4K;
      itlb_fill_q.r         <= 1'b1;
      itlb_fill_q.w         <= 1'b1;
      itlb_fill_q.x         <= 1'b1;
      itlb_fill_q.u         <= (gct_csr_i.priv == PRIV_U);
      itlb_fill_q.g         <= 1'b1;
      itlb_fill_q.exc.valid <= ifu_mmu_itlb_req_i.valid
                               && (fetch_translated
                                   || |ifu_mmu_itlb_req_i.vaddr[VADDR_W-1:PADDR_W]);
      itlb_fill_q.exc.cause <= EXC_INSTR_ACCESS;
    end
  end

  assign mmu_ifu_itlb_fill_o = itlb_fill_q;

  // ==========================================================================
  // SFENCE AND IDLE CHANNELS
  // ==========================================================================
  // Nothing is cached yet, so SFENCE.VMA is done in the next cycle; the IFU
  // still gets it for its ITLB.
  sfence_t sfence_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sfence_q <= '0;
    end else begin
      sfence_q <= gct_mmu_sfence_i;
    end
  end

  assign mmu_gct_sfence_done_o = sfence_q.valid;
  assign mmu_ifu_sfence_o      = sfence_q;
  assign mmu_lsu_fill_o        = 1'b0;
  assign mmu_lsu_walk_req_o    = '0;

endmodule
