// Memory management unit types: PMP, TLB entries, walks and fences.
package enc_mmu_pkg;

  import enc_pkg::*;

  // ==========================================================================
  // PMP
  // ==========================================================================
  // pmpaddr holds address bits 55:2 as the privileged specification gives
  // them for RV64, though only bits 47:2 of an access are ever nonzero.
  localparam int unsigned PMP_ADDR_W = 54;

  typedef enum logic [1:0] {
    PMP_OFF   = 2'd0,
    PMP_TOR   = 2'd1,
    PMP_NA4   = 2'd2,
    PMP_NAPOT = 2'd3
  } pmp_mode_e;

  typedef struct packed {
    logic       lock;
    logic [1:0] reserved;
    pmp_mode_e  mode;
    logic       x;
    logic       w;
    logic       r;
  } pmp_cfg_t;

  // Kind of access checked
  typedef enum logic [1:0] {
    ACCESS_READ,
    ACCESS_WRITE,
    ACCESS_EXEC
  } access_e;

  // ==========================================================================
  // SIZES
  // ==========================================================================
  localparam int unsigned VPN_W = 38;  // VA bits 49:12
  localparam int unsigned PTE_PPN_W = 44;
  localparam int unsigned LEVEL_W = 2;
  localparam int unsigned VPN_PART_W = 9;

  localparam int unsigned DTLB_SETS = 32;
  localparam int unsigned DTLB_SET_W = 5;
  localparam int unsigned DTLB_WAYS = 2;
  localparam int unsigned DTLB_TAG_W = VPN_W - DTLB_SET_W;

  localparam int unsigned STLB_SIZE = 16;
  localparam int unsigned STLB_IDX_W = 4;

  localparam int unsigned L2_SETS = 128;
  localparam int unsigned L2_SET_W = 7;
  localparam int unsigned L2_WAYS = 4;
  localparam int unsigned L2_WAY_W = 2;
  localparam int unsigned L2_TAG_W = VPN_W - L2_SET_W;

  localparam int unsigned PTEC_SIZE = 16;
  localparam int unsigned PTEC_IDX_W = 4;

  localparam int unsigned NUM_WALKERS = 2;
  localparam int unsigned NUM_RECORDS = 2;  // walk faults kept for the load pipes

  // Miss slots, in lookup priority order
  localparam int unsigned NUM_SLOTS = 3;
  localparam int unsigned SLOT_FETCH = 0;
  localparam int unsigned SLOT_LS0 = 1;

  typedef logic [VPN_W-1:0] vpn_t;
  typedef logic [ASID_W-1:0] asid_t;
  typedef logic [PPN_W-1:0] ppn_t;
  typedef logic [VMID_W-1:0] vmid_t;

  // Kind of a cached translation. Host entries map a virtual address of
  // V=0, guest entries a guest virtual address to a physical address through
  // both stages, and G-stage entries (L2 TLB and PTE cache only) a guest
  // physical address to a physical address.
  typedef enum logic [1:0] {
    KIND_HOST,
    KIND_GUEST,
    KIND_GSTAGE
  } tkind_e;

  // Context a lookup compares with an entry's tag
  typedef struct packed {
    tkind_e kind;
    vmid_t  vmid;   // guest and G-stage entries
    asid_t  asid;   // host and guest entries
  } tctx_t;

  // ==========================================================================
  // ENTRIES
  // ==========================================================================
  // Leaf permissions, A being set in every cached entry
  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic u;
    logic d;
  } perm_t;

  // G-stage permissions of a guest entry, U and A being set in every cached
  // one; all set in a guest entry made under hgatp Bare
  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic d;
  } gperm_t;

  // 4 KiB entry in a DTLB array, whose valid, global, guest and piece bits
  // are flops. Host entries hold VMID 0.
  typedef struct packed {
    logic [DTLB_TAG_W-1:0] tag;
    vmid_t                 vmid;
    asid_t                 asid;
    ppn_t                  ppn;
    perm_t                 perm;
    gperm_t                gperm;
  } dtlb_entry_t;

  // Superpage entry. A piece is smaller than its VS-stage or host leaf, for
  // example 1 GiB of a 512 GiB page.
  typedef struct packed {
    logic   valid;
    logic   g;
    logic   guest;
    logic   piece;
    logic   giga;   // 1 GiB, else 2 MiB
    vpn_t   vpn;
    vmid_t  vmid;   // zero in host entries
    asid_t  asid;
    ppn_t   ppn;
    perm_t  perm;
    gperm_t gperm;
  } stlb_entry_t;

  // Translation found by the L2 TLB or a walk. A guest leaf is combined:
  // its size is the smaller of the two stages' leaves, and piece is set when
  // that is smaller than the VS-stage or host leaf.
  typedef struct packed {
    vpn_t       vpn;
    tkind_e     kind;
    vmid_t      vmid;
    asid_t      asid;
    ppn_t       ppn;
    page_size_e size;
    perm_t      perm;
    gperm_t     gperm;
    logic       g;
    logic       piece;
  } leaf_t;

  typedef enum logic [1:0] {
    RESULT_LEAF,
    RESULT_PAGE_FAULT,
    RESULT_ACCESS_FAULT,
    RESULT_GUEST_PAGE_FAULT
  } result_e;

  // A load pipe's DTLB miss as the walk side takes it
  typedef struct packed {
    vpn_t  vpn;
    tctx_t ctx;
    priv_e priv;            // privilege the access is checked at
    logic  store;
    logic  hlvx;
    logic  gstage_refused;  // a guest entry hit but its G-stage bits refused: skip L2 TLB hits
  } miss_req_t;

  // What a guest-page fault keeps for htval and htinst
  typedef struct packed {
    logic  pte_read;   // met on the G-stage translation of a VS-stage PTE address
    xlen_t gpa_shift;  // guest physical address shifted right by two
  } gfault_t;

  // ==========================================================================
  // WALK SIDE
  // ==========================================================================
  // Mode of one stage. For the G stage Sv39 and Sv48 stand for Sv39x4 and
  // Sv48x4, whose root tables are 16 KiB with an 11-bit index.
  typedef enum logic [1:0] {
    STAGE_BARE,
    STAGE_SV39,
    STAGE_SV48
  } stage_mode_e;

  // Access whose leaves a walk checks
  typedef struct packed {
    priv_e priv;
    logic  store;
    logic  exec;
    logic  hlvx;
    logic  sum;     // vsstatus.SUM of a guest walk, else mstatus.SUM
    logic  vs_mxr;  // vsstatus.MXR or mstatus.MXR
    logic  mxr;     // mstatus.MXR
  } walk_check_t;

  // What a miss must match to join a walk in progress
  typedef struct packed {
    vpn_t        vpn;
    tctx_t       ctx;
    walk_check_t check;
    logic        refused;
  } walk_key_t;

  // Walk start at the root or at the table the PTE cache found
  typedef struct packed {
    logic                 valid;
    walk_key_t            key;
    stage_mode_e          s1_mode;    // satp or vsatp
    stage_mode_e          g_mode;     // hgatp, guest walks
    logic [PTE_PPN_W-1:0] g_root;
    logic [LEVEL_W-1:0]   level;
    logic [PTE_PPN_W-1:0] table_ppn;  // guest physical in a guest walk
    logic                 g;
  } walk_start_t;

  // A host address is canonical, so its VA bits 49:48 repeat bit 47 and are
  // left out of host compares in the L2 TLB and PTE cache.
  function automatic vpn_t compare_vpn(tkind_e kind, vpn_t vpn);
    vpn_t value;
    value = vpn;
    if (kind == KIND_HOST) begin
      value[VPN_W-1:VPN_W-2] = 2'b00;
    end
    return value;
  endfunction

  // PTE cache lookup and write. A VS-stage entry holds the guest physical
  // page of its next table, a G-stage entry is keyed by guest physical page.
  typedef struct packed {
    logic                 hit;
    logic [LEVEL_W-1:0]   level;
    logic [PTE_PPN_W-1:0] table_ppn;
    logic                 g;
  } ptec_hit_t;

  typedef struct packed {
    logic                 valid;
    tkind_e               kind;
    vmid_t                vmid;
    asid_t                asid;
    logic                 g;
    logic [LEVEL_W-1:0]   level;
    vpn_t                 vpn;
    logic [PTE_PPN_W-1:0] ppn;
  } ptec_write_t;

  // A walker's G-stage lookup of a guest physical page, answered in M1
  typedef struct packed {
    logic  valid;
    vpn_t  vpn;
    vmid_t vmid;
  } glookup_req_t;

  typedef struct packed {
    logic      valid;
    logic      l2_hit;
    ppn_t      ppn;
    perm_t     perm;
    ptec_hit_t ptec;
  } glookup_resp_t;

  // ==========================================================================
  // FENCES
  // ==========================================================================
  // Fence as the TLBs see it
  typedef struct packed {
    logic         start;     // first cycle, flop TLBs and full clears
    sfence_kind_e kind;
    logic         has_addr;
    logic         has_asid;
    logic         has_vmid;
    vpn_t         vpn;
    asid_t        asid;
    vmid_t        vmid;
  } fence_op_t;

  // An entry of a 4 KiB page goes when the fence names it. A piece entry
  // goes with every fence of its kind that has an address, because it can
  // sit in another set than the address fenced.
  // verilator lint_off UNUSEDSIGNAL
  // The start bit is not part of the match
  function automatic logic fence_hits(fence_op_t f, tkind_e kind, vpn_t vpn, vmid_t vmid,
                                      asid_t asid, logic g, logic piece);
    logic page;
    logic space;
    page  = !f.has_addr || (vpn == f.vpn) || piece;
    space = !f.has_asid || ((asid == f.asid) && !g);
    unique case (f.kind)
      SFENCE_HOST:  return (kind == KIND_HOST) && page && space;
      SFENCE_GUEST: return (kind == KIND_GUEST) && (vmid == f.vmid) && page && space;
      default:      return (kind != KIND_HOST) && (!f.has_vmid || (vmid == f.vmid));
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Leaf permission check for a load or store at privilege priv
  function automatic logic leaf_allows(perm_t perm, logic store, priv_e priv, logic sum, logic mxr);
    logic mode_ok;
    logic kind_ok;
    mode_ok = (priv == PRIV_U) ? perm.u : (!perm.u || sum);
    kind_ok = store ? (perm.w && perm.d) : (perm.r || (mxr && perm.x));
    return mode_ok && kind_ok;
  endfunction

  // Sv39 requires bits 63:39 equal to bit 38, Sv48 bits 63:48 equal to bit 47
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic canonical(vaddr_t va, logic sv48);
    if (sv48) begin
      return (va[63:47] == '0) || (va[63:47] == '1);
    end
    return (va[63:38] == '0) || (va[63:38] == '1);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
