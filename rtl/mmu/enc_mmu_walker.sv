// Page table walker with one PTE read in flight, running host walks and nested guest walks.
module enc_mmu_walker
  import enc_pkg::*;
  import enc_mmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // START AND DISCARD
  input  walk_start_t start_i,
  input  logic        kill_i,
  output logic        idle_o,
  output logic        joinable_o,
  output walk_key_t   key_o,

  // G-STAGE LOOKUPS
  output glookup_req_t  lookup_o,
  input  logic          lookup_grant_i,
  input  glookup_resp_t lookup_resp_i,

  // PMP OF THE PTE READS
  input pmp_cfg_t [NUM_PMP-1:0]                 pmp_cfg_i,
  input logic     [NUM_PMP-1:0][PMP_ADDR_W-1:0] pmp_addr_i,
  input logic     [NUM_PMP-1:0][PMP_ADDR_W-1:0] pmp_ignore_i,

  // PTE READ
  output logic   read_valid_o,
  output paddr_t read_paddr_o,
  input  logic   read_ready_i,
  input  logic   resp_valid_i,
  input  xlen_t  resp_data_i,
  input  logic   resp_err_i,

  // RESULTS
  output ptec_write_t ptec_write_o,
  output logic        gfill_valid_o,
  output leaf_t       gfill_leaf_o,
  output logic        done_o,
  output result_e     result_o,
  output leaf_t       leaf_o,
  output gfault_t     gfault_o,
  input  logic        take_i
);

  localparam int unsigned ADDR_W = PTE_PPN_W + 12;  // a PTE's page number with its offset

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [PTE_PPN_W-1:0] page_t;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_ISSUE,    // PTE read on the port
    WALK_WAIT,
    WALK_CHECK,
    WALK_GSTART,   // guest physical address width check and G-stage lookup
    WALK_GRESULT,  // G-stage lookup answered
    WALK_DONE
  } walk_state_e;

  // PTE fields
  typedef struct packed {
    logic [9:0] reserved;
    page_t      ppn;
    logic [1:0] rsw;
    logic       d;
    logic       a;
    logic       g;
    logic       u;
    logic       x;
    logic       w;
    logic       r;
    logic       v;
  } pte_t;

  walk_state_e                 state_q;
  walk_key_t                   key_q;
  logic                        guest_q;
  stage_mode_e                 g_mode_q;
  page_t                       g_root_q;
  logic                        killed_q;

  // VS or S stage
  logic        [  LEVEL_W-1:0] level_q;
  logic                        g_q;
  logic                        vs_leaf_q;   // a VS-stage leaf was found
  logic        [  LEVEL_W-1:0] vs_level_q;
  perm_t                       vs_perm_q;

  // G stage
  logic                        gstage_q;    // the PTE in flight is a G-stage PTE
  logic                        final_q;     // translating the final guest physical address
  addr_t                       gpa_q;
  logic        [  LEVEL_W-1:0] glevel_q;

  addr_t                       read_addr_q;
  // verilator lint_off UNUSEDSIGNAL
  // The bits reserved for software are ignored
  pte_t                        pte_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                        err_q;
  result_e                     result_q;
  leaf_t                       leaf_q;

  assign idle_o     = (state_q == WALK_IDLE);
  assign joinable_o = !killed_q && (state_q != WALK_IDLE) && (state_q != WALK_DONE);
  assign key_o      = key_q;

  // ==========================================================================
  // ADDRESSES
  // ==========================================================================
  function automatic logic [VPN_PART_W-1:0] vpn_part(vpn_t vpn, logic [LEVEL_W-1:0] level);
    return vpn[level*VPN_PART_W+:VPN_PART_W];
  endfunction

  function automatic addr_t pte_addr(page_t table_ppn, vpn_t vpn, logic [LEVEL_W-1:0] level);
    return {table_ppn, vpn_part(vpn, level), 3'b000};
  endfunction

  function automatic logic [LEVEL_W-1:0] groot_level(stage_mode_e mode);
    return (mode == STAGE_SV48) ? LEVEL_W'(3) : LEVEL_W'(2);
  endfunction

  // The root of Sv39x4 and Sv48x4 has 2048 PTEs, and the two low bits of its
  // page number are ignored.
  function automatic addr_t gpte_addr(page_t table_ppn, addr_t gpa, logic [LEVEL_W-1:0] level,
                                      logic root);
    logic [VPN_PART_W+1:0] index;
    index = gpa[12+level*VPN_PART_W+:VPN_PART_W+2];
    if (root) begin
      return {table_ppn[PTE_PPN_W-1:2], index, 3'b000};
    end
    return {table_ppn, index[VPN_PART_W-1:0], 3'b000};
  endfunction

  // A leaf's page number takes the address bits below its level
  function automatic page_t leaf_page(page_t ppn, page_t page, logic [LEVEL_W-1:0] level);
    page_t value;
    value = ppn;
    for (int l = 1; l <= 3; l++) begin
      if (level >= LEVEL_W'(l)) begin
        value[(l-1)*VPN_PART_W+:VPN_PART_W] = page[(l-1)*VPN_PART_W+:VPN_PART_W];
      end
    end
    return value;
  endfunction

  logic gpa_fits;

  assign gpa_fits = (g_mode_q == STAGE_SV48) ? (gpa_q[ADDR_W-1:50] == '0)
                                             : (gpa_q[ADDR_W-1:41] == '0);

  // ==========================================================================
  // PTE READ AND ITS PMP CHECK
  // ==========================================================================
  logic       pte_allow;
  logic [1:0] allow;
  logic       split;

  // Page table reads are checked as S-mode reads on both granules
  enc_mmu_pmp_check #(
    .GRANULES(2)
  ) u_pmp (
    .cfg_i   (pmp_cfg_i),
    .addr_i  (pmp_addr_i),
    .ignore_i(pmp_ignore_i),
    .paddr_i (read_addr_q[PADDR_W-1:0]),
    .priv_i  (PRIV_S),
    .access_i(ACCESS_READ),
    .allow_o (allow),
    .split_o (split)
  );

  // A PTE that one entry matches only in part is refused
  assign pte_allow    = (&allow) && !split && !(|read_addr_q[ADDR_W-1:PADDR_W]);

  assign read_valid_o = (state_q == WALK_ISSUE) && pte_allow;
  assign read_paddr_o = read_addr_q[PADDR_W-1:0];

  // ==========================================================================
  // LEAF CHECKS
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // Each check reads the fields of its own stage
  // VS stage at the access's privilege, SUM not applying to fetch
  function automatic logic vs_allows(perm_t perm, walk_check_t check);
    logic mode_ok;
    logic kind_ok;
    if (check.priv == PRIV_U) begin
      mode_ok = perm.u;
    end else begin
      mode_ok = !perm.u || (check.sum && !check.exec);
    end
    if (check.exec || check.hlvx) begin
      kind_ok = perm.x;
    end else if (check.store) begin
      kind_ok = perm.w && perm.d;
    end else begin
      kind_ok = perm.r || (check.vs_mxr && perm.x);
    end
    return mode_ok && kind_ok;
  endfunction

  // G stage as a U-mode access. A VS-stage PTE read needs R, whatever MXR.
  function automatic logic g_allows(perm_t perm, walk_check_t check, logic pte_read);
    logic kind_ok;
    if (pte_read) begin
      kind_ok = perm.r;
    end else if (check.exec || check.hlvx) begin
      kind_ok = perm.x;
    end else if (check.store) begin
      kind_ok = perm.r && perm.w && perm.d;
    end else begin
      kind_ok = perm.r || (check.mxr && perm.x);
    end
    return perm.u && kind_ok;
  endfunction

  // Host leaf at the access's privilege, with mstatus.SUM and MXR
  function automatic logic host_allows(perm_t perm, walk_check_t check);
    logic mode_ok;
    logic kind_ok;
    if (check.priv == PRIV_U) begin
      mode_ok = perm.u;
    end else begin
      mode_ok = !perm.u || (check.sum && !check.exec);
    end
    if (check.exec) begin
      kind_ok = perm.x;
    end else if (check.store) begin
      kind_ok = perm.w && perm.d;
    end else begin
      kind_ok = perm.r || (check.mxr && perm.x);
    end
    return mode_ok && kind_ok;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // PTE CHECK
  // ==========================================================================
  logic                 pte_invalid;
  logic                 pte_leaf;
  logic                 pte_table_ok;
  logic                 pte_misaligned;
  logic [  LEVEL_W-1:0] pte_level;
  perm_t                pte_perm;
  logic                 path_g;
  vpn_t                 gpa_vpn;

  assign pte_level = gstage_q ? glevel_q : level_q;
  assign pte_invalid = !pte_q.v || (!pte_q.r && pte_q.w) || (|pte_q.reserved);
  assign pte_leaf = pte_q.r || pte_q.x;
  assign pte_table_ok = (pte_level != '0) && !pte_q.d && !pte_q.a && !pte_q.u;
  assign pte_perm = '{r: pte_q.r, w: pte_q.w, x: pte_q.x, u: pte_q.u, d: pte_q.d};
  assign path_g = g_q || pte_q.g;
  assign gpa_vpn = gpa_q[12+:VPN_W];

  always_comb begin
    case (pte_level)
      2'd1:    pte_misaligned = |pte_q.ppn[VPN_PART_W-1:0];
      2'd2:    pte_misaligned = |pte_q.ppn[2*VPN_PART_W-1:0];
      2'd3:    pte_misaligned = |pte_q.ppn[3*VPN_PART_W-1:0];
      default: pte_misaligned = 1'b0;
    endcase
  end

  // verilator lint_off UNUSEDSIGNAL
  // Fault checks have already refused pages past the physical range
  // Combined leaf of the VS leaf found and the G-stage page that maps it
  function automatic leaf_t combined_leaf(walk_key_t key, logic vs_leaf,
                                          logic [LEVEL_W-1:0] vs_level, perm_t vs_perm, logic g,
                                          page_t page, logic [LEVEL_W-1:0] glevel, perm_t gperm);
    leaf_t leaf;
    leaf      = '0;
    leaf.vpn  = key.vpn;
    leaf.kind = KIND_GUEST;
    leaf.vmid = key.ctx.vmid;
    leaf.asid = key.ctx.asid;
    leaf.ppn  = page[PPN_W-1:0];
    leaf.g    = g;
    leaf.gperm = '{r: gperm.r, w: gperm.w, x: gperm.x, d: gperm.d};
    if (vs_leaf) begin
      leaf.perm  = vs_perm;
      leaf.size  = page_size_e'((glevel < vs_level) ? glevel : vs_level);
      leaf.piece = (glevel < vs_level);
    end else begin
      // vsatp Bare
      leaf.perm = '{r: 1'b1, w: 1'b1, x: 1'b1, u: (key.check.priv == PRIV_U), d: 1'b1};
      leaf.size = page_size_e'(glevel);
    end
    return leaf;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off UNUSEDSIGNAL
  // The access checks and the range bits are not part of a host leaf
  function automatic leaf_t host_leaf(walk_key_t key, page_t ppn, logic [LEVEL_W-1:0] level,
                                      perm_t perm, logic g);
    leaf_t leaf;
    leaf      = '0;
    leaf.vpn  = key.vpn;
    leaf.kind = KIND_HOST;
    leaf.asid = key.ctx.asid;
    leaf.ppn  = ppn[PPN_W-1:0];
    leaf.size = page_size_e'(level);
    leaf.perm = perm;
    leaf.g    = g;
    return leaf;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  localparam perm_t ALL_PERM = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b1, d: 1'b1};

  // ==========================================================================
  // NEXT STATE
  // ==========================================================================
  // The step taken after a PTE check, a lookup answer or a start. A VS-stage
  // PTE address and the final guest physical address go to the G stage
  // unless hgatp is Bare.
  walk_state_e         state_d;
  addr_t               read_addr_d;
  addr_t               gpa_d;
  logic                gstage_d;
  logic                final_d;
  logic  [LEVEL_W-1:0] level_d;
  logic  [LEVEL_W-1:0] glevel_d;
  logic                g_d;
  result_e             result_d;
  leaf_t               leaf_d;
  logic                vs_leaf_d;
  logic  [LEVEL_W-1:0] vs_level_d;
  perm_t               vs_perm_d;
  ptec_write_t         ptec_write;
  logic                gfill_valid;
  leaf_t               gfill_leaf;


  always_comb begin
    page_t page;
    logic  g_bare;

    state_d     = state_q;
    read_addr_d = read_addr_q;
    gpa_d       = gpa_q;
    gstage_d    = gstage_q;
    final_d     = final_q;
    level_d     = level_q;
    glevel_d    = glevel_q;
    g_d         = g_q;
    result_d    = result_q;
    leaf_d      = leaf_q;
    vs_leaf_d   = vs_leaf_q;
    vs_level_d  = vs_level_q;
    vs_perm_d   = vs_perm_q;
    ptec_write  = '0;
    gfill_valid = 1'b0;
    gfill_leaf  = '0;
    page        = '0;
    g_bare      = !guest_q || (g_mode_q == STAGE_BARE);

    unique case (state_q)
      WALK_ISSUE: begin
        if (!pte_allow) begin
          state_d  = WALK_DONE;
          result_d = RESULT_ACCESS_FAULT;
        end else if (read_ready_i) begin
          state_d = WALK_WAIT;
        end
      end

      WALK_WAIT: begin
        if (resp_valid_i) begin
          state_d = WALK_CHECK;
        end
      end

      WALK_CHECK: begin
        state_d  = WALK_DONE;
        result_d = (guest_q && gstage_q) ? RESULT_GUEST_PAGE_FAULT : RESULT_PAGE_FAULT;
        if (err_q) begin
          result_d = RESULT_ACCESS_FAULT;
        end else if (!pte_invalid && !gstage_q) begin
          // S- or VS-stage PTE
          if (!pte_leaf) begin
            if (pte_table_ok) begin
              ptec_write = '{
                  valid: 1'b1,
                  kind: key_q.ctx.kind,
                  vmid: key_q.ctx.vmid,
                  asid: key_q.ctx.asid,
                  g: path_g,
                  level: level_q,
                  vpn: key_q.vpn,
                  ppn: pte_q.ppn
              };
              level_d = level_q - 1'b1;
              g_d     = path_g;
              if (g_bare) begin
                state_d     = WALK_ISSUE;
                read_addr_d = pte_addr(pte_q.ppn, key_q.vpn, level_d);
              end else begin
                state_d = WALK_GSTART;
                gpa_d   = pte_addr(pte_q.ppn, key_q.vpn, level_d);
                final_d = 1'b0;
              end
            end
          end else if (!pte_misaligned && pte_q.a && (!guest_q || vs_allows(
                  pte_perm, key_q.check
              ))) begin
            page = leaf_page(pte_q.ppn, PTE_PPN_W'(key_q.vpn), level_q);
            if (guest_q && !g_bare) begin
              state_d    = WALK_GSTART;
              gpa_d      = {page, 12'h000};
              final_d    = 1'b1;
              g_d        = path_g;
              vs_leaf_d  = 1'b1;
              vs_level_d = level_q;
              vs_perm_d  = pte_perm;
            end else if (|page[PTE_PPN_W-1:PPN_W]) begin
              // A host leaf is otherwise judged from its TLB entry. Out of
              // range it is judged here, so a refusal stays a page fault.
              if (guest_q || host_allows(pte_perm, key_q.check)) begin
                result_d = RESULT_ACCESS_FAULT;
              end
            end else if (guest_q) begin
              result_d = RESULT_LEAF;
              leaf_d = combined_leaf(key_q, 1'b1, level_q, pte_perm, path_g, page, level_q,
                                     ALL_PERM);
            end else begin
              result_d = RESULT_LEAF;
              leaf_d   = host_leaf(key_q, page, level_q, pte_perm, path_g);
            end
          end
        end else if (!pte_invalid) begin
          // G-stage PTE
          if (!pte_leaf) begin
            if (pte_table_ok) begin
              ptec_write = '{
                  valid: 1'b1,
                  kind: KIND_GSTAGE,
                  vmid: key_q.ctx.vmid,
                  asid: asid_t'(0),
                  g: 1'b0,
                  level: glevel_q,
                  vpn: gpa_vpn,
                  ppn: pte_q.ppn
              };
              state_d     = WALK_ISSUE;
              glevel_d    = glevel_q - 1'b1;
              read_addr_d = gpte_addr(pte_q.ppn, gpa_q, glevel_d, 1'b0);
            end
          end else if (!pte_misaligned && pte_q.a && g_allows(
                  pte_perm, key_q.check, !final_q
              )) begin
            // Entered as the 4 KiB piece touched
            page = leaf_page(pte_q.ppn, gpa_q[ADDR_W-1:12], glevel_q);
            if (|pte_q.ppn[PTE_PPN_W-1:PPN_W]) begin
              result_d = RESULT_ACCESS_FAULT;
            end else begin
              gfill_valid     = 1'b1;
              gfill_leaf.vpn  = gpa_vpn;
              gfill_leaf.kind = KIND_GSTAGE;
              gfill_leaf.vmid = key_q.ctx.vmid;
              gfill_leaf.ppn  = page[PPN_W-1:0];
              gfill_leaf.size = PAGE_4K;
              gfill_leaf.perm = pte_perm;
              if (final_q) begin
                result_d = RESULT_LEAF;
                leaf_d = combined_leaf(key_q, vs_leaf_q, vs_level_q, vs_perm_q, g_q, page,
                                       glevel_q, pte_perm);
              end else begin
                state_d     = WALK_ISSUE;
                gstage_d    = 1'b0;
                read_addr_d = {page, gpa_q[11:0]};
              end
            end
          end
        end
      end

      WALK_GSTART: begin
        if (!gpa_fits) begin
          state_d  = WALK_DONE;
          result_d = RESULT_GUEST_PAGE_FAULT;
        end else if (lookup_grant_i) begin
          state_d = WALK_GRESULT;
        end
      end

      // A refused access takes no L2 TLB hit for its final address
      WALK_GRESULT: begin
        if (!lookup_resp_i.valid) begin
          state_d = WALK_GSTART;
        end else if (lookup_resp_i.l2_hit && !(final_q && key_q.refused)) begin
          page = PTE_PPN_W'(lookup_resp_i.ppn);
          if (!g_allows(lookup_resp_i.perm, key_q.check, !final_q)) begin
            state_d  = WALK_DONE;
            result_d = RESULT_GUEST_PAGE_FAULT;
          end else if (final_q) begin
            state_d  = WALK_DONE;
            result_d = RESULT_LEAF;
            leaf_d = combined_leaf(key_q, vs_leaf_q, vs_level_q, vs_perm_q, g_q, page, '0,
                                   lookup_resp_i.perm);
          end else begin
            state_d     = WALK_ISSUE;
            read_addr_d = {page, gpa_q[11:0]};
          end
        end else begin
          state_d  = WALK_ISSUE;
          gstage_d = 1'b1;
          if (lookup_resp_i.ptec.hit) begin
            glevel_d = lookup_resp_i.ptec.level - 1'b1;
            read_addr_d = gpte_addr(lookup_resp_i.ptec.table_ppn, gpa_q, glevel_d, 1'b0);
          end else begin
            glevel_d    = groot_level(g_mode_q);
            read_addr_d = gpte_addr(g_root_q, gpa_q, glevel_d, 1'b1);
          end
        end
      end

      default: ;
    endcase
  end

  assign lookup_o.valid = (state_q == WALK_GSTART) && gpa_fits;
  assign lookup_o.vpn   = gpa_vpn;
  assign lookup_o.vmid  = key_q.ctx.vmid;

  // Nothing is cached once the walk is marked by a fence
  always_comb begin
    ptec_write_o       = ptec_write;
    ptec_write_o.valid = ptec_write.valid && (state_q == WALK_CHECK) && !killed_q && !kill_i;
  end

  assign gfill_valid_o = gfill_valid && (state_q == WALK_CHECK) && !killed_q && !kill_i;
  assign gfill_leaf_o  = gfill_leaf;

  // ==========================================================================
  // START
  // ==========================================================================
  // A guest walk under vsatp Bare goes straight to the final guest physical
  // address, which is the guest virtual one.
  walk_state_e start_state;
  addr_t       start_read_addr;
  result_e     start_result;
  leaf_t       start_leaf;
  logic        start_guest;
  logic        start_g_bare;

  assign start_guest  = (start_i.key.ctx.kind == KIND_GUEST);
  assign start_g_bare = !start_guest || (start_i.g_mode == STAGE_BARE);

  always_comb begin
    start_state     = WALK_ISSUE;
    start_read_addr = pte_addr(start_i.table_ppn, start_i.key.vpn, start_i.level);
    start_result    = RESULT_LEAF;
    start_leaf      = '0;
    start_leaf.vpn  = start_i.key.vpn;
    start_leaf.kind = start_i.key.ctx.kind;
    start_leaf.vmid = start_i.key.ctx.vmid;
    start_leaf.asid = start_i.key.ctx.asid;
    if (start_guest && (start_i.s1_mode == STAGE_BARE)) begin
      start_read_addr = {PTE_PPN_W'(start_i.key.vpn), 12'h000};
      if (start_g_bare) begin
        start_state = WALK_DONE;
        if (|start_i.key.vpn[VPN_W-1:PPN_W]) begin
          start_result = RESULT_ACCESS_FAULT;
        end
        start_leaf = combined_leaf(start_i.key, 1'b0, '0, '0, 1'b0, PTE_PPN_W'(start_i.key.vpn), '0,
                                   ALL_PERM);
      end else begin
        start_state = WALK_GSTART;
      end
    end else if (!start_g_bare) begin
      start_state = WALK_GSTART;
    end
  end

  // ==========================================================================
  // STATE
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= WALK_IDLE;
      key_q       <= '0;
      guest_q     <= 1'b0;
      g_mode_q    <= STAGE_BARE;
      g_root_q    <= '0;
      killed_q    <= 1'b0;
      level_q     <= '0;
      g_q         <= 1'b0;
      vs_leaf_q   <= 1'b0;
      vs_level_q  <= '0;
      vs_perm_q   <= '0;
      gstage_q    <= 1'b0;
      final_q     <= 1'b0;
      gpa_q       <= '0;
      glevel_q    <= '0;
      read_addr_q <= '0;
      pte_q       <= '0;
      err_q       <= 1'b0;
      result_q    <= RESULT_LEAF;
      leaf_q      <= '0;
    end else if (state_q == WALK_IDLE) begin
      killed_q <= 1'b0;
      if (start_i.valid && !kill_i) begin
        state_q     <= start_state;
        key_q       <= start_i.key;
        guest_q     <= start_guest;
        g_mode_q    <= start_i.g_mode;
        g_root_q    <= start_i.g_root;
        level_q     <= start_i.level;
        g_q         <= start_i.g;
        vs_leaf_q   <= 1'b0;
        gstage_q    <= 1'b0;
        final_q     <= start_guest && (start_i.s1_mode == STAGE_BARE);
        gpa_q       <= start_read_addr;
        read_addr_q <= start_read_addr;
        result_q    <= start_result;
        leaf_q      <= start_leaf;
      end
    end else if (kill_i || killed_q) begin
      // A read taken in the cycle of the kill, or before it, is still
      // answered, so the walker waits for that answer before it takes a
      // new walk.
      killed_q <= 1'b1;
      if ((state_q == WALK_ISSUE) && read_valid_o && read_ready_i) begin
        state_q <= WALK_WAIT;
      end else if ((state_q != WALK_WAIT) || resp_valid_i) begin
        state_q <= WALK_IDLE;
      end
    end else begin
      state_q     <= state_d;
      read_addr_q <= read_addr_d;
      gpa_q       <= gpa_d;
      gstage_q    <= gstage_d;
      final_q     <= final_d;
      level_q     <= level_d;
      glevel_q    <= glevel_d;
      g_q         <= g_d;
      result_q    <= result_d;
      leaf_q      <= leaf_d;
      vs_leaf_q   <= vs_leaf_d;
      vs_level_q  <= vs_level_d;
      vs_perm_q   <= vs_perm_d;
      if (resp_valid_i && (state_q == WALK_WAIT)) begin
        pte_q <= resp_data_i;
        err_q <= resp_err_i;
      end
      if (state_q == WALK_DONE && take_i) begin
        state_q <= WALK_IDLE;
      end
    end
  end

  // The guest physical address kept with a guest-page fault
  always_comb begin
    gfault_o           = '0;
    gfault_o.pte_read  = !final_q;
    gfault_o.gpa_shift = XLEN'(gpa_q[ADDR_W-1:2]);
  end

  assign done_o   = (state_q == WALK_DONE);
  assign result_o = result_q;
  assign leaf_o   = leaf_q;

endmodule
