// PTE cache of 16 S-, VS- and G-stage non-leaf PTEs that let a walk skip the levels above them.
module enc_mmu_ptec
  import enc_pkg::*;
  import enc_mmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // LOOKUP IN M1
  input  vpn_t      vpn_i,
  input  tctx_t     ctx_i,
  output ptec_hit_t hit_o,

  // WRITES FROM THE WALKERS, LOWER WALKER FIRST
  input ptec_write_t [NUM_WALKERS-1:0] write_i,

  // FENCE
  // verilator lint_off UNUSEDSIGNAL
  // Every fence empties its whole kind or VMID
  input fence_op_t fence_i
  // verilator lint_on UNUSEDSIGNAL
);

  // Points to the table at level-1 for every address under vpn
  typedef struct packed {
    logic                 valid;
    tkind_e               kind;
    vmid_t                vmid;
    asid_t                asid;
    logic                 g;
    logic [LEVEL_W-1:0]   level;
    vpn_t                 vpn;
    logic [PTE_PPN_W-1:0] ppn;
  } entry_t;

  entry_t [ PTEC_SIZE-1:0] entry_q;
  logic   [PTEC_IDX_W-1:0] victim_q;

  // verilator lint_off UNUSEDSIGNAL
  // Each level compares its own prefix
  function automatic logic prefix_match(logic [LEVEL_W-1:0] level, vpn_t a, vpn_t b);
    case (level)
      2'd1:    return a[VPN_W-1:VPN_PART_W] == b[VPN_W-1:VPN_PART_W];
      2'd2:    return a[VPN_W-1:2*VPN_PART_W] == b[VPN_W-1:2*VPN_PART_W];
      default: return a[VPN_W-1:3*VPN_PART_W] == b[VPN_W-1:3*VPN_PART_W];
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // LOOKUP
  // ==========================================================================
  // The deepest table wins, then the lowest entry
  logic [PTEC_SIZE-1:0] match;
  vpn_t                 lookup_vpn;

  assign lookup_vpn = compare_vpn(ctx_i.kind, vpn_i);

  always_comb begin
    for (int i = 0; i < PTEC_SIZE; i++) begin
      match[i] = entry_q[i].valid && (entry_q[i].kind == ctx_i.kind) &&
          prefix_match(entry_q[i].level, entry_q[i].vpn, lookup_vpn) &&
          ((ctx_i.kind == KIND_HOST) || (entry_q[i].vmid == ctx_i.vmid)) &&
          ((ctx_i.kind == KIND_GSTAGE) || entry_q[i].g || (entry_q[i].asid == ctx_i.asid));
    end
  end

  always_comb begin
    hit_o = '0;
    for (int level = 3; level >= 1; level--) begin
      for (int i = PTEC_SIZE - 1; i >= 0; i--) begin
        if (match[i] && (entry_q[i].level == LEVEL_W'(level))) begin
          hit_o.hit       = 1'b1;
          hit_o.level     = entry_q[i].level;
          hit_o.table_ppn = entry_q[i].ppn;
          hit_o.g         = entry_q[i].g;
        end
      end
    end
  end

  // ==========================================================================
  // FENCE
  // ==========================================================================
  // A host fence takes the S-stage entries, a guest fence the VS-stage
  // entries of its VMID, and a G-stage fence the VS- and G-stage entries of
  // its VMID or of every VMID.
  logic [PTEC_SIZE-1:0] fence_clear;

  always_comb begin
    for (int i = 0; i < PTEC_SIZE; i++) begin
      unique case (fence_i.kind)
        SFENCE_HOST: fence_clear[i] = (entry_q[i].kind == KIND_HOST);
        SFENCE_GUEST:
        fence_clear[i] = (entry_q[i].kind == KIND_GUEST) && (entry_q[i].vmid == fence_i.vmid);
        default:
        fence_clear[i] = (entry_q[i].kind != KIND_HOST)
                         && (!fence_i.has_vmid || (entry_q[i].vmid == fence_i.vmid));
      endcase
      fence_clear[i] = fence_clear[i] && fence_i.start;
    end
  end

  // ==========================================================================
  // WRITE
  // ==========================================================================
  ptec_write_t                  write;
  logic        [PTEC_IDX_W-1:0] write_idx;
  logic                         all_valid;

  always_comb begin
    write = write_i[NUM_WALKERS-1];
    for (int w = NUM_WALKERS - 1; w >= 0; w--) begin
      if (write_i[w].valid) begin
        write = write_i[w];
      end
    end
  end

  always_comb begin
    write_idx = victim_q;
    all_valid = 1'b1;
    for (int i = PTEC_SIZE - 1; i >= 0; i--) begin
      if (!entry_q[i].valid) begin
        write_idx = PTEC_IDX_W'(i);
        all_valid = 1'b0;
      end
    end
  end

  // Walks in flight are killed with the fence, so no write follows its start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q  <= '0;
      victim_q <= '0;
    end else if (|fence_clear) begin
      for (int i = 0; i < PTEC_SIZE; i++) begin
        if (fence_clear[i]) begin
          entry_q[i].valid <= 1'b0;
        end
      end
    end else if (write.valid) begin
      entry_q[write_idx] <= '{
          valid: 1'b1,
          kind: write.kind,
          vmid: (write.kind == KIND_HOST) ? vmid_t'(0) : write.vmid,
          asid: (write.kind == KIND_GSTAGE) ? asid_t'(0) : write.asid,
          g: write.g && (write.kind != KIND_GSTAGE),
          level: write.level,
          vpn: compare_vpn(write.kind, write.vpn),
          ppn: write.ppn
      };
      if (all_valid) begin
        victim_q <= victim_q + 1'b1;
      end
    end
  end

endmodule
