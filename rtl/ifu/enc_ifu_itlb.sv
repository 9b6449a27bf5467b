// ITLB of 32 fully associative 4 KiB, 2 MiB and 1 GiB host and guest entries, looked up in F0.
module enc_ifu_itlb
  import enc_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // verilator lint_off UNUSEDSIGNAL
  // Only the mode and the translation registers are read
  input csr_state_t gct_csr_i,
  // verilator lint_on UNUSEDSIGNAL

  // LOOKUP IN F0
  input  vaddr_t                 pc_i,
  output logic                   translate_o,
  output logic                   known_o,      // hit, recorded fault or no translation
  output logic       [PPN_W-1:0] ppn_o,
  output logic                   fault_o,
  output logic                   no_exec_o,    // the fault is X or U of a hit leaf
  output exc_cause_e             cause_o,
  output hyp_trap_t              htrap_o,      // with the fault

  // MISS AND FILL
  input  logic       want_i,               // F0 would issue this address
  input  logic       clear_i,              // restart forgets the recorded fault
  output itlb_req_t  ifu_mmu_itlb_req_o,
  // verilator lint_off UNUSEDSIGNAL
  // Fetch needs only X and U of a leaf, and takes GVA from its own mode
  input  itlb_fill_t mmu_ifu_itlb_fill_i,
  // verilator lint_on UNUSEDSIGNAL
  input  sfence_t    mmu_ifu_sfence_i
);

  localparam int unsigned ENTRIES = 32;
  localparam int unsigned IDX_W = 5;
  localparam int unsigned VPN_W = 38;  // VA bits 49:12
  localparam int unsigned PART_W = 9;

  // A guest entry is held only when its G stage allows execution, because
  // a fetch walk answers a G-stage refusal with a guest-page fault.
  typedef struct packed {
    logic              valid;
    logic              g;
    logic              guest;
    logic              piece;  // smaller than its VS-stage or host leaf
    page_size_e        size;
    logic [VPN_W-1:0]  vpn;
    logic [VMID_W-1:0] vmid;   // zero in host entries
    logic [ASID_W-1:0] asid;
    logic [PPN_W-1:0]  ppn;
    logic              x;
    logic              u;
  } entry_t;

  entry_t [ENTRIES-1:0] entry_q;
  logic   [  IDX_W-1:0] victim_q;

  // verilator lint_off UNUSEDSIGNAL
  // Each size compares its own part of the page number
  function automatic logic page_match(entry_t e, logic [VPN_W-1:0] vpn);
    case (e.size)
      PAGE_4K: return e.vpn == vpn;
      PAGE_2M: return e.vpn[VPN_W-1:PART_W] == vpn[VPN_W-1:PART_W];
      default: return e.vpn[VPN_W-1:2*PART_W] == vpn[VPN_W-1:2*PART_W];
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // FETCH CONTEXT
  // ==========================================================================
  // A V=1 fetch always takes both stages, and the ITLB serves it unless
  // both are Bare.
  logic              virt;
  logic              vs_on;
  logic              g_on;
  logic              paged;
  logic              sv48;
  logic              misfit;
  logic [VMID_W-1:0] ctx_vmid;
  logic [ASID_W-1:0] ctx_asid;

  assign virt  = gct_csr_i.virt;
  assign vs_on = (gct_csr_i.vsatp_mode != SATP_MODE_BARE);
  assign g_on  = (gct_csr_i.hgatp_mode != SATP_MODE_BARE);

  always_comb begin
    if (virt) begin
      translate_o = vs_on || g_on;
      paged       = vs_on;
      sv48        = (gct_csr_i.vsatp_mode == SATP_MODE_SV48);
      ctx_vmid    = gct_csr_i.hgatp_vmid;
      ctx_asid    = gct_csr_i.vsatp_asid;
    end else begin
      translate_o = (gct_csr_i.satp_mode != SATP_MODE_BARE) && (gct_csr_i.priv != PRIV_M);
      paged       = translate_o;
      sv48        = (gct_csr_i.satp_mode == SATP_MODE_SV48);
      ctx_vmid    = '0;
      ctx_asid    = gct_csr_i.satp_asid;
    end
  end

  // A guest physical address under vsatp Bare must fit the G stage
  assign misfit = (gct_csr_i.hgatp_mode == HGATP_MODE_SV39X4) ? (|pc_i[63:41]) : (|pc_i[63:50]);

  // ==========================================================================
  // LOOKUP
  // ==========================================================================
  logic               canonical;
  logic   [VPN_W-1:0] vpn;
  logic               hit;
  // verilator lint_off UNUSEDSIGNAL
  // The tag part of the hit entry is not needed past the compare
  entry_t             hit_entry;
  // verilator lint_on UNUSEDSIGNAL

  assign vpn = pc_i[12+:VPN_W];
  assign canonical   = sv48 ? ((pc_i[63:47] == '0) || (pc_i[63:47] == '1))
                            : ((pc_i[63:38] == '0) || (pc_i[63:38] == '1));

  // Lowest entry first
  always_comb begin
    hit       = 1'b0;
    hit_entry = entry_q[0];
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (entry_q[i].valid && (entry_q[i].guest == virt) && (entry_q[i].vmid == ctx_vmid)
          && page_match(
              entry_q[i], vpn
          ) && (entry_q[i].g || (entry_q[i].asid == ctx_asid))) begin
        hit       = 1'b1;
        hit_entry = entry_q[i];
      end
    end
  end

  // A walk that ended in a fault fills nothing, so its fault waits here for
  // the fetch that asked for it.
  logic                    record_valid_q;
  logic       [ VPN_W-1:0] record_vpn_q;
  priv_e                   record_priv_q;
  logic                    record_guest_q;
  logic       [VMID_W-1:0] record_vmid_q;
  logic       [ASID_W-1:0] record_asid_q;
  exc_cause_e              record_cause_q;
  logic                    record_pte_read_q;
  xlen_t                   record_gpa_shift_q;
  logic                    record_hit;

  assign record_hit = record_valid_q && (record_vpn_q == vpn) && (record_guest_q == virt)
                      && (record_vmid_q == ctx_vmid) && (record_asid_q == ctx_asid)
                      && (record_priv_q == gct_csr_i.priv);

  always_comb begin
    known_o       = 1'b1;
    fault_o       = 1'b0;
    no_exec_o     = 1'b0;
    cause_o       = EXC_INSTR_PAGE;
    htrap_o       = '0;
    htrap_o.gva   = virt;
    ppn_o         = vpn[PPN_W-1:0];
    if (translate_o) begin
      if (paged && !canonical) begin
        fault_o = 1'b1;
      end else if (!paged && misfit) begin
        fault_o           = 1'b1;
        cause_o           = EXC_INSTR_GUEST_PAGE;
        htrap_o.gpa_shift = pc_i >> 2;
      end else if (record_hit) begin
        fault_o           = 1'b1;
        cause_o           = record_cause_q;
        htrap_o.pte_read  = record_pte_read_q;
        htrap_o.gpa_shift = record_gpa_shift_q;
        // A walk keeps only the page of a final guest physical address
        if (!record_pte_read_q) begin
          htrap_o.gpa_shift[9:0] = pc_i[11:2];
        end
      end else if (hit) begin
        // S mode never runs code from a user page. Under vsatp Bare there is
        // no VS stage, and one entry serves VS and VU.
        no_exec_o = paged
                    && (!hit_entry.x || ((gct_csr_i.priv == PRIV_U) ? !hit_entry.u : hit_entry.u));
        fault_o   = no_exec_o;
        case (hit_entry.size)
          PAGE_4K: ppn_o = hit_entry.ppn;
          PAGE_2M: ppn_o = {hit_entry.ppn[PPN_W-1:PART_W], vpn[PART_W-1:0]};
          default: ppn_o = {hit_entry.ppn[PPN_W-1:2*PART_W], vpn[2*PART_W-1:0]};
        endcase
      end else begin
        known_o = 1'b0;
      end
    end
  end

  always_comb begin
    ifu_mmu_itlb_req_o       = '0;
    ifu_mmu_itlb_req_o.valid = want_i && !known_o;
    ifu_mmu_itlb_req_o.vaddr = pc_i;
  end

  // ==========================================================================
  // FILL AND FENCE
  // ==========================================================================
  logic [  IDX_W-1:0] fill_idx;
  logic               all_valid;
  logic [ENTRIES-1:0] fence_clear;
  logic               fill;

  assign fill = mmu_ifu_itlb_fill_i.valid && !mmu_ifu_itlb_fill_i.exc.valid;

  always_comb begin
    fill_idx  = victim_q;
    all_valid = 1'b1;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (!entry_q[i].valid) begin
        fill_idx  = IDX_W'(i);
        all_valid = 1'b0;
      end
    end
  end

  // A piece entry goes with every fence of its kind that has an address,
  // because the address fenced can lie in another part of its leaf.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic page;
      logic space;
      logic vmid_match;
      page = !mmu_ifu_sfence_i.has_addr || entry_q[i].piece
             || page_match(entry_q[i], mmu_ifu_sfence_i.vaddr[12+:VPN_W]);
      space = !mmu_ifu_sfence_i.has_asid
              || ((entry_q[i].asid == mmu_ifu_sfence_i.asid) && !entry_q[i].g);
      vmid_match = (entry_q[i].vmid == mmu_ifu_sfence_i.vmid);
      unique case (mmu_ifu_sfence_i.kind)
        SFENCE_HOST:  fence_clear[i] = !entry_q[i].guest && page && space;
        SFENCE_GUEST: fence_clear[i] = entry_q[i].guest && vmid_match && page && space;
        default:
        fence_clear[i] = entry_q[i].guest && (!mmu_ifu_sfence_i.has_vmid || vmid_match);
      endcase
      fence_clear[i] = fence_clear[i] && mmu_ifu_sfence_i.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q  <= '0;
      victim_q <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (fence_clear[i]) begin
          entry_q[i].valid <= 1'b0;
        end
      end
      if (fill) begin
        entry_q[fill_idx] <= '{
            valid: 1'b1,
            g: mmu_ifu_itlb_fill_i.g,
            guest: mmu_ifu_itlb_fill_i.virt,
            piece: mmu_ifu_itlb_fill_i.piece || (mmu_ifu_itlb_fill_i.size == PAGE_512G),
            size: mmu_ifu_itlb_fill_i.size,
            vpn: mmu_ifu_itlb_fill_i.vaddr[12+:VPN_W],
            vmid: mmu_ifu_itlb_fill_i.virt ? mmu_ifu_itlb_fill_i.vmid : '0,
            asid: mmu_ifu_itlb_fill_i.asid,
            ppn: mmu_ifu_itlb_fill_i.ppn,
            x: mmu_ifu_itlb_fill_i.x,
            u: mmu_ifu_itlb_fill_i.u
        };
        if (all_valid) begin
          victim_q <= victim_q + 1'b1;
        end
      end
    end
  end

  // A guest walk checks the VS-stage U bit at the privilege it started in.
  // Its fault is dropped when fetch restarted while it was in flight, because
  // the restart may have changed the privilege, and the fetch that wants the
  // page then walks again.
  logic walk_pending_q;
  logic walk_stale_q;
  logic record_take;

  assign record_take = mmu_ifu_itlb_fill_i.valid && mmu_ifu_itlb_fill_i.exc.valid
                       && !walk_stale_q && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_pending_q <= 1'b0;
      walk_stale_q   <= 1'b0;
    end else begin
      walk_pending_q <= ifu_mmu_itlb_req_o.valid || (walk_pending_q && !mmu_ifu_itlb_fill_i.valid);
      walk_stale_q   <= !mmu_ifu_itlb_fill_i.valid && (walk_stale_q || (clear_i && walk_pending_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q     <= 1'b0;
      record_vpn_q       <= '0;
      record_priv_q      <= PRIV_M;
      record_guest_q     <= 1'b0;
      record_vmid_q      <= '0;
      record_asid_q      <= '0;
      record_cause_q     <= EXC_INSTR_PAGE;
      record_pte_read_q  <= 1'b0;
      record_gpa_shift_q <= '0;
    end else if (record_take) begin
      record_valid_q     <= 1'b1;
      record_vpn_q       <= mmu_ifu_itlb_fill_i.vaddr[12+:VPN_W];
      record_priv_q      <= gct_csr_i.priv;
      record_guest_q     <= mmu_ifu_itlb_fill_i.virt;
      record_vmid_q      <= mmu_ifu_itlb_fill_i.virt ? mmu_ifu_itlb_fill_i.vmid : '0;
      record_asid_q      <= mmu_ifu_itlb_fill_i.asid;
      record_cause_q     <= mmu_ifu_itlb_fill_i.exc.cause;
      record_pte_read_q  <= mmu_ifu_itlb_fill_i.htrap.pte_read;
      record_gpa_shift_q <= mmu_ifu_itlb_fill_i.htrap.gpa_shift;
    end else if (clear_i || mmu_ifu_sfence_i.valid) begin
      record_valid_q <= 1'b0;
    end
  end

endmodule
