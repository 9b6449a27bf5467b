// ITLB of 32 fully associative 4 KiB, 2 MiB and 1 GiB entries, looked up in F0.
module enc_ifu_itlb
  import enc_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // verilator lint_off UNUSEDSIGNAL
  // Only privilege and satp are read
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

  // MISS AND FILL
  input  logic       want_i,               // F0 would issue this address
  input  logic       clear_i,              // restart forgets the recorded fault
  output itlb_req_t  ifu_mmu_itlb_req_o,
  // verilator lint_off UNUSEDSIGNAL
  // Fetch needs only X and U of a leaf
  input  itlb_fill_t mmu_ifu_itlb_fill_i,
  // verilator lint_on UNUSEDSIGNAL
  input  sfence_t    mmu_ifu_sfence_i
);

  localparam int unsigned ENTRIES = 32;
  localparam int unsigned IDX_W = 5;
  localparam int unsigned VPN_W = PPN_W;
  localparam int unsigned PART_W = 9;

  typedef struct packed {
    logic              valid;
    logic              g;
    logic              piece;  // 1 GiB of a 512 GiB page
    page_size_e        size;
    logic [VPN_W-1:0]  vpn;
    logic [ASID_W-1:0] asid;
    logic [PPN_W-1:0]  ppn;
    logic              x;
    logic              u;
  } entry_t;

  entry_t [ENTRIES-1:0] entry_q;
  logic   [  IDX_W-1:0] victim_q;

  // verilator lint_off UNUSEDSIGNAL
  // Each size compares its own part of the page number
  function automatic logic page_match(entry_t e, logic [VPN_W-1:0] vpn, logic fence_piece);
    if (fence_piece) begin
      return e.vpn[VPN_W-1:3*PART_W] == vpn[VPN_W-1:3*PART_W];
    end
    case (e.size)
      PAGE_4K: return e.vpn == vpn;
      PAGE_2M: return e.vpn[VPN_W-1:PART_W] == vpn[VPN_W-1:PART_W];
      default: return e.vpn[VPN_W-1:2*PART_W] == vpn[VPN_W-1:2*PART_W];
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // LOOKUP
  // ==========================================================================
  logic               sv48;
  logic               canonical;
  logic   [VPN_W-1:0] vpn;
  logic               hit;
  // verilator lint_off UNUSEDSIGNAL
  // The tag part of the hit entry is not needed past the compare
  entry_t             hit_entry;
  // verilator lint_on UNUSEDSIGNAL

  assign translate_o = (gct_csr_i.satp_mode != SATP_MODE_BARE) && (gct_csr_i.priv != PRIV_M);
  assign sv48 = (gct_csr_i.satp_mode == SATP_MODE_SV48);
  assign vpn = pc_i[PADDR_W-1:12];
  assign canonical   = sv48 ? ((pc_i[63:47] == '0) || (pc_i[63:47] == '1))
                            : ((pc_i[63:38] == '0) || (pc_i[63:38] == '1));

  // Lowest entry first
  always_comb begin
    hit       = 1'b0;
    hit_entry = entry_q[0];
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (entry_q[i].valid && page_match(
              entry_q[i], vpn, 1'b0
          ) && (entry_q[i].g || (entry_q[i].asid == gct_csr_i.satp_asid))) begin
        hit       = 1'b1;
        hit_entry = entry_q[i];
      end
    end
  end

  // A walk that ended in a fault fills nothing, so its fault waits here for
  // the fetch that asked for it.
  logic                    record_valid_q;
  logic       [ VPN_W-1:0] record_vpn_q;
  logic       [ASID_W-1:0] record_asid_q;
  exc_cause_e              record_cause_q;
  logic                    record_hit;

  assign record_hit = record_valid_q && (record_vpn_q == vpn)
                      && (record_asid_q == gct_csr_i.satp_asid);

  always_comb begin
    known_o   = 1'b1;
    fault_o   = 1'b0;
    no_exec_o = 1'b0;
    cause_o = EXC_INSTR_PAGE;
    ppn_o   = vpn;
    if (translate_o) begin
      if (!canonical) begin
        fault_o = 1'b1;
      end else if (record_hit) begin
        fault_o = 1'b1;
        cause_o = record_cause_q;
      end else if (hit) begin
        // S mode never runs code from a user page
        no_exec_o = !hit_entry.x || ((gct_csr_i.priv == PRIV_U) ? !hit_entry.u : hit_entry.u);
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

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic page;
      logic space;
      page = !mmu_ifu_sfence_i.has_addr ||
          page_match(entry_q[i], mmu_ifu_sfence_i.vaddr[PADDR_W-1:12], entry_q[i].piece);
      space = !mmu_ifu_sfence_i.has_asid
              || ((entry_q[i].asid == mmu_ifu_sfence_i.asid) && !entry_q[i].g);
      fence_clear[i] = mmu_ifu_sfence_i.valid && page && space;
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
            piece: (mmu_ifu_itlb_fill_i.size == PAGE_512G),
            size: mmu_ifu_itlb_fill_i.size,
            vpn: mmu_ifu_itlb_fill_i.vaddr[PADDR_W-1:12],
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      record_vpn_q   <= '0;
      record_asid_q  <= '0;
      record_cause_q <= EXC_INSTR_PAGE;
    end else if (mmu_ifu_itlb_fill_i.valid && mmu_ifu_itlb_fill_i.exc.valid) begin
      record_valid_q <= 1'b1;
      record_vpn_q   <= mmu_ifu_itlb_fill_i.vaddr[PADDR_W-1:12];
      record_asid_q  <= mmu_ifu_itlb_fill_i.asid;
      record_cause_q <= mmu_ifu_itlb_fill_i.exc.cause;
    end else if (clear_i || mmu_ifu_sfence_i.valid) begin
      record_valid_q <= 1'b0;
    end
  end

endmodule
