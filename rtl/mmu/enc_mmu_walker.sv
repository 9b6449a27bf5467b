// Page table walker with one PTE read in flight, from the start level to the leaf.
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
  output vpn_t        vpn_o,
  output asid_t       asid_o,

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
  output logic        done_o,
  output result_e     result_o,
  output leaf_t       leaf_o,
  input  logic        take_i
);

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_ISSUE,
    WALK_WAIT,
    WALK_CHECK,
    WALK_DONE
  } walk_state_e;

  // PTE fields
  typedef struct packed {
    logic [9:0]           reserved;
    logic [PTE_PPN_W-1:0] ppn;
    logic [1:0]           rsw;
    logic                 d;
    logic                 a;
    logic                 g;
    logic                 u;
    logic                 x;
    logic                 w;
    logic                 r;
    logic                 v;
  } pte_t;

  walk_state_e                 state_q;
  vpn_t                        vpn_q;
  asid_t                       asid_q;
  logic        [  LEVEL_W-1:0] level_q;
  logic        [PTE_PPN_W-1:0] table_q;
  logic                        g_q;
  logic                        killed_q;
  // verilator lint_off UNUSEDSIGNAL
  // The bits reserved for software are ignored
  pte_t                        pte_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                        err_q;
  result_e                     result_q;
  leaf_t                       leaf_q;

  function automatic logic [VPN_PART_W-1:0] vpn_part(vpn_t vpn, logic [LEVEL_W-1:0] level);
    return vpn[level*VPN_PART_W+:VPN_PART_W];
  endfunction

  assign idle_o     = (state_q == WALK_IDLE);
  assign joinable_o = !killed_q && (state_q != WALK_IDLE) && (state_q != WALK_DONE);
  assign vpn_o      = vpn_q;
  assign asid_o     = asid_q;

  // ==========================================================================
  // PTE ADDRESS AND ITS PMP CHECK
  // ==========================================================================
  paddr_t pte_paddr;
  logic   pte_out_of_range;
  logic   pte_allow;
  logic   [1:0] allow;
  logic         split;

  assign pte_paddr        = {table_q[PPN_W-1:0], vpn_part(vpn_q, level_q), 3'b000};
  assign pte_out_of_range = |table_q[PTE_PPN_W-1:PPN_W];

  // Page table reads are checked as S-mode reads on both granules
  enc_mmu_pmp_check #(
    .GRANULES(2)
  ) u_pmp (
    .cfg_i   (pmp_cfg_i),
    .addr_i  (pmp_addr_i),
    .ignore_i(pmp_ignore_i),
    .paddr_i (pte_paddr),
    .priv_i  (PRIV_S),
    .access_i(ACCESS_READ),
    .allow_o (allow),
    .split_o (split)
  );

  // A PTE that one entry matches only in part is refused
  assign pte_allow = (&allow) && !split && !pte_out_of_range;

  assign read_valid_o = (state_q == WALK_ISSUE) && pte_allow;
  assign read_paddr_o = pte_paddr;

  // ==========================================================================
  // PTE CHECK
  // ==========================================================================
  logic    check_next;
  result_e check_result;
  leaf_t   check_leaf_value;
  logic    path_g;

  assign path_g = g_q || pte_q.g;

  always_comb begin
    logic misaligned;
    logic invalid;
    misaligned = 1'b0;
    case (level_q)
      2'd1:    misaligned = |pte_q.ppn[VPN_PART_W-1:0];
      2'd2:    misaligned = |pte_q.ppn[2*VPN_PART_W-1:0];
      2'd3:    misaligned = |pte_q.ppn[3*VPN_PART_W-1:0];
      default: misaligned = 1'b0;
    endcase
    invalid = !pte_q.v || (!pte_q.r && pte_q.w) || (|pte_q.reserved);

    check_next = 1'b0;
    check_result = RESULT_PAGE_FAULT;
    if (err_q) begin
      check_result = RESULT_ACCESS_FAULT;
    end else if (invalid) begin
      check_result = RESULT_PAGE_FAULT;
    end else if (pte_q.r || pte_q.x) begin
      if (misaligned || !pte_q.a) begin
        check_result = RESULT_PAGE_FAULT;
      end else if (|pte_q.ppn[PTE_PPN_W-1:PPN_W]) begin
        check_result = RESULT_ACCESS_FAULT;
      end else begin
        check_result = RESULT_LEAF;
      end
    end else if ((level_q != '0) && !pte_q.d && !pte_q.a && !pte_q.u) begin
      check_next = 1'b1;
    end
  end

  // The leaf's PPN takes the address bits below its level
  always_comb begin
    ppn_t ppn;
    ppn = pte_q.ppn[PPN_W-1:0];
    for (int level = 1; level <= 3; level++) begin
      if (level_q >= LEVEL_W'(level)) begin
        ppn[(level-1)*VPN_PART_W+:VPN_PART_W] = vpn_q[(level-1)*VPN_PART_W+:VPN_PART_W];
      end
    end
    check_leaf_value      = '0;
    check_leaf_value.vpn  = vpn_q;
    check_leaf_value.asid = asid_q;
    check_leaf_value.ppn  = ppn;
    check_leaf_value.size = page_size_e'(level_q);
    check_leaf_value.perm = '{r: pte_q.r, w: pte_q.w, x: pte_q.x, u: pte_q.u, d: pte_q.d};
    check_leaf_value.g    = path_g;
  end

  always_comb begin
    ptec_write_o = '0;
    ptec_write_o.valid = (state_q == WALK_CHECK) && check_next && !killed_q && !kill_i
                         && !(|pte_q.ppn[PTE_PPN_W-1:PPN_W]);
    ptec_write_o.level = level_q;
    ptec_write_o.vpn = vpn_q;
    ptec_write_o.asid = asid_q;
    ptec_write_o.ppn = pte_q.ppn[PPN_W-1:0];
    ptec_write_o.g = path_g;
  end

  // ==========================================================================
  // STATE
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= WALK_IDLE;
      vpn_q    <= '0;
      asid_q   <= '0;
      level_q  <= '0;
      table_q  <= '0;
      g_q      <= 1'b0;
      killed_q <= 1'b0;
      pte_q    <= '0;
      err_q    <= 1'b0;
      result_q <= RESULT_LEAF;
      leaf_q   <= '0;
    end else begin
      case (state_q)
        WALK_IDLE: begin
          killed_q <= 1'b0;
          if (start_i.valid && !kill_i) begin
            state_q <= WALK_ISSUE;
            vpn_q   <= start_i.vpn;
            asid_q  <= start_i.asid;
            level_q <= start_i.level;
            table_q <= start_i.table_ppn;
            g_q     <= start_i.g;
            leaf_q  <= '{vpn: start_i.vpn, asid: start_i.asid, size: PAGE_4K, kind: KIND_HOST, default: '0};
          end
        end
        WALK_ISSUE: begin
          // A read taken in the cycle of the kill is still answered, so the
          // walker waits for that answer before it takes a new walk
          if (kill_i && read_valid_o && read_ready_i) begin
            state_q  <= WALK_WAIT;
            killed_q <= 1'b1;
          end else if (kill_i) begin
            state_q <= WALK_IDLE;
          end else if (!pte_allow) begin
            state_q  <= WALK_DONE;
            result_q <= RESULT_ACCESS_FAULT;
          end else if (read_ready_i) begin
            state_q <= WALK_WAIT;
          end
        end
        WALK_WAIT: begin
          if (kill_i) begin
            killed_q <= 1'b1;
          end
          if (resp_valid_i) begin
            state_q <= (killed_q || kill_i) ? WALK_IDLE : WALK_CHECK;
            pte_q   <= resp_data_i;
            err_q   <= resp_err_i;
          end
        end
        WALK_CHECK: begin
          if (kill_i) begin
            state_q <= WALK_IDLE;
          end else if (check_next) begin
            state_q <= WALK_ISSUE;
            level_q <= level_q - 1'b1;
            table_q <= pte_q.ppn;
            g_q     <= path_g;
          end else begin
            state_q  <= WALK_DONE;
            result_q <= check_result;
            leaf_q   <= check_leaf_value;
          end
        end
        WALK_DONE: begin
          if (kill_i || take_i) begin
            state_q <= WALK_IDLE;
          end
        end
        default: state_q <= WALK_IDLE;
      endcase
    end
  end

  assign done_o   = (state_q == WALK_DONE);
  assign result_o = result_q;
  assign leaf_o   = leaf_q;

endmodule
