// Transaction-level model of Sv39 and Sv48 translation for the MMU testbenches.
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
    RESULT_ACCESS_FAULT
  } result_kind_e;

  typedef struct {
    result_kind_e    kind;
    longint unsigned paddr;
    int              level;      // level of the leaf, 0 for 4 KiB
    longint unsigned pte;        // the leaf
  } translation_t;

  // Translation state of one request
  typedef struct {
    int              priv;       // 0 U, 1 S, 3 M
    bit              sum;
    bit              mxr;
    int              satp_mode;
    longint unsigned root_ppn;
  } context_t;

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
  // such a leaf is found by the walk itself. Doublewords marked as bus errors,
  // PTE reads that PMP refuses and a leaf above the 48-bit physical range end
  // the walk in an access fault.
  class enc_mmu_model;
    longint unsigned mem [longint unsigned];
    bit              bus_error [longint unsigned];
    longint unsigned pmp_denied_page;   // one 4 KiB page refused to S and U, 0 for none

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

    static function int exception_cause(access_kind_e access, result_kind_e kind);
      if (kind == RESULT_PAGE_FAULT) begin
        return (access == ACCESS_LOAD) ? 13 : (access == ACCESS_STORE) ? 15 : 12;
      end
      return (access == ACCESS_LOAD) ? 5 : (access == ACCESS_STORE) ? 7 : 1;
    endfunction

    // Walk without the permission checks, as the ITLB fill reports it
    function translation_t walk(longint unsigned vaddr, context_t state);
      translation_t    result;
      longint unsigned table_base;
      longint unsigned pte_addr;
      longint unsigned pte;
      longint unsigned ppn;
      int              level;

      result.kind  = RESULT_PAGE_FAULT;
      result.paddr = 0;
      result.level = 0;
      result.pte   = 0;
      if (!canonical(vaddr, state.satp_mode)) begin
        return result;
      end

      table_base = state.root_ppn << 12;
      level = levels(state.satp_mode) - 1;
      forever begin
        pte_addr = table_base + (((vaddr >> (12 + 9 * level)) & 64'h1FF) << 3);
        if (bus_error.exists(pte_addr & ~64'h7) || pmp_refuses(pte_addr, 1)) begin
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
        result.kind = RESULT_ACCESS_FAULT;
        return result;
      end
      result.kind  = RESULT_OK;
      result.level = level;
      result.pte   = pte;
      result.paddr = ((ppn << 12) & ~((64'd1 << (12 + 9 * level)) - 1))
                     | (vaddr & ((64'd1 << (12 + 9 * level)) - 1));
      return result;
    endfunction

    // Full translation of a load, store or fetch
    function translation_t translate(longint unsigned vaddr, access_kind_e access,
                                     context_t state);
      translation_t result;
      longint unsigned pte;
      bit           user_page;
      bit           allowed;

      if ((state.priv == 3) || (state.satp_mode == int'(SATP_MODE_BARE))) begin
        result.level = 0;
        result.pte   = 0;
        result.paddr = vaddr & ((64'd1 << PADDR_W) - 1);
        result.kind  = (((vaddr >> PADDR_W) != 0) || pmp_refuses(result.paddr, state.priv))
                       ? RESULT_ACCESS_FAULT : RESULT_OK;
        return result;
      end

      result = walk(vaddr, state);
      if (result.kind != RESULT_OK) begin
        return result;
      end
      pte = result.pte;
      user_page = (pte & PTE_U) != 0;

      // Privilege
      if ((state.priv == 0) && !user_page) begin
        result.kind = RESULT_PAGE_FAULT;
        return result;
      end
      if ((state.priv == 1) && user_page && ((access == ACCESS_FETCH) || !state.sum)) begin
        result.kind = RESULT_PAGE_FAULT;
        return result;
      end

      // Access type
      case (access)
        ACCESS_LOAD:  allowed = ((pte & PTE_R) != 0) || (state.mxr && ((pte & PTE_X) != 0));
        ACCESS_STORE: allowed = ((pte & PTE_W) != 0) && ((pte & PTE_D) != 0);
        default:      allowed = (pte & PTE_X) != 0;
      endcase
      if (!allowed) begin
        result.kind = RESULT_PAGE_FAULT;
      end else if (pmp_refuses(result.paddr, state.priv)) begin
        result.kind = RESULT_ACCESS_FAULT;
      end
      return result;
    endfunction
  endclass

endpackage
