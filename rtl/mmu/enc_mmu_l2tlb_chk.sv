// Assertions that an L2 TLB hit has the kind and VMID of its lookup, bound into enc_mmu_l2tlb.
// verilator lint_off SYNCASYNCNET
// Assertions sample the reset to disable themselves, which is not a flop
module enc_mmu_l2tlb_chk
  import enc_pkg::*;
  import enc_mmu_pkg::*;
(
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic                                re,
  input logic                 [L2_SET_W-1:0] read_set,
  input logic                                fill_valid_i,
  // verilator lint_off UNUSEDSIGNAL
  // Only the kind and VMID of a fill are recorded
  input leaf_t                               fill_leaf_i,
  input tctx_t                               m1_ctx_i,
  // verilator lint_on UNUSEDSIGNAL
  input logic                 [L2_SET_W-1:0] fill_set,
  input logic                 [L2_WAY_W-1:0] fill_way,
  input logic                 [ L2_WAYS-1:0] way_hit
);

  // Kind and VMID last written into each entry, sampled with the set read
  // because a fill in the cycle of the read is not seen by it
  tkind_e [L2_SETS-1:0][L2_WAYS-1:0] kind_q;
  vmid_t  [L2_SETS-1:0][L2_WAYS-1:0] vmid_q;
  tkind_e [L2_WAYS-1:0]              m1_kind_q;
  vmid_t  [L2_WAYS-1:0]              m1_vmid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q    <= '0;
      vmid_q    <= '0;
      m1_kind_q <= '0;
      m1_vmid_q <= '0;
    end else begin
      if (re) begin
        m1_kind_q <= kind_q[read_set];
        m1_vmid_q <= vmid_q[read_set];
      end
      if (fill_valid_i) begin
        kind_q[fill_set][fill_way] <= fill_leaf_i.kind;
        vmid_q[fill_set][fill_way] <= fill_leaf_i.vmid;
      end
    end
  end

  for (genvar w = 0; w < L2_WAYS; w++) begin : g_way
    a_hit_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      way_hit[w] |-> (m1_kind_q[w] == m1_ctx_i.kind));

    a_hit_vmid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      way_hit[w] && (m1_ctx_i.kind != KIND_HOST) |-> (m1_vmid_q[w] == m1_ctx_i.vmid));
  end

endmodule

bind enc_mmu_l2tlb enc_mmu_l2tlb_chk u_l2tlb_chk (.*);
