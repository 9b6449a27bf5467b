// Transaction-level model of host and two-stage translation for the MMU testbenches.
package enc_mmu_model_pkg;

  import enc_pkg::*;

  // ==========================================================================
  // TYPES
  // ==========================================================================
  typedef enum int {
    ACCESS_LOAD,
    ACCESS_STORE,
    ACCESS_FETCH
  } access_kind_e;

  typedef enum int {
    RESULT_OK,
    RESULT_PAGE_FAULT,
    RESULT_ACCESS_FAULT,
    RESULT_GUEST_PAGE_FAULT
  } result_kind_e;

  localparam int unsigned NO_LEAF = 4;  // level of a stage that is Bare

  typedef struct {
    result_kind_e    kind;
    longint unsigned paddr;
    int              level;      // level of the leaf, 0 for 4 KiB (VS-stage leaf of a guest)
    longint unsigned pte;        // the leaf (VS-stage leaf of a guest)
    bit              is_global;  // G on the path (VS-stage path of a guest)
    longint unsigned gpa;        // guest physical address, the faulting one on a guest-page fault
    bit              pte_read;   // guest-page fault met on a VS-stage PTE address
    int              g_level;    // level of the G-stage leaf of the final address
    longint unsigned gpte;       // G-stage leaf of the final address
  } translation_t;

  // Translation state of one request
  typedef struct {
    int              priv;        // 0 U, 1 S, 3 M
    bit              sum;         // mstatus.SUM
    bit              mxr;         // mstatus.MXR
    int              satp_mode;
    longint unsigned root_ppn;
    bit              virt;        // two-stage translation
    bit              hlvx;        // execute permission in place of read, both stages
    bit              vs_sum;      // vsstatus.SUM
    bit              vs_mxr;      // vsstatus.MXR
    int              vsatp_mode;
    longint unsigned vs_root_ppn;
    int              hgatp_mode;
    longint unsigned g_root_ppn;  // 16 KiB aligned
  } context_t;

  // What a PTE written since the last fence belongs to, so that the fences
  // that order it can be told apart from those that do not
  typedef enum int {
    SCOPE_HOST,
    SCOPE_VS,
    SCOPE_GSTAGE
  } scope_kind_e;

  typedef struct {
    scope_kind_e     kind;
    int              vmid;
    int              asid;
    bit              is_global;
    bit              leaf;        // a fence with an address orders leaf PTEs only
    longint unsigned va_base;     // virtual range the leaf maps
    longint unsigned va_size;
  } scope_t;

  localparam longint unsigned PTE_V = 64'h001;
  localparam longint unsigned PTE_R = 64'h002;
  localparam longint unsigned PTE_W = 64'h004;
  localparam longint unsigned PTE_X = 64'h008;
  localparam longint unsigned PTE_U = 64'h010;
  localparam longint unsigned PTE_G = 64'h020;
  localparam longint unsigned PTE_A = 64'h040;
  localparam longint unsigned PTE_D = 64'h080;
  localparam int unsigned     PTE_PPN_LSB = 10;
  localparam int unsigned     PTE_PPN_BITS = 44;
  localparam longint unsigned PTE_RESERVED = 64'hFFC0_0000_0000_0000;  // N, PBMT, reserved

  // ==========================================================================
  // MODEL
  // ==========================================================================
  // Page tables live in a sparse doubleword memory. A walk reads one PTE a
  // level as the privileged specification gives it. Hardware never sets A or
  // D, so a leaf with A clear, or D clear on a store, is a page fault, and
  // such a leaf is found by the walk itself. Doublewords marked as bus errors
  // and PTE reads that PMP refuses end the walk in an access fault, and so
  // does a leaf above the 48-bit physical range that allows the access.
  class enc_mmu_model;
    longint unsigned mem [longint unsigned];
    bit              bus_error [longint unsigned];
    longint unsigned pmp_denied_page;   // one 4 KiB page refused to S and U, 0 for none

    // PTEs written and not yet ordered by a fence, and the PTE addresses
    // the last translation read
    scope_t          pending [longint unsigned];
    longint unsigned path [$];

    function new();
      pmp_denied_page = 0;
    endfunction

    // PMP as the testbench sets it: one page refused below S, the rest open
    function bit pmp_refuses(longint unsigned paddr, int priv);
      return (priv != 3) && (pmp_denied_page != 0) && ((paddr & ~64'hFFF) == pmp_denied_page);
    endfunction

    function longint unsigned read(longint unsigned paddr);
      longint unsigned key;
      key = paddr & ~64'h7;
      return mem.exists(key) ? mem[key] : 64'h0;
    endfunction

    function void write(longint unsigned paddr, longint unsigned value);
      mem[paddr & ~64'h7] = value;
    endfunction

    function void clear();
      mem.delete();
      bus_error.delete();
      pending.delete();
    endfunction

    static function int levels(int satp_mode);
      return (satp_mode == int'(SATP_MODE_SV48)) ? 4 : 3;
    endfunction

    static function bit canonical(longint unsigned vaddr, int satp_mode);
      int top;
      longint signed extended;
      top = (satp_mode == int'(SATP_MODE_SV48)) ? 47 : 38;
      extended = longint'(vaddr << (63 - top)) >>> (63 - top);
      return longint'(vaddr) == extended;
    endfunction

    // Guest physical address bits of a G-stage mode: 41 for Sv39x4, 50 for Sv48x4
    static function int gpa_bits(int hgatp_mode);
      return (hgatp_mode == int'(HGATP_MODE_SV48X4)) ? 50 : 41;
    endfunction

    static function int exception_cause(access_kind_e access, result_kind_e kind);
      if (kind == RESULT_PAGE_FAULT) begin
        return (access == ACCESS_LOAD) ? 13 : (access == ACCESS_STORE) ? 15 : 12;
      end
      if (kind == RESULT_GUEST_PAGE_FAULT) begin
        return (access == ACCESS_LOAD) ? 21 : (access == ACCESS_STORE) ? 23 : 20;
      end
      return (access == ACCESS_LOAD) ? 5 : (access == ACCESS_STORE) ? 7 : 1;
    endfunction

    // htval and htinst, or mtval2 and mtinst, of the trap a result raises
    static function longint unsigned htval(translation_t t);
      return (t.kind == RESULT_GUEST_PAGE_FAULT) ? (t.gpa >> 2) : 64'h0;
    endfunction

    static function int unsigned htinst(translation_t t);
      return ((t.kind == RESULT_GUEST_PAGE_FAULT) && t.pte_read) ? int'(TINST_PTE_READ) : 0;
    endfunction

    // Level of the entry a TLB may hold for a translation: the smaller leaf
    static function int entry_level(translation_t t);
      return (t.g_level < t.level) ? t.g_level : t.level;
    endfunction

    // PTE read of either stage: the address, PMP as an S-mode read, a bus error
    function bit pte_read_fails(longint unsigned pte_addr);
      path.push_back(pte_addr & ~64'h7);
      return ((pte_addr >> PADDR_W) != 0) || bus_error.exists(pte_addr & ~64'h7)
             || pmp_refuses(pte_addr, 1);
    endfunction

    static function translation_t empty_result();
      translation_t result;
      result.kind      = RESULT_PAGE_FAULT;
      result.paddr     = 0;
      result.level     = NO_LEAF;
      result.pte       = 0;
      result.is_global = 0;
      result.gpa       = 0;
      result.pte_read  = 0;
      result.g_level   = NO_LEAF;
      result.gpte      = 0;
      return result;
    endfunction

    // ------------------------------------------------------------------------
    // Host stage
    // ------------------------------------------------------------------------
    // Walk without the permission checks, as the ITLB fill reports it. A leaf
    // above the physical range is checked for the access, and its refusal
    // is a page fault ahead of the access fault.
    function translation_t walk(longint unsigned vaddr, context_t state,
                                access_kind_e access = ACCESS_FETCH);
      translation_t    result;
      longint unsigned table_base;
      longint unsigned pte_addr;
      longint unsigned pte;
      longint unsigned ppn;
      int              level;

      if (state.virt) begin
        return guest_translate(vaddr, ACCESS_FETCH, state, 1'b0);
      end
      path.delete();
      result = empty_result();
      result.level = 0;
      if (!canonical(vaddr, state.satp_mode)) begin
        return result;
      end

      table_base = state.root_ppn << 12;
      level = levels(state.satp_mode) - 1;
      forever begin
        pte_addr = table_base + (((vaddr >> (12 + 9 * level)) & 64'h1FF) << 3);
        if (pte_read_fails(pte_addr)) begin
          result.kind = RESULT_ACCESS_FAULT;
          return result;
        end
        pte = read(pte_addr);
        if (((pte & PTE_V) == 0) || (((pte & PTE_R) == 0) && ((pte & PTE_W) != 0))
            || ((pte & PTE_RESERVED) != 0)) begin
          return result;
        end
        result.is_global |= (pte & PTE_G) != 0;
        ppn = (pte >> PTE_PPN_LSB) & ((64'd1 << PTE_PPN_BITS) - 1);
        if ((pte & (PTE_R | PTE_X)) != 0) begin
          break;
        end

        // Pointer: A, D and U are reserved and must be clear
        if (((pte & (PTE_A | PTE_D | PTE_U)) != 0) || (level == 0)) begin
          return result;
        end
        level--;
        table_base = ppn << 12;
      end

      // Leaf
      if ((level > 0) && ((ppn & ((64'd1 << (9 * level)) - 1)) != 0)) begin
        return result;
      end
      if ((pte & PTE_A) == 0) begin
        return result;
      end
      if ((ppn >> PPN_W) != 0) begin
        if (leaf_allows(pte, access, state.priv, state.sum, state.mxr, 1'b0)) begin
          result.kind = RESULT_ACCESS_FAULT;
        end
        return result;
      end
      result.kind  = RESULT_OK;
      result.level = level;
      result.pte   = pte;
      result.paddr = ((ppn << 12) & ~((64'd1 << (12 + 9 * level)) - 1))
                     | (vaddr & ((64'd1 << (12 + 9 * level)) - 1));
      return result;
    endfunction

    // Leaf permission of the VS or host stage, U and SUM included
    static function bit leaf_allows(longint unsigned pte, access_kind_e access, int priv, bit sum,
                                    bit mxr, bit hlvx);
      bit user_page;
      user_page = (pte & PTE_U) != 0;
      if ((priv == 0) && !user_page) begin
        return 1'b0;
      end
      if ((priv == 1) && user_page && ((access == ACCESS_FETCH) || !sum)) begin
        return 1'b0;
      end
      if ((access == ACCESS_FETCH) || hlvx) begin
        return (pte & PTE_X) != 0;
      end
      if (access == ACCESS_LOAD) begin
        return ((pte & PTE_R) != 0) || (mxr && ((pte & PTE_X) != 0));
      end
      return ((pte & PTE_W) != 0) && ((pte & PTE_D) != 0);
    endfunction

    // Full translation of a load, store or fetch. Without final_pmp the
    // translated address is not PMP-checked, as for a fetch whose PMP check
    // the IFU asks for on its own.
    function translation_t translate(longint unsigned vaddr, access_kind_e access,
                                     context_t state, bit final_pmp = 1'b1);
      translation_t result;

      if (state.virt) begin
        result = guest_translate(vaddr, access, state, 1'b1);
        if ((result.kind == RESULT_OK) && final_pmp && pmp_refuses(result.paddr, state.priv)) begin
          result.kind = RESULT_ACCESS_FAULT;
        end
        return result;
      end

      if ((state.priv == 3) || (state.satp_mode == int'(SATP_MODE_BARE))) begin
        path.delete();
        result = empty_result();
        result.level = 0;
        result.paddr = vaddr & ((64'd1 << PADDR_W) - 1);
        result.kind  = (((vaddr >> PADDR_W) != 0)
                        || (final_pmp && pmp_refuses(result.paddr, state.priv)))
                       ? RESULT_ACCESS_FAULT : RESULT_OK;
        return result;
      end

      result = walk(vaddr, state, access);
      if (result.kind != RESULT_OK) begin
        return result;
      end
      if (!leaf_allows(result.pte, access, state.priv, state.sum, state.mxr, 1'b0)) begin
        result.kind = RESULT_PAGE_FAULT;
      end else if (final_pmp && pmp_refuses(result.paddr, state.priv)) begin
        result.kind = RESULT_ACCESS_FAULT;
      end
      return result;
    endfunction

    // ------------------------------------------------------------------------
    // G stage
    // ------------------------------------------------------------------------
    // Guest physical to physical address. G-stage accesses are U-mode
    // accesses of the original kind. The read of a VS-stage PTE needs R and
    // takes no MXR, and mstatus.MXR widens the rest.
    function translation_t gstage(longint unsigned gpa, access_kind_e access, context_t state,
                                  bit pte_address);
      translation_t    result;
      longint unsigned table_base;
      longint unsigned pte_addr;
      longint unsigned pte;
      longint unsigned ppn;
      longint unsigned index_mask;
      int              level;
      bit              allowed;

      result = empty_result();
      result.kind     = RESULT_GUEST_PAGE_FAULT;
      result.gpa      = gpa;
      result.pte_read = pte_address;
      if (state.hgatp_mode == int'(SATP_MODE_BARE)) begin
        result.paddr = gpa;
        result.kind  = ((gpa >> PADDR_W) != 0) ? RESULT_ACCESS_FAULT : RESULT_OK;
        return result;
      end
      if ((gpa >> gpa_bits(state.hgatp_mode)) != 0) begin
        return result;
      end

      // Root table of 2048 entries
      table_base = (state.g_root_ppn << 12) & ~64'h3FFF;
      level = levels(state.hgatp_mode) - 1;
      index_mask = 64'h7FF;
      forever begin
        pte_addr = table_base + (((gpa >> (12 + 9 * level)) & index_mask) << 3);
        if (pte_read_fails(pte_addr)) begin
          result.kind = RESULT_ACCESS_FAULT;
          return result;
        end
        pte = read(pte_addr);
        if (((pte & PTE_V) == 0) || (((pte & PTE_R) == 0) && ((pte & PTE_W) != 0))
            || ((pte & PTE_RESERVED) != 0)) begin
          return result;
        end
        ppn = (pte >> PTE_PPN_LSB) & ((64'd1 << PTE_PPN_BITS) - 1);
        if ((pte & (PTE_R | PTE_X)) != 0) begin
          break;
        end
        if (((pte & (PTE_A | PTE_D | PTE_U)) != 0) || (level == 0)) begin
          return result;
        end
        level--;
        index_mask = 64'h1FF;
        table_base = ppn << 12;
      end

      // Leaf: every guest-page fault ahead of the physical range
      if ((pte & PTE_U) == 0) begin
        return result;
      end
      if (pte_address) begin
        allowed = (pte & PTE_R) != 0;
      end else if ((access == ACCESS_FETCH) || state.hlvx) begin
        allowed = (pte & PTE_X) != 0;
      end else if (access == ACCESS_LOAD) begin
        allowed = ((pte & PTE_R) != 0) || (state.mxr && ((pte & PTE_X) != 0));
      end else begin
        allowed = ((pte & PTE_W) != 0) && ((pte & PTE_D) != 0);
      end
      if (!allowed || ((pte & PTE_A) == 0)) begin
        return result;
      end
      if ((level > 0) && ((ppn & ((64'd1 << (9 * level)) - 1)) != 0)) begin
        return result;
      end
      result.g_level = level;
      result.gpte    = pte;
      result.paddr   = ((ppn << 12) & ~((64'd1 << (12 + 9 * level)) - 1))
                       | (gpa & ((64'd1 << (12 + 9 * level)) - 1));
      result.kind    = ((ppn >> PPN_W) != 0) ? RESULT_ACCESS_FAULT : RESULT_OK;
      return result;
    endfunction

    // ------------------------------------------------------------------------
    // Two-stage translation
    // ------------------------------------------------------------------------
    // Each VS-stage PTE address goes through the G stage as a read before it
    // is read, and the final guest physical address goes through it as the
    // access itself. A fault keeps the cause of the original access. With
    // check_vs the VS-stage leaf permissions are checked, else only the walk.
    function translation_t guest_translate(longint unsigned gva, access_kind_e access,
                                           context_t state, bit check_vs);
      translation_t    result;
      translation_t    stage;
      longint unsigned table_base;
      longint unsigned pte;
      longint unsigned ppn;
      longint unsigned gpa;
      int              level;

      path.delete();
      result = empty_result();

      // VS stage
      if (state.vsatp_mode == int'(SATP_MODE_BARE)) begin
        gpa = gva;
      end else begin
        result.level = 0;
        if (!canonical(gva, state.vsatp_mode)) begin
          return result;
        end
        table_base = state.vs_root_ppn << 12;
        level = levels(state.vsatp_mode) - 1;
        forever begin
          stage = gstage(table_base + (((gva >> (12 + 9 * level)) & 64'h1FF) << 3), access,
                         state, 1'b1);
          if (stage.kind != RESULT_OK) begin
            stage.level    = 0;
            stage.pte_read = stage.kind == RESULT_GUEST_PAGE_FAULT;
            return stage;
          end
          if (pte_read_fails(stage.paddr)) begin
            result.kind = RESULT_ACCESS_FAULT;
            return result;
          end
          pte = read(stage.paddr);
          if (((pte & PTE_V) == 0) || (((pte & PTE_R) == 0) && ((pte & PTE_W) != 0))
              || ((pte & PTE_RESERVED) != 0)) begin
            return result;
          end
          result.is_global |= (pte & PTE_G) != 0;
          ppn = (pte >> PTE_PPN_LSB) & ((64'd1 << PTE_PPN_BITS) - 1);
          if ((pte & (PTE_R | PTE_X)) != 0) begin
            break;
          end
          if (((pte & (PTE_A | PTE_D | PTE_U)) != 0) || (level == 0)) begin
            return result;
          end
          level--;
          table_base = ppn << 12;
        end

        // VS-stage leaf, checked ahead of the G stage of its address
        if ((level > 0) && ((ppn & ((64'd1 << (9 * level)) - 1)) != 0)) begin
          return result;
        end
        if ((pte & PTE_A) == 0) begin
          return result;
        end
        if (check_vs && !leaf_allows(pte, access, state.priv, state.vs_sum,
                                     state.vs_mxr || state.mxr, state.hlvx)) begin
          return result;
        end
        result.level = level;
        result.pte   = pte;
        gpa = ((ppn << 12) & ~((64'd1 << (12 + 9 * level)) - 1))
              | (gva & ((64'd1 << (12 + 9 * level)) - 1));
      end

      // G stage of the final address
      stage = gstage(gpa, access, state, 1'b0);
      stage.level     = result.level;
      stage.pte       = result.pte;
      stage.is_global = result.is_global;
      stage.gpa       = gpa;
      return stage;
    endfunction

    // ------------------------------------------------------------------------
    // Fences
    // ------------------------------------------------------------------------
    // A PTE written under a live translation: until a fence orders it, an
    // access whose walk reads it may see the old or the new value.
    function void change(longint unsigned pte_addr, longint unsigned value, scope_t scope);
      write(pte_addr, value);
      pending[pte_addr & ~64'h7] = scope;
    endfunction

    // Whether a fence orders a write of this scope. A fence with an address
    // orders only a leaf that maps it, and one with an ASID leaves global
    // leaves alone.
    // HFENCE.GVMA orders both stages of its VMID whatever address it names.
    static function bit fence_orders(sfence_t f, scope_t scope);
      bit page;
      bit space;
      page  = !f.has_addr || (scope.leaf && (64'(f.vaddr) >= scope.va_base)
                              && (64'(f.vaddr) - scope.va_base < scope.va_size));
      space = !f.has_asid || ((int'(f.asid) == scope.asid) && !scope.is_global);
      case (f.kind)
        SFENCE_HOST:  return (scope.kind == SCOPE_HOST) && page && space;
        SFENCE_GUEST: return (scope.kind == SCOPE_VS) && (int'(f.vmid) == scope.vmid) && page
                             && space;
        default:      return (scope.kind != SCOPE_HOST)
                             && (!f.has_vmid || (int'(f.vmid) == scope.vmid));
      endcase
    endfunction

    function void fence(sfence_t f);
      longint unsigned ordered [$];
      foreach (pending[addr]) begin
        if (fence_orders(f, pending[addr])) begin
          ordered.push_back(addr);
        end
      end
      foreach (ordered[i]) begin
        pending.delete(ordered[i]);
      end
    endfunction

    // A write of vsatp or hgatp to or from Bare, which the GCT sends as a
    // G-stage fence of every VMID
    function void bare_switch();
      sfence_t f;
      f      = '0;
      f.kind = SFENCE_GSTAGE;
      fence(f);
    endfunction

    // Reset empties every TLB
    function void reset_tlbs();
      pending.delete();
    endfunction

    // The last translation read no PTE whose write is still unordered, so
    // its result is the only one allowed
    function bit settled();
      foreach (path[i]) begin
        if (pending.exists(path[i])) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction
  endclass

endpackage
