// Fence sequencer for the clears, the set reads of the array TLBs and the drain.
module enc_mmu_fence
  import enc_pkg::*;
  import enc_mmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input sfence_t gct_mmu_sfence_i,
  input logic    walkers_idle_i,

  // TO THE TLBS
  output fence_op_t                  fence_o,
  output logic                       busy_o,
  output logic                       dtlb_read_o,
  output logic      [DTLB_SET_W-1:0] dtlb_set_o,
  output logic                       l2_read_o,
  output logic      [  L2_SET_W-1:0] l2_set_o,

  // HANDSHAKES
  output logic    done_o,
  output sfence_t ifu_sfence_o
);

  typedef enum logic [1:0] {
    FENCE_IDLE,
    FENCE_SWEEP,
    FENCE_DRAIN
  } fence_state_e;

  fence_state_e                state_q;
  sfence_t                     request_q;
  logic                        first_q;
  logic         [L2_SET_W-1:0] set_q;

  sfence_t                     request;
  logic                        sweep_all;
  logic                        sweep_none;
  logic                        last_read;

  // A G-stage fence drops the whole VMID, so its address is not looked up
  always_comb begin
    request = gct_mmu_sfence_i;
    if (gct_mmu_sfence_i.kind == SFENCE_GSTAGE) begin
      request.has_addr = 1'b0;
    end
  end

  // A fence with an address reads its own set once. Every set is read when
  // the fence names an ASID or a VMID without an address, because neither
  // is held in flops. A host fence naming nothing reads no set.
  assign sweep_none = (request_q.kind == SFENCE_HOST) && !request_q.has_addr
                      && !request_q.has_asid;
  assign sweep_all  = !request_q.has_addr && !sweep_none;
  assign last_read  = !sweep_all || (set_q == L2_SET_W'(L2_SETS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= FENCE_IDLE;
      request_q <= '0;
      first_q   <= 1'b0;
      set_q     <= '0;
    end else begin
      first_q <= 1'b0;
      case (state_q)
        FENCE_IDLE: begin
          if (gct_mmu_sfence_i.valid) begin
            state_q   <= FENCE_SWEEP;
            request_q <= request;
            first_q   <= 1'b1;
            set_q     <= '0;
          end
        end
        FENCE_SWEEP: begin
          set_q <= set_q + 1'b1;
          if (last_read) begin
            state_q <= FENCE_DRAIN;
          end
        end
        FENCE_DRAIN: begin
          if (walkers_idle_i) begin
            state_q <= FENCE_IDLE;
          end
        end
        default: state_q <= FENCE_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  logic sweeping;

  assign sweeping = (state_q == FENCE_SWEEP) && !sweep_none;

  always_comb begin
    fence_o          = '0;
    fence_o.start    = first_q;
    fence_o.kind     = request_q.kind;
    fence_o.has_addr = request_q.has_addr;
    fence_o.has_asid = request_q.has_asid;
    fence_o.has_vmid = request_q.has_vmid || (request_q.kind == SFENCE_GUEST);
    fence_o.vpn      = request_q.vaddr[12+:VPN_W];
    fence_o.asid     = request_q.asid;
    fence_o.vmid     = request_q.vmid;
  end

  assign busy_o      = gct_mmu_sfence_i.valid || (state_q != FENCE_IDLE);
  assign l2_read_o   = sweeping;
  assign l2_set_o    = request_q.has_addr ? request_q.vaddr[12+:L2_SET_W] : set_q;
  assign dtlb_read_o = sweeping && (request_q.has_addr || (set_q < L2_SET_W'(DTLB_SETS)));
  assign dtlb_set_o  = request_q.has_addr ? request_q.vaddr[12+:DTLB_SET_W] : set_q[DTLB_SET_W-1:0];

  assign done_o      = (state_q == FENCE_DRAIN) && walkers_idle_i;

  always_comb begin
    ifu_sfence_o       = request_q;
    ifu_sfence_o.valid = first_q;
  end

endmodule
