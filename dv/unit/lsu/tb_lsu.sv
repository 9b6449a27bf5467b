// Testbench of the load-store unit with a behavioural D-cache and Bare-mode MMU.
module tb_lsu #(
  parameter string DEFAULT_TEST = "random"
);

  import enc_pkg::*;
  import lsu_model_pkg::*;

  // ==========================================================================
  // CLOCK, RESET AND LIMITS
  // ==========================================================================
  logic clk;
  logic rst_n;
  int   cycle;

  localparam int unsigned WATCHDOG   = 5000;
  localparam longint unsigned WINDOW = 64'h0000_0000_8000_1000;
  localparam longint unsigned IO_WINDOW = 64'h0000_0000_0800_0000;
  // Store data delay that sets when the sta_load_race loads are recycled
  localparam int unsigned RACE_DATA_DELAY = 8;
  // Hypervisor accesses, and the page on which a V=1 access takes a
  // guest-page fault in the Bare-mode MMU
  localparam longint unsigned HYP_WINDOW = WINDOW + 64'h2_0000;
  localparam longint unsigned GUEST_FAULT_PAGE = WINDOW + 64'h3_0000;

  // Guest physical address the MMU reports for a guest-page fault
  function automatic xlen_t guest_gpa(xlen_t vaddr);
    return 64'h0000_0100_0000_0000 | vaddr;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // DUT NETS
  // ==========================================================================
  csr_state_t                         gct_csr;
  flush_t                             gct_flush;
  redirect_t                          fxu_redirect;
  gct_tag_t                           gct_head;
  complete_t                          gct_complete;
  disp_group_t                        idu_dispatch;
  ren_group_t                         map_rename;
  logic [LSQ_IDX_W:0]                 lq_free;
  logic [LSQ_IDX_W:0]                 sq_free;
  lsq_id_t                            lq_tail;
  lsq_id_t                            sq_tail;
  issue_t   [NUM_LS_PIPES-1:0]        ls_issue;
  logic     [NUM_LS_PIPES-1:0]        ls_kill;
  xlen_t    [NUM_LS_PIPES-1:0]        ls_base;
  std_t     [NUM_FX_PIPES-1:0]        fx_std;
  std_t                               fp_std;
  recycle_t [NUM_LS_PIPES-1:0]        recycle;
  logic     [NUM_LS_PIPES-1:0]        reject;
  wb_t      [NUM_LS_PIPES-1:0]        wb;
  finish_t  [NUM_LS_PIPES-1:0]        finish;
  order_flush_t                       order;
  logic                               sq_empty;
  logic                               side_effect;
  tlb_req_t  [NUM_LS_PIPES-1:0]       mmu_req;
  tlb_resp_t [NUM_LS_PIPES-1:0]       mmu_resp;
  walk_req_t                          walk_req;
  logic                               walk_ready;
  walk_resp_t                         walk_resp;
  dc_req_a0_t    [NUM_LS_PIPES-1:0]   dcu_req;
  dc_tag_a2_t    [NUM_LS_PIPES-1:0]   dcu_tag;
  dc_resp_a2_t   [NUM_LS_PIPES-1:0]   dcu_resp;
  dc_miss_req_t  [NUM_LS_PIPES-1:0]   dcu_miss_req;
  dc_miss_resp_t [NUM_LS_PIPES-1:0]   dcu_miss_resp;
  line_event_t                        dcu_event;
  drain_t                             drain;
  logic                               drain_ready;
  own_req_t                           own;
  logic                               own_ready;
  io_req_t                            io_req;
  io_resp_t                           io_resp;
  atomic_req_t                        atomic_req;
  atomic_resp_t                       atomic_resp;

  enc_lsu dut (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .gct_csr_i              (gct_csr),
    .gct_flush_i            (gct_flush),
    .fxu_redirect_i         (fxu_redirect),
    .gct_head_i             (gct_head),
    .gct_complete_i         (gct_complete),
    .idu_dispatch_i         (idu_dispatch),
    .map_rename_i           (map_rename),
    .lsu_idu_lq_free_o      (lq_free),
    .lsu_idu_sq_free_o      (sq_free),
    .lsu_map_lq_tail_o      (lq_tail),
    .lsu_map_sq_tail_o      (sq_tail),
    .isu_ls_issue_i         (ls_issue),
    .isu_ls_kill_i          (ls_kill),
    .fxu_lsu_base_i         (ls_base),
    .fxu_lsu_std_i          (fx_std),
    .fpu_lsu_std_i          (fp_std),
    .lsu_isu_recycle_o      (recycle),
    .lsu_isu_reject_o       (reject),
    .lsu_wb_o               (wb),
    .lsu_gct_finish_o       (finish),
    .lsu_gct_order_o        (order),
    .lsu_gct_sq_empty_o     (sq_empty),
    .lsu_gct_side_effect_o  (side_effect),
    .lsu_mmu_req_o          (mmu_req),
    .mmu_lsu_resp_i         (mmu_resp),
    .mmu_lsu_fill_i         (1'b0),
    .mmu_lsu_walk_req_i     (walk_req),
    .lsu_mmu_walk_ready_o   (walk_ready),
    .lsu_mmu_walk_resp_o    (walk_resp),
    .lsu_dcu_req_o          (dcu_req),
    .lsu_dcu_tag_o          (dcu_tag),
    .dcu_lsu_resp_i         (dcu_resp),
    .lsu_dcu_miss_o         (dcu_miss_req),
    .dcu_lsu_miss_i         (dcu_miss_resp),
    .dcu_lsu_event_i        (dcu_event),
    .lsu_dcu_drain_o        (drain),
    .dcu_lsu_drain_ready_i  (drain_ready),
    .lsu_dcu_own_o          (own),
    .dcu_lsu_own_ready_i    (own_ready),
    .lsu_dcu_io_o           (io_req),
    .dcu_lsu_io_ready_i     (io_ready),
    .dcu_lsu_io_resp_i      (io_resp),
    .lsu_dcu_atomic_o       (atomic_req),
    .dcu_lsu_atomic_ready_i (atomic_ready),
    .dcu_lsu_atomic_resp_i  (atomic_resp)
  );

  // I/O and atomic channels. An I/O access answers two cycles after it is
  // taken, with an error from IO_ERROR_BASE up and on the behavioural
  // memory below. Atomic steps are taken every other cycle and work on the
  // same memory, with one reservation.
  logic       io_ready;
  logic       atomic_ready;
  logic [1:0] io_wait;
  logic       atomic_busy;
  bit         reserved;
  longint unsigned reserved_line;

  assign io_ready     = io_req.valid && (io_wait == '0) && !io_resp.valid;
  assign atomic_ready = atomic_req.valid && !atomic_busy;

`ifndef LSU_REAL_DCU
  function automatic xlen_t atomic_read(atomic_req_t req);
    return dcache.read_dw({16'h0, req.paddr[PADDR_W-1:3], 3'b000}) >> (8 * req.paddr[2:0]);
  endfunction

  function automatic void atomic_write(atomic_req_t req);
    for (int b = 0; b < (1 << req.size); b++) begin
      dcache.mem[{16'h0, req.paddr} + b] = req.data[8*b +: 8];
    end
  endfunction

  // Answer of one atomic step; the SC check reads the reservation first
  function automatic atomic_resp_t atomic_step(atomic_req_t req);
    atomic_resp_t    resp;
    longint unsigned line;
    line         = {16'h0, req.paddr} >> LINE_OFF_W;
    resp         = '0;
    resp.valid   = 1'b1;
    resp.data    = atomic_read(req);
    resp.sc_fail = !(reserved && (reserved_line == line));
    unique case (req.op)
      ATOM_LR: begin
        reserved      = 1'b1;
        reserved_line = line;
      end
      ATOM_SC: begin
        if (!resp.sc_fail) begin
          atomic_write(req);
        end
        reserved = 1'b0;
      end
      ATOM_WRITE: atomic_write(req);
      ATOM_CLEAR: reserved = 1'b0;
      default: ;
    endcase
    return resp;
  endfunction
`endif

  localparam longint unsigned IO_ERROR_BASE = 64'h1000_0000;

  io_req_t         io_taken;
  longint unsigned io_sent[$];        // address and write flag of each I/O access taken

`ifndef LSU_REAL_DCU
  function automatic io_resp_t io_step(io_req_t req);
    io_resp_t resp;
    resp       = '0;
    resp.valid = 1'b1;
    resp.err   = ({16'h0, req.paddr} >= IO_ERROR_BASE);
    if (!resp.err && req.write) begin
      for (int b = 0; b < (1 << req.size); b++) begin
        dcache.mem[{16'h0, req.paddr} + b] = req.data[8*b +: 8];
      end
    end else if (!resp.err) begin
      resp.data = dcache.read_dw({16'h0, req.paddr[PADDR_W-1:3], 3'b000}) >> (8 * req.paddr[2:0]);
    end
    return resp;
  endfunction
`endif

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_wait     <= '0;
      io_resp     <= '0;
      atomic_resp <= '0;
      atomic_busy <= 1'b0;
      io_taken    <= '0;
      reserved    = 1'b0;
      io_sent.delete();
    end else begin
      io_resp <= '0;
      if (io_ready) begin
        io_wait  <= 2'd2;
        io_taken <= io_req;
        if ({16'h0, io_req.paddr} < IO_ERROR_BASE) begin
          io_sent.push_back({io_req.paddr, 15'h0, io_req.write});
        end
      end else if (io_wait != '0) begin
        io_wait <= io_wait - 1'b1;
`ifndef LSU_REAL_DCU
        if (io_wait == 2'd1) begin
          io_resp <= io_step(io_taken);
        end
`endif
      end
      atomic_busy <= atomic_ready;
      atomic_resp <= '0;
`ifndef LSU_REAL_DCU
      if (atomic_ready) begin
        atomic_resp <= atomic_step(atomic_req);
      end
`endif
    end
  end

`ifndef LSU_REAL_DCU
  // Reservation clear after a trap or return: the D-cache must see
  // ATOM_CLEAR before any other atomic request, or its reservation outlives
  // the trap. A request taken in the flush cycle is older than the flush.
  bit          clear_owed;
  int unsigned clears_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_owed = 1'b0;
    end else begin
      if (atomic_ready) begin
        if (atomic_req.op == ATOM_CLEAR) begin
          clear_owed = 1'b0;
          clears_seen++;
        end else if (clear_owed) begin
          fail($sformatf("atomic request %s after a trap or return flush without ATOM_CLEAR",
                         atomic_req.op.name()));
          clear_owed = 1'b0;
        end
      end
      if (gct_flush.valid && (gct_flush.kind inside {FLUSH_TRAP, FLUSH_XRET})) begin
        clear_owed = 1'b1;
      end
    end
  end
`endif

  // The real D-cache build is chosen by a define in its file list
`ifdef LSU_REAL_DCU
  lsu_dcu_system dcache (
`else
  lsu_dcache_model dcache (
`endif
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .lsu_dcu_req_i          (dcu_req),
    .lsu_dcu_tag_i          (dcu_tag),
    .dcu_lsu_resp_o         (dcu_resp),
    .lsu_dcu_miss_i         (dcu_miss_req),
    .dcu_lsu_miss_o         (dcu_miss_resp),
    .dcu_lsu_event_o        (dcu_event),
    .lsu_dcu_drain_i        (drain),
    .dcu_lsu_drain_ready_o  (drain_ready),
    .lsu_dcu_own_i          (own),
    .dcu_lsu_own_ready_o    (own_ready)
  );

`ifdef LSU_REAL_DCU
  enc_mmu u_mmu (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .gct_csr_i              (gct_csr),
    .gct_flush_i            (gct_flush),
    .gct_mmu_csr_i          ('0),
    .mmu_gct_csr_rdata_o    (),
    .gct_mmu_sfence_i       ('0),
    .mmu_gct_sfence_done_o  (),
    .mmu_ifu_sfence_o       (),
    .lsu_mmu_req_i          (mmu_req),
    .mmu_lsu_resp_o         (mmu_resp),
    .mmu_lsu_fill_o         (),
    .mmu_lsu_walk_req_o     (),
    .lsu_mmu_walk_ready_i   (walk_ready),
    .lsu_mmu_walk_resp_i    (walk_resp),
    .ifu_mmu_itlb_req_i     ('0),
    .mmu_ifu_itlb_fill_o    (),
    .ifu_mmu_pmp_i          ('0),
    .mmu_ifu_pmp_fault_o    ()
  );
`else
  // Bare-mode translation: request in A0, answer in A2
  tlb_req_t [NUM_LS_PIPES-1:0] mmu_a1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mmu_a1_q <= '0;
      mmu_resp <= '0;
    end else begin
      mmu_a1_q <= mmu_req;
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        mmu_resp[p]           <= '0;
        mmu_resp[p].valid     <= mmu_a1_q[p].valid;
        mmu_resp[p].paddr     <= mmu_a1_q[p].vaddr[PADDR_W-1:0];
        mmu_resp[p].io        <= (mmu_a1_q[p].vaddr[PADDR_W-1:0] < IO_LIMIT);
        mmu_resp[p].exc.valid <= mmu_a1_q[p].valid && (|mmu_a1_q[p].vaddr[63:PADDR_W]);
        mmu_resp[p].exc.cause <= mmu_a1_q[p].store ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
        if (mmu_a1_q[p].valid && mmu_a1_q[p].ctx.virt
            && (mmu_a1_q[p].vaddr[63:12] == GUEST_FAULT_PAGE[63:12])) begin
          mmu_resp[p].exc.valid       <= 1'b1;
          mmu_resp[p].exc.cause       <= mmu_a1_q[p].store ? EXC_STORE_GUEST_PAGE
                                                           : EXC_LOAD_GUEST_PAGE;
          // GVA is the LSU's to set; the MMU answer leaves it at random
          mmu_resp[p].htrap.gva       <= 1'($urandom);
          mmu_resp[p].htrap.pte_read  <= mmu_a1_q[p].vaddr[3];
          mmu_resp[p].htrap.gpa_shift <= guest_gpa(mmu_a1_q[p].vaddr) >> 2;
        end else if (mmu_a1_q[p].valid) begin
          // Trap values are only read with a guest-page fault
          mmu_resp[p].htrap <= 66'({$urandom, $urandom, $urandom});
        end
      end
    end
  end
`endif

  assign walk_req    = '0;

  // Pipe internals read for coverage counts only
  enc_lsu_pkg::reject_e [NUM_LS_PIPES-1:0] a3_reason;
  logic [NUM_LS_PIPES-1:0]                 a3_is_fp;
  preg_t [NUM_LS_PIPES-1:0]                a3_pdst;
  logic [NUM_LS_PIPES-1:0]                 a3_forwarded;

  assign a3_reason[0]    = dut.g_pipe[0].u_pipe.u_result.a3_reason_q;
  assign a3_reason[1]    = dut.g_pipe[1].u_pipe.u_result.a3_reason_q;
  assign a3_is_fp[0]     = dut.g_pipe[0].u_pipe.u_result.a3_op_q.is_fp;
  assign a3_is_fp[1]     = dut.g_pipe[1].u_pipe.u_result.a3_op_q.is_fp;
  assign a3_pdst[0]      = dut.g_pipe[0].u_pipe.u_result.a3_op_q.pdst;
  assign a3_pdst[1]      = dut.g_pipe[1].u_pipe.u_result.a3_op_q.pdst;
  assign a3_forwarded[0] = |dut.g_pipe[0].u_pipe.u_result.a3_fwd_hit_q;
  assign a3_forwarded[1] = |dut.g_pipe[1].u_pipe.u_result.a3_fwd_hit_q;

  logic [NUM_LS_PIPES-1:0]                 own_group_flush;
  enc_lsu_pkg::ls_op_t [NUM_LS_PIPES-1:0]  a1_op;
  logic [NUM_LS_PIPES-1:0]                 a1_live;
  vaddr_t [NUM_LS_PIPES-1:0]               a1_vaddr;

  // An older load in A3 whose search found a younger load of its own group
  assign own_group_flush[0] = dut.g_pipe[0].u_pipe.u_result.a3_load_hit_q.hit
                              && (dut.g_pipe[0].u_pipe.u_result.a3_load_hit_q.gct
                                  == dut.g_pipe[0].u_pipe.u_result.a3_op_q.gct);
  assign own_group_flush[1] = dut.g_pipe[1].u_pipe.u_result.a3_load_hit_q.hit
                              && (dut.g_pipe[1].u_pipe.u_result.a3_load_hit_q.gct
                                  == dut.g_pipe[1].u_pipe.u_result.a3_op_q.gct);
  assign a1_op[0]           = dut.g_pipe[0].u_pipe.u_addr.a1_op_q;
  assign a1_op[1]           = dut.g_pipe[1].u_pipe.u_addr.a1_op_q;
  assign a1_live[0]         = dut.g_pipe[0].u_pipe.u_addr.a1_live;
  assign a1_live[1]         = dut.g_pipe[1].u_pipe.u_addr.a1_live;
  assign a1_vaddr[0]        = dut.g_pipe[0].u_pipe.u_addr.a1_vaddr_q;
  assign a1_vaddr[1]        = dut.g_pipe[1].u_pipe.u_addr.a1_vaddr_q;

  // ==========================================================================
  // PROGRAM
  // ==========================================================================
  typedef enum int {
    KIND_LOAD,
    KIND_STORE,
    KIND_BRANCH
  } kind_e;

  typedef struct {
    kind_e           kind;
    longint unsigned addr;
    int unsigned     size;
    bit              sign;
    bit              is_fp;
    longint unsigned data;
    int              addr_delay;     // cycles from dispatch to the earliest issue
    int              data_delay;
    int              pipe;           // -1 for any
    bit              barrier;        // nothing younger dispatches before it completes
    bit              mispredict;
    bit              expect_exc;
    exc_cause_e      expect_cause;
    int              imm;
    mem_op_e         op;             // MEM_LOAD or MEM_STORE, or an LR, SC or AMO
    bit              hyp;            // HLV or HSV
    bit              hlvx;
    hyp_trap_t       expect_htrap;   // with expect_exc
    bit              late_fault_ok;  // store that may take a late access fault or complete
  } instr_t;

  instr_t prog[$];

  class uop_c;
    int          instr;
    fu_e         fu;
    int          slot;
    gct_tag_t    gct;
    lsq_id_t     lq_id;
    lsq_id_t     sq_id;
    preg_t       pdst;
    int          ready_cycle;
    bit          issued;
    bit          finished;
    exc_t        exc;
    longint unsigned value;
    bit          has_value;
    int          issue_cycle;
    bit          rejected;
  endclass

  class group_c;
    gct_tag_t    gct;
    int          first_instr;
    int          n_instr;
    uop_c        uops[$];
    bit          renamed;
  endclass

  group_c groups[$];              // in flight, oldest first
  uop_c   by_preg[int];           // load destinations in flight
  lsu_model model;

  // ==========================================================================
  // TEST STATE
  // ==========================================================================
  string       test_name;
  int          next_instr;
  int          committed;
  int          scalar_left;
  gct_tag_t    gct_tail;
  int unsigned preg_next;
  bit          order_pending;
  order_flush_t order_record;
  bit          order_staged;          // reported, not yet in the record
  order_flush_t order_stage;
  int          last_commit_cycle;
  int          errors;
  int          reset_at;
  bit          in_reset;
  bit          done_mispredict[int];

  // Counters read by the directed checks
  int unsigned reject_count[8];
  int unsigned irq_rate;              // one interrupt try in this many cycles, 0 for none
  int unsigned interrupts;
  int unsigned io_checked;
  int unsigned order_flushes;
  int unsigned scalar_flushes;
  int unsigned head_refetches;
  int unsigned redirects;
  int unsigned own_early;
  int unsigned load_hits_fast;
  int unsigned load_fwd_fast;
  int unsigned load_slow;
  int unsigned latency_errors;
  int unsigned exc_seen;
  int unsigned late_faults;           // store access faults of a finished STA
  int unsigned late_dropped;          // such faults after the group completed
  bit          late_bins[2][2][int];  // instructions by error line, faulted or completed
  bit          head_asked;            // the SQ head's ownership request is out
  longint unsigned head_asked_line;
  int unsigned resets;
  bit          exc_instr[int];        // instructions that took their expected exception
  bit          review4_done;
  int          review4_at;
  longint unsigned race_line[$];      // lines the sta_load_race test installs
  bit          race_bin[12];          // relative A1 timings seen, see race_cover
  bit          reject_race_bin[4];    // reject_race timings seen, see race_cover
  csr_state_t  mode_at[int];          // mode set once the program reaches the index
  acc_ctx_t    ctx_at[longint unsigned];  // context expected at the MMU port by address
  bit          ctx_seen[longint unsigned];
  int          last_kill_cycle;
  bit          htrap_expected[int];
  bit          htrap_ok[int];

  // Pipeline state of the testbench's own stages
  group_c      dispatched_g;          // on idu_dispatch in the current cycle
  uop_c        rf_uop[NUM_LS_PIPES];  // on isu_ls_issue in the current cycle
  bit          random_issue;
  bit          random_stream;
  int          disjoint_end;          // program index after the disjoint pairs
  bit          dispatch_gaps;         // random cycles without dispatch
  bit          redirect_now;
  bit          flush_now;
  int          dispatched_loads_now;
  int          dispatched_stores_now;

  // ==========================================================================
  // PROGRAM BUILDERS
  // ==========================================================================
  function automatic instr_t mem_instr(kind_e kind, longint unsigned addr, int unsigned size);
    instr_t in;
    in.kind       = kind;
    in.addr       = addr;
    in.size       = size;
    in.sign       = $urandom % 2;
    in.is_fp      = 1'b0;
    in.data       = {$urandom, $urandom};
    in.addr_delay = 0;
    in.data_delay = 0;
    in.pipe       = -1;
    in.barrier    = 1'b0;
    in.mispredict = 1'b0;
    in.expect_exc = 1'b0;
    in.expect_cause = EXC_LOAD_ACCESS;
    in.imm        = int'($urandom % 128) - 64;
    in.op         = (kind == KIND_STORE) ? MEM_STORE : MEM_LOAD;
    in.hyp        = 1'b0;
    in.hlvx       = 1'b0;
    in.expect_htrap = '0;
    in.late_fault_ok = 1'b0;
    return in;
  endfunction

  // HLV, HLVX or HSV
  function automatic instr_t hyp_instr(kind_e kind, longint unsigned addr, int unsigned size,
                                       bit hlvx);
    instr_t in;
    in      = mem_instr(kind, addr, size);
    in.hyp  = 1'b1;
    in.hlvx = hlvx;
    return in;
  endfunction

  // LR (a load kind), SC or AMO (store kinds), alone and at the head
  function automatic instr_t atomic_instr(mem_op_e op, longint unsigned addr, int unsigned size,
                                          longint unsigned data);
    instr_t in;
    in         = mem_instr((op == MEM_LR) ? KIND_LOAD : KIND_STORE, addr, size);
    in.op      = op;
    in.sign    = 1'b1;
    in.data    = data;
    in.barrier = 1'b1;
    return in;
  endfunction

  function automatic bit is_atomic(int index);
    return (prog[index].op != MEM_LOAD) && (prog[index].op != MEM_STORE);
  endfunction

  // A branch that nothing younger is dispatched behind until it completes
  function automatic instr_t barrier_branch();
    instr_t in;
    in         = branch_instr(1'b0);
    in.barrier = 1'b1;
    return in;
  endfunction

  function automatic instr_t branch_instr(bit mispredict);
    instr_t in;
    in            = mem_instr(KIND_BRANCH, 0, 0);
    in.mispredict = mispredict;
    in.addr_delay = $urandom % 6;
    return in;
  endfunction

  function automatic longint unsigned random_addr(int unsigned size, int pages);
    longint unsigned offset;
    longint unsigned page;
    offset = ($urandom % 256) & ~((64'd1 << size) - 1);
    page   = $urandom % pages;
    return WINDOW + (page << 12) + offset;
  endfunction

  task automatic build_random(int count, int pages);
    for (int i = 0; i < count; i++) begin
      int     pick;
      instr_t in;
      int unsigned size;
      pick = $urandom % 100;
      size = $urandom % 4;
      if (pick < 45) begin
        in            = mem_instr(KIND_LOAD, random_addr(size, pages), size);
        in.is_fp      = (size >= 2) && (($urandom % 10) == 0);
        in.addr_delay = $urandom % 5;
      end else if (pick < 88) begin
        in            = mem_instr(KIND_STORE, random_addr(size, pages), size);
        in.addr_delay = $urandom % 8;
        in.data_delay = $urandom % 12;
      end else begin
        in = branch_instr(($urandom % 4) == 0);
      end
      prog.push_back(in);
    end
  endtask

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  function automatic bit uop_younger(uop_c a, gct_tag_t gct, int slot);
    return gct_older(gct, a.gct) || ((a.gct == gct) && (a.slot > slot));
  endfunction

  function automatic uop_c find_uop(gct_tag_t gct, int slot, fu_e fu);
    foreach (groups[g]) begin
      if (groups[g].gct == gct) begin
        foreach (groups[g].uops[u]) begin
          if ((groups[g].uops[u].slot == slot) && (groups[g].uops[u].fu == fu)) begin
            return groups[g].uops[u];
          end
        end
      end
    end
    return null;
  endfunction

  // Each committed I/O access was sent exactly once, in program order
  function automatic void check_io_sent(int index, bit write);
    longint unsigned want;
    want = {prog[index].addr[PADDR_W-1:0], 15'h0, write};
    if ((io_sent.size() == 0) || (io_sent[0] != want)) begin
      fail($sformatf("I/O access of instruction %0d not sent once and in order", index));
    end else begin
      void'(io_sent.pop_front());
      io_checked++;
    end
  endfunction

  // Loads and STAs carry the HLV, HLVX and HSV marks, the STD does not
  function automatic logic [2:0] hyp_marks(uop_c u);
    logic [2:0] rm;
    rm = '0;
    if ((u.fu == FU_LD) || (u.fu == FU_STA)) begin
      rm[RM_HYP]  = prog[u.instr].hyp;
      rm[RM_HLVX] = prog[u.instr].hlvx;
    end
    return rm;
  endfunction

  function automatic bit writes_rd(uop_c u);
    return (u.fu == FU_LD) || ((u.fu == FU_STA) && is_atomic(u.instr));
  endfunction

  function automatic int group_size(gct_tag_t gct);
    foreach (groups[g]) begin
      if (groups[g].gct == gct) begin
        return groups[g].n_instr;
      end
    end
    return 0;
  endfunction

  function automatic int preg_key(bit is_fp, preg_t preg);
    return is_fp ? 1000 + int'(preg) : int'(preg);
  endfunction

  function automatic void drop_uop(uop_c u);
    if (writes_rd(u) && by_preg.exists(preg_key(prog[u.instr].is_fp, u.pdst))
        && (by_preg[preg_key(prog[u.instr].is_fp, u.pdst)] == u)) begin
      by_preg.delete(preg_key(prog[u.instr].is_fp, u.pdst));
    end
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("tb: %s (cycle %0d)", msg, cycle);
  endfunction

  // Store access fault that a store reports after its STA finished
  function automatic bit late_fault(finish_t f);
    return f.exc.valid && (f.exc.cause == EXC_STORE_ACCESS) && (find_uop(f.gct, f.slot, FU_LD) == null);
  endfunction

  // Error lines of the bus_error test: one line whose every fill fails,
  // and a page of lines whose A3 fills fail
  localparam longint unsigned ERR_LINE_ALL = WINDOW + 64'h5c0;
  localparam longint unsigned ERR_PAGE_A3  = WINDOW + 64'h8000;

  function automatic int err_line_kind(longint unsigned addr);
    return ((addr >> 12) == (ERR_PAGE_A3 >> 12)) ? 1 : 0;
  endfunction

  // ==========================================================================
  // RESET OF THE TESTBENCH STATE
  // ==========================================================================
  task automatic clear_inflight();
    foreach (groups[g]) begin
      foreach (groups[g].uops[u]) begin
        drop_uop(groups[g].uops[u]);
      end
    end
    groups.delete();
    by_preg.delete();
    dispatched_g  = null;
    order_pending = 1'b0;
    order_staged  = 1'b0;
    scalar_left   = 0;
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      rf_uop[p] = null;
    end
  endtask

  task automatic idle_inputs();
    gct_csr         <= '0;
    gct_csr.priv    <= PRIV_M;
    gct_csr.ls_priv <= PRIV_M;
    gct_flush     <= '0;
    gct_head      <= '0;
    fxu_redirect  <= '0;
    gct_complete  <= '0;
    idu_dispatch  <= '0;
    map_rename    <= '0;
    ls_issue      <= '0;
    ls_kill       <= '0;
    ls_base       <= '0;
    fx_std        <= '0;
    fp_std        <= '0;
  endtask

  // ==========================================================================
  // MAIN LOOP
  // ==========================================================================
  // Called at each clock edge: reads the outputs of the cycle that ends and
  // schedules the inputs of the next one.
  task automatic step();
    group_c renaming;
    uop_c   branch;
    uop_c   picked;
    int     dispatch_slots;
    issue_t [NUM_LS_PIPES-1:0] issue_next;
    logic   [NUM_LS_PIPES-1:0] kill_next;
    xlen_t  [NUM_LS_PIPES-1:0] base_next;

    redirect_now = 1'b0;
    flush_now    = 1'b0;
    branch       = null;
    renaming     = dispatched_g;
    dispatched_g = null;

    gct_flush    <= '0;
    fxu_redirect <= '0;
    gct_complete <= '0;
    idu_dispatch <= '0;
    map_rename   <= '0;
    fx_std       <= '0;
    fp_std       <= '0;
    issue_next   = '0;
    kill_next    = '0;

    // ------------------------------------------------------------------
    // Outputs of the cycle that ends
    // ------------------------------------------------------------------
    // An op that a flush or redirect kills in A0 still asks the MMU, with
    // the stale base the testbench leaves on its port, so those cycles are
    // not checked
    if (gct_flush.valid || fxu_redirect.valid) begin
      last_kill_cycle = cycle;
    end
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      if (mmu_req[p].valid && (cycle - last_kill_cycle > 1)) begin
        acc_ctx_t expected;
        expected = '{virt: gct_csr.ls_virt, priv: gct_csr.ls_priv, hlvx: 1'b0};
        if (ctx_at.exists(mmu_req[p].vaddr)) begin
          expected                   = ctx_at[mmu_req[p].vaddr];
          ctx_seen[mmu_req[p].vaddr] = 1'b1;
        end
        if (mmu_req[p].ctx != expected) begin
          fail($sformatf("pipe %0d sent %h with context V %0d priv %0d hlvx %0d, expected %0d %0d %0d",
                         p, mmu_req[p].vaddr, mmu_req[p].ctx.virt, mmu_req[p].ctx.priv,
                         mmu_req[p].ctx.hlvx, expected.virt, expected.priv, expected.hlvx));
        end
      end
      if (reject[p]) begin
        reject_count[a3_reason[p]]++;
        if (by_preg.exists(preg_key(a3_is_fp[p], a3_pdst[p]))) begin
          by_preg[preg_key(a3_is_fp[p], a3_pdst[p])].rejected = 1'b1;
        end
      end
      if (finish[p].valid) begin
        uop_c u;
        u = find_uop(finish[p].gct, finish[p].slot, FU_LD);
        if (u == null) begin
          u = find_uop(finish[p].gct, finish[p].slot, FU_STA);
        end
        if ((u == null) && late_fault(finish[p])) begin
          // The GCT drops a late fault of a group that completed
          late_dropped++;
        end else if (u == null) begin
          fail($sformatf("finish for unknown op gct %0d slot %0d", finish[p].gct, finish[p].slot));
        end else if (u.finished && (u.fu == FU_STA) && !u.exc.valid && late_fault(finish[p])) begin
          instr_t in;
          in = prog[u.instr];
          late_faults++;
          u.exc = finish[p].exc;
          if (!in.expect_exc && !in.late_fault_ok) begin
            fail($sformatf("late store access fault on instruction %0d", u.instr));
          end
          if (finish[p].tval != in.addr) begin
            fail($sformatf("late fault of instruction %0d with tval %h, expected %h", u.instr,
                           finish[p].tval, in.addr));
          end
          if (finish[p].htrap != in.expect_htrap) begin
            fail($sformatf("late fault of instruction %0d with GVA %0d, expected %0d", u.instr,
                           finish[p].htrap.gva, in.expect_htrap.gva));
          end else if (htrap_expected.exists(u.instr)) begin
            htrap_ok[u.instr] = 1'b1;
          end
          if (in.expect_exc) begin
            exc_instr[u.instr] = 1'b1;
          end
          if (in.late_fault_ok) begin
            late_bins[err_line_kind(in.addr)][0][u.instr] = 1'b1;
          end
        end else begin
          if (u.finished) begin
            fail("op finished twice");
          end
          u.finished = 1'b1;
          u.exc      = finish[p].exc;
          if (finish[p].exc.valid && (finish[p].exc.cause == EXC_FLUSH_SCALAR)) begin
            // An I/O access that shares its group asks for a scalar replay
            if ((prog[u.instr].addr >= IO_LIMIT) || (group_size(u.gct) < 2)) begin
              fail($sformatf("scalar replay asked by instruction %0d", u.instr));
            end
          end else if (finish[p].exc.valid && (finish[p].exc.cause == EXC_FLUSH_ORDER)) begin
            // A head op whose page record the SQ refused asks for a refetch
            if ((u.fu != FU_STA)
                || ((prog[u.instr].addr >= IO_LIMIT) && !is_atomic(u.instr))) begin
              fail($sformatf("refetch asked by instruction %0d", u.instr));
            end
            head_refetches++;
          end else if (finish[p].exc.valid) begin
            exc_seen++;
            if (prog[u.instr].expect_exc) begin
              if (finish[p].exc.cause != prog[u.instr].expect_cause) begin
                fail($sformatf("instruction %0d took cause %0d, expected %0d", u.instr,
                               finish[p].exc.cause, prog[u.instr].expect_cause));
              end
              exc_instr[u.instr] = 1'b1;
              if (finish[p].htrap != prog[u.instr].expect_htrap) begin
                fail($sformatf("instruction %0d trap values %0d %0d %h, expected %0d %0d %h",
                               u.instr, finish[p].htrap.gva, finish[p].htrap.pte_read,
                               finish[p].htrap.gpa_shift, prog[u.instr].expect_htrap.gva,
                               prog[u.instr].expect_htrap.pte_read,
                               prog[u.instr].expect_htrap.gpa_shift));
              end else if (htrap_expected.exists(u.instr)) begin
                htrap_ok[u.instr] = 1'b1;
              end
            end
          end else if (finish[p].htrap != '0) begin
            fail($sformatf("instruction %0d finished without a trap but with trap values", u.instr));
          end
          if ((u.fu == FU_STA) && is_atomic(u.instr) && !finish[p].exc.valid) begin
            if (!wb[p].valid || (wb[p].preg != u.pdst) || wb[p].is_fp) begin
              fail("SC or AMO finished without its write back");
            end else begin
              u.value     = wb[p].data;
              u.has_value = 1'b1;
            end
          end
          if ((u.fu == FU_LD) && !finish[p].exc.valid) begin
            if (!wb[p].valid || (wb[p].preg != u.pdst) || (wb[p].is_fp != prog[u.instr].is_fp)) begin
              fail("load finished without its write back");
            end else begin
              u.value     = wb[p].data;
              u.has_value = 1'b1;
            end
            // Issue in t, result on the bypass in t+5: load-to-use of 4
            if (!u.rejected) begin
              if (cycle - u.issue_cycle != 5) begin
                latency_errors++;
                fail($sformatf("load without reject took %0d cycles from issue",
                               cycle - u.issue_cycle));
              end else if (a3_forwarded[p]) begin
                load_fwd_fast++;
              end else begin
                load_hits_fast++;
              end
            end else begin
              load_slow++;
            end
          end
        end
      end
      // A load whose ordering flush names its own group writes back but
      // does not finish
      if (wb[p].valid && !finish[p].valid && !own_group_flush[p]) begin
        fail("write back without finish");
      end
      if (dcu_miss_req[p].valid && dcu_miss_req[p].own) begin
        own_early++;
      end
    end

    // The GCT records an ordering flush one cycle later than it marks a
    // finished slot, since the flush passes its report register first
    if (order_staged) begin
      if (!order_pending || gct_older(order_stage.gct, order_record.gct)) begin
        order_record = order_stage;
      end
      order_pending = 1'b1;
    end
    order_staged = order.valid;
    order_stage  = order;
    if (order.valid) begin
      order_flushes++;
      foreach (groups[g]) begin
        if ((groups[g].gct == order.gct) && (groups[g].first_instr < disjoint_end)) begin
          fail($sformatf("ordering flush of the pair at instruction %0d, %s",
                         groups[g].first_instr, "whose load shares no byte with its store"));
        end
      end
    end

    if (drain.valid && drain_ready) begin
      model.check_drain({16'h0, drain.paddr}, drain.mask, drain.data);
    end

    // The SQ head's ownership request ends with the next fill of its line,
    // and the store is discarded when that fill failed. A request taken
    // beside the fill is younger than it.
    if (dcu_event.valid && (dcu_event.kind == LINE_FILL) && head_asked
        && (dcu_event.line == head_asked_line)) begin
      head_asked = 1'b0;
      if (dcu_event.err) begin
        model.discard_head(head_asked_line, LINE_OFF_W);
      end
    end
    if (own.valid && own_ready) begin
      head_asked      = 1'b1;
      head_asked_line = own.paddr[PADDR_W-1:LINE_OFF_W];
    end

    // ------------------------------------------------------------------
    // Identifiers of the group dispatched in the cycle that ends
    // ------------------------------------------------------------------
    if (renaming != null) begin
      lsq_id_t lq;
      lsq_id_t sq;
      lq = lq_tail;
      sq = sq_tail;
      foreach (renaming.uops[u]) begin
        renaming.uops[u].lq_id = lq;
        renaming.uops[u].sq_id = sq;
        if (renaming.uops[u].fu == FU_LD) begin
          lq = lsq_id_t'({lq.wrap, lq.idx} + 5'd1);
        end else if (renaming.uops[u].fu == FU_STD) begin
          sq = lsq_id_t'({sq.wrap, sq.idx} + 5'd1);
        end
      end
    end

    // ------------------------------------------------------------------
    // Head of the completion table
    // ------------------------------------------------------------------
    // An interrupt restarts the head group unless it has sent an access
    // that cannot be repeated, as the GCT decides it
    if (irq_rate != 0 && (groups.size() > 0) && groups[0].renamed && !side_effect
        && !prog[groups[0].first_instr].barrier && (($urandom % irq_rate) == 0)) begin
      flush_now = 1'b1;
      gct_flush <= '{valid: 1'b1, kind: FLUSH_TRAP, pc: '0, scalar: 1'b0};
      next_instr  = groups[0].first_instr;
      scalar_left = 0;
      model.clear_reservation();
      clear_inflight();
      interrupts++;
    end else if ((groups.size() > 0) && order_pending && (groups[0].gct == order_record.gct)) begin
      flush_now = 1'b1;
      gct_flush <= '{valid: 1'b1, kind: FLUSH_ORDER, pc: '0, scalar: order_record.scalar};
      next_instr = groups[0].first_instr;
      clear_inflight();
      if (order_record.scalar) begin
        scalar_flushes++;
        scalar_left = 3;
      end
    end else if ((groups.size() > 0) && groups[0].renamed) begin
      bit all_done;
      bit any_exc;
      bit refetch;
      all_done = 1'b1;
      any_exc  = 1'b0;
      refetch  = 1'b0;
      foreach (groups[0].uops[u]) begin
        all_done &= groups[0].uops[u].finished;
        any_exc  |= groups[0].uops[u].finished && groups[0].uops[u].exc.valid;
        refetch  |= groups[0].uops[u].finished && groups[0].uops[u].exc.valid
                    && (groups[0].uops[u].exc.cause == EXC_FLUSH_ORDER);
      end
      if (refetch) begin
        flush_now = 1'b1;
        gct_flush <= '{valid: 1'b1, kind: FLUSH_ORDER, pc: '0, scalar: 1'b0};
        next_instr = groups[0].first_instr;
        clear_inflight();
      end else if (any_exc) begin
        // A trap when the instruction is alone, else a scalar replay
        flush_now = 1'b1;
        foreach (groups[0].uops[u]) begin
          if (groups[0].uops[u].exc.valid && !prog[groups[0].uops[u].instr].expect_exc
              && (groups[0].uops[u].exc.cause != EXC_FLUSH_SCALAR)
              && !(prog[groups[0].uops[u].instr].late_fault_ok
                   && (groups[0].uops[u].exc.cause == EXC_STORE_ACCESS))) begin
            fail($sformatf("unexpected exception %0d on instruction %0d",
                           groups[0].uops[u].exc.cause, groups[0].uops[u].instr));
          end
        end
        if (groups[0].n_instr == 1) begin
          gct_flush  <= '{valid: 1'b1, kind: FLUSH_TRAP, pc: '0, scalar: 1'b0};
          model.clear_reservation();
          next_instr = groups[0].first_instr + 1;
          committed++;
          last_commit_cycle = cycle;
          clear_inflight();
        end else begin
          gct_flush   <= '{valid: 1'b1, kind: FLUSH_SCALAR, pc: '0, scalar: 1'b1};
          next_instr  = groups[0].first_instr;
          clear_inflight();
          scalar_left = 3;
        end
      end else if (all_done) begin
        group_c    g;
        complete_t c;
        g       = groups.pop_front();
        c       = '0;
        c.valid = 1'b1;
        c.gct   = g.gct;
        foreach (g.uops[u]) begin
          uop_c   op;
          instr_t in;
          op = g.uops[u];
          in = prog[op.instr];
          if (in.expect_exc && ((op.fu == FU_LD) || (op.fu == FU_STA))) begin
            fail($sformatf("missing exception on instruction %0d", op.instr));
          end
          if (op.fu == FU_LD) begin
            c.n_loads++;
            if (!op.has_value) begin
              fail($sformatf("load of instruction %0d completes without a value", op.instr));
            end
            void'(model.check_load(in.addr, in.size, in.sign, in.is_fp, op.value));
            if (in.addr < IO_LIMIT) begin
              check_io_sent(op.instr, 1'b0);
            end
            if (in.op == MEM_LR) begin
              model.reserve(in.addr);
            end
            drop_uop(op);
          end
          if (op.fu == FU_STA) begin
            c.n_stores++;
            if ((in.op == MEM_STORE) && (in.addr < IO_LIMIT)) begin
              model.commit_uncached(in.addr, in.size, in.data);
              check_io_sent(op.instr, 1'b1);
            end else if (in.op == MEM_STORE) begin
              model.commit_store(in.addr, in.size, in.data);
              if (in.late_fault_ok) begin
                late_bins[err_line_kind(in.addr)][1][op.instr] = 1'b1;
              end
            end else begin
              if (!op.has_value) begin
                fail($sformatf("SC or AMO of instruction %0d completes without a value", op.instr));
              end
              void'(model.commit_atomic(in.op, in.addr, in.size, in.data, op.value));
              drop_uop(op);
            end
          end
        end
        gct_complete      <= c;
        committed         += g.n_instr;
        last_commit_cycle = cycle;
      end
    end

    // ------------------------------------------------------------------
    // Branches resolve in any cycle once ready
    // ------------------------------------------------------------------
    if (!flush_now) begin
      foreach (groups[g]) begin
        foreach (groups[g].uops[u]) begin
          uop_c op;
          op = groups[g].uops[u];
          if ((op.fu == FU_BR) && groups[g].renamed && !op.finished && (cycle >= op.ready_cycle)
              && (branch == null) && (($urandom % 3) == 0)) begin
            op.finished = 1'b1;
            if (prog[op.instr].mispredict && !done_mispredict.exists(op.instr)) begin
              done_mispredict[op.instr] = 1'b1;
              branch = op;
            end
          end
        end
      end
    end

    if (branch != null) begin
      redirect_t r;
      r       = '0;
      r.valid = 1'b1;
      r.gct   = branch.gct;
      r.slot  = SLOT_W'(branch.slot);
      r.lq_id = branch.lq_id;
      r.sq_id = branch.sq_id;
      fxu_redirect <= r;
      redirect_now = 1'b1;
      redirects++;
      kill_younger(branch.gct, branch.slot);
    end

    // ------------------------------------------------------------------
    // Rename output, cleared in a flush or redirect cycle
    // ------------------------------------------------------------------
    if ((renaming != null) && !flush_now && !redirect_now) begin
      ren_group_t r;
      r          = '0;
      r.valid    = 1'b1;
      r.gct      = renaming.gct;
      r.start_pc = 64'h1000 + 64'(renaming.first_instr * 2);
      foreach (renaming.uops[u]) begin
        uop_c op;
        int   s;
        op = renaming.uops[u];
        s  = op.slot;
        r.uop[s].uop.valid     = 1'b1;
        r.uop[s].uop.fu        = op.fu;
        r.uop[s].uop.first     = (op.fu != FU_STD);
        r.uop[s].uop.op        = op_t'(prog[op.instr].op);
        r.uop[s].uop.size      = mem_size_e'(prog[op.instr].size);
        r.uop[s].uop.sign      = prog[op.instr].sign;
        r.uop[s].uop.rm        = hyp_marks(op);
        r.uop[s].uop.dst_valid = writes_rd(op);
        r.uop[s].uop.dst.is_fp = prog[op.instr].is_fp && (op.fu == FU_LD);
        r.uop[s].uop.pc_offset = 4'((op.instr - renaming.first_instr) * 2);
        r.uop[s].gct           = op.gct;
        r.uop[s].slot          = SLOT_W'(s);
        r.uop[s].pdst          = op.pdst;
        r.uop[s].lq_id         = op.lq_id;
        r.uop[s].sq_id         = op.sq_id;
      end
      map_rename       <= r;
      renaming.renamed = 1'b1;
    end

    // ------------------------------------------------------------------
    // Store data, in any cycle
    // ------------------------------------------------------------------
    // Whole nets are scheduled once, so no element write can be lost
    if (!flush_now) begin
      int   sent;
      std_t std_next[NUM_FX_PIPES + 1];
      sent = 0;
      for (int d = 0; d <= NUM_FX_PIPES; d++) begin
        std_next[d] = '0;
      end
      foreach (groups[g]) begin
        foreach (groups[g].uops[u]) begin
          uop_c op;
          op = groups[g].uops[u];
          if ((op.fu == FU_STD) && groups[g].renamed && !op.finished
              && (cycle >= op.ready_cycle) && (sent < 3)
              && (!random_issue || (($urandom % 2) == 0))) begin
            std_t s;
            s.valid = 1'b1;
            s.sq_id = op.sq_id;
            s.data  = prog[op.instr].data;
            std_next[sent] = s;
            sent++;
            op.finished = 1'b1;
          end
        end
      end
      fx_std <= {std_next[1], std_next[0]};
      fp_std <= std_next[2];
    end

    // ------------------------------------------------------------------
    // Base register for the ops in RF, then select for the next RF
    // ------------------------------------------------------------------
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      base_next[p] = ls_base[p];
      if (rf_uop[p] != null) begin
        base_next[p] = prog[rf_uop[p].instr].addr - 64'(longint'(prog[rf_uop[p].instr].imm));
      end
    end
    ls_base <= base_next;

    picked = null;
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      uop_c   pick;
      issue_t is;
      pick = null;
      is   = '0;
      if (!recycle[p].valid && !flush_now && !redirect_now) begin
        uop_c candidates[$];
        foreach (groups[g]) begin
          foreach (groups[g].uops[u]) begin
            uop_c op;
            op = groups[g].uops[u];
            if (((op.fu == FU_LD) || (op.fu == FU_STA)) && groups[g].renamed && !op.issued
                && (cycle >= op.ready_cycle) && (op != picked) && (!is_atomic(op.instr) || (g == 0))
                && ((prog[op.instr].pipe < 0) || (prog[op.instr].pipe == p))) begin
              candidates.push_back(op);
            end
          end
        end
        if (candidates.size() > 0) begin
          pick = random_issue ? candidates[$urandom % candidates.size()] : candidates[0];
        end
      end
      if (pick != null) begin
        picked               = pick;
        pick.issued          = 1'b1;
        pick.issue_cycle     = cycle;
        is.valid             = 1'b1;
        is.rop.uop.valid     = 1'b1;
        is.rop.uop.fu        = pick.fu;
        is.rop.uop.op        = op_t'(prog[pick.instr].op);
        is.rop.uop.size      = mem_size_e'(prog[pick.instr].size);
        is.rop.uop.sign      = prog[pick.instr].sign;
        is.rop.uop.rm        = hyp_marks(pick);
        is.rop.uop.dst_valid = writes_rd(pick);
        is.rop.uop.dst.is_fp = prog[pick.instr].is_fp && (pick.fu == FU_LD);
        is.rop.uop.imm       = 32'(prog[pick.instr].imm);
        is.rop.gct           = pick.gct;
        is.rop.slot          = SLOT_W'(pick.slot);
        is.rop.pdst          = pick.pdst;
        is.rop.lq_id         = pick.lq_id;
        is.rop.sq_id         = pick.sq_id;
        // An occasional kill in RF sends the op back to the queue
        if (random_issue && (($urandom % 50) == 0)) begin
          kill_next[p] = 1'b1;
          pick.issued  = 1'b0;
          pick         = null;
        end
      end
      issue_next[p] = is;
      rf_uop[p]     = pick;
    end
    ls_issue <= issue_next;
    ls_kill  <= kill_next;

    // ------------------------------------------------------------------
    // Dispatch of one group in the next cycle
    // ------------------------------------------------------------------
    dispatch_slots = 0;
    if (!flush_now && !redirect_now && (next_instr < prog.size()) && (groups.size() < GCT_DEPTH)
        && !barrier_in_flight() && (!dispatch_gaps || (($urandom % 8) != 0))) begin
      group_c      g;
      disp_group_t d;
      int          loads;
      int          stores;
      int          free_loads;
      int          free_stores;
      g             = new();
      g.gct         = gct_tail;
      g.first_instr = next_instr;
      g.n_instr     = 0;
      g.renamed     = 1'b0;
      d             = '0;
      loads         = 0;
      stores        = 0;
      // The free counts do not yet include the group dispatched now
      free_loads    = int'(lq_free) - dispatched_loads_now;
      free_stores   = int'(sq_free) - dispatched_stores_now;
      while (next_instr < prog.size()) begin
        instr_t in;
        int     need;
        in   = prog[next_instr];
        need = (in.kind == KIND_STORE) ? 2 : 1;
        if (dispatch_slots + need > SLOTS) break;
        if ((in.kind == KIND_LOAD) && (loads + 1 > free_loads)) break;
        if ((in.kind == KIND_STORE) && (stores + 1 > free_stores)) break;
        if ((scalar_left > 0) && (g.n_instr > 0)) break;
        if (is_atomic(next_instr) && (g.n_instr > 0)) break;
        add_uops(g, d, next_instr, dispatch_slots, loads, stores);
        next_instr++;
        g.n_instr++;
        if (scalar_left > 0) begin
          scalar_left--;
        end
        if ((in.kind == KIND_BRANCH) || is_atomic(next_instr - 1)) break;
      end
      dispatched_loads_now  = loads;
      dispatched_stores_now = stores;
      if (g.n_instr > 0) begin
        d.valid = 1'b1;
        idu_dispatch <= d;
        groups.push_back(g);
        dispatched_g = g;
        gct_tail     = gct_next(gct_tail);
      end
    end else begin
      dispatched_loads_now  = 0;
      dispatched_stores_now = 0;
    end

    // Head tag as the GCT registers it
    gct_head <= (groups.size() > 0) ? groups[0].gct : gct_tail;
  endtask

  function automatic bit barrier_in_flight();
    foreach (groups[g]) begin
      foreach (groups[g].uops[u]) begin
        if (prog[groups[g].uops[u].instr].barrier) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  task automatic add_uops(group_c g, ref disp_group_t d, input int index, ref int slot,
                          ref int loads, ref int stores);
    instr_t in;
    in = prog[index];
    if (in.kind == KIND_LOAD) begin
      add_one(g, d, index, slot, FU_LD, in.addr_delay);
      loads++;
    end else if (in.kind == KIND_STORE) begin
      add_one(g, d, index, slot, FU_STA, in.addr_delay);
      add_one(g, d, index, slot, FU_STD, in.data_delay);
      stores++;
    end else begin
      add_one(g, d, index, slot, FU_BR, in.addr_delay);
    end
  endtask

  task automatic add_one(group_c g, ref disp_group_t d, input int index, ref int slot,
                         input fu_e fu, input int delay);
    uop_c u;
    u             = new();
    u.instr       = index;
    u.fu          = fu;
    u.slot        = slot;
    u.gct         = g.gct;
    u.ready_cycle = cycle + 3 + delay;
    u.issued      = 1'b0;
    u.finished    = 1'b0;
    u.exc         = '0;
    u.has_value   = 1'b0;
    u.rejected    = 1'b0;
    if ((fu == FU_LD) || ((fu == FU_STA) && is_atomic(index))) begin
      do begin
        u.pdst = preg_t'(1 + (preg_next % (prog[index].is_fp ? 63 : 95)));
        preg_next++;
      end while (by_preg.exists(preg_key(prog[index].is_fp, u.pdst)));
      by_preg[preg_key(prog[index].is_fp, u.pdst)] = u;
    end
    d.uop[slot].valid = 1'b1;
    d.uop[slot].fu    = fu;
    g.uops.push_back(u);
    slot++;
  endtask

  // Removes the younger slots of the branch's group and every younger group
  task automatic kill_younger(gct_tag_t gct, int slot);
    group_c keep[$];
    foreach (groups[g]) begin
      if (groups[g].gct == gct) begin
        uop_c kept[$];
        int   last;
        last = groups[g].first_instr;
        foreach (groups[g].uops[u]) begin
          if (groups[g].uops[u].slot <= slot) begin
            kept.push_back(groups[g].uops[u]);
            last = groups[g].uops[u].instr;
          end else begin
            drop_uop(groups[g].uops[u]);
          end
        end
        groups[g].uops    = kept;
        groups[g].n_instr = last - groups[g].first_instr + 1;
        next_instr        = last + 1;
        keep.push_back(groups[g]);
      end else if (gct_older(groups[g].gct, gct)) begin
        keep.push_back(groups[g]);
      end else begin
        foreach (groups[g].uops[u]) begin
          drop_uop(groups[g].uops[u]);
        end
      end
    end
    groups       = keep;
    gct_tail     = gct_next(gct);
    dispatched_g = null;
    scalar_left  = 0;
    if (order_pending && gct_older(gct, order_record.gct)) begin
      order_pending = 1'b0;
    end
    if (order_staged && gct_older(gct, order_stage.gct)) begin
      order_staged = 1'b0;
    end
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      if ((rf_uop[p] != null) && uop_younger(rf_uop[p], gct, slot)) begin
        rf_uop[p] = null;
      end
    end
  endtask

  // ==========================================================================
  // DIRECTED PROGRAMS
  // ==========================================================================
  // A store and a younger load of its group on other bytes of one
  // doubleword, the load from two cycles ahead of the STA to beside it. A
  // barrier branch keeps each pair in a group of its own. No pair may take
  // an ordering flush.
  localparam int unsigned DISJOINT_PAIRS = 6;

  task automatic build_disjoint();
    int unsigned store_offset [DISJOINT_PAIRS] = '{0, 4, 2, 0, 0, 6};
    int unsigned store_size   [DISJOINT_PAIRS] = '{2, 2, 1, 0, 2, 1};
    int unsigned load_offset  [DISJOINT_PAIRS] = '{4, 0, 7, 6, 4, 0};
    int unsigned load_size    [DISJOINT_PAIRS] = '{2, 2, 0, 1, 1, 2};
    int unsigned load_lead    [DISJOINT_PAIRS] = '{0, 1, 2, 0, 2, 1};
    for (int k = 0; k < DISJOINT_PAIRS; k++) begin
      instr_t in;
      longint unsigned base;
      base = WINDOW + 64'h800 + 64'(k * 64);
      prog.push_back(barrier_branch());
      in = mem_instr(KIND_STORE, base + 64'(store_offset[k]), store_size[k]);
      in.pipe       = k % 2;
      in.addr_delay = 4;
      prog.push_back(in);
      in = mem_instr(KIND_LOAD, base + 64'(load_offset[k]), load_size[k]);
      in.pipe       = 1 - (k % 2);
      in.addr_delay = 4 - load_lead[k];
      prog.push_back(in);
    end
    prog.push_back(barrier_branch());
    disjoint_end = prog.size();
  endtask

  // LR, a trap, then an AMO and an SC to the LR's line. The AMO is the
  // first atomic request after the trap, so the reservation clear must come
  // before its lock. An SC would not show a missing clear, because the head
  // unit fails it from its own LR record.
  task automatic build_trap_clear();
    instr_t in;
    longint unsigned a;
    a = WINDOW + 64'h700;
    prog.push_back(atomic_instr(MEM_LR, a, 3, 0));
    in = mem_instr(KIND_LOAD, a + 2, 2);
    in.expect_exc = 1'b1; in.expect_cause = EXC_LOAD_MISALIGNED; prog.push_back(in);
    prog.push_back(atomic_instr(MEM_AMOADD, a, 3, 64'h3));
    prog.push_back(atomic_instr(MEM_SC, a, 3, 64'h5555));
    prog.push_back(barrier_branch());
  endtask

  // HLV, HLVX and HSV beside ordinary accesses, first in HS with SPVP set,
  // then in M with MPRV and MPV at MPP U and SPVP clear. Each access has an
  // address of its own, so the MMU port check knows its context. The faults
  // check the trap values on the finish bus, the I/O ones those of the
  // accesses made at the head.
  function automatic void expect_ctx(instr_t in, csr_state_t mode);
    acc_ctx_t ctx;
    if (in.hyp) begin
      ctx = '{virt: 1'b1, priv: mode.spvp ? PRIV_S : PRIV_U, hlvx: in.hlvx};
    end else begin
      ctx = '{virt: mode.ls_virt, priv: mode.ls_priv, hlvx: 1'b0};
    end
    ctx_at[in.addr] = ctx;
  endfunction

  function automatic void push_hyp(instr_t in, csr_state_t mode, exc_cause_e cause = EXC_LOAD_ACCESS,
                                   bit faults = 1'b0);
    in.expect_exc   = faults;
    in.expect_cause = cause;
    if (faults) begin
      in.expect_htrap.gva = in.hyp || mode.ls_virt;
      if (cause inside {EXC_LOAD_GUEST_PAGE, EXC_STORE_GUEST_PAGE}) begin
        in.expect_htrap.pte_read  = in.addr[3];
        in.expect_htrap.gpa_shift = guest_gpa(in.addr) >> 2;
      end
      htrap_expected[prog.size()] = 1'b1;
    end
    // A misaligned access asks the MMU nothing
    if ((in.addr & ((64'd1 << in.size) - 1)) == 0) begin
      expect_ctx(in, mode);
    end
    prog.push_back(in);
  endfunction

  task automatic build_hypervisor();
    csr_state_t      hs;
    csr_state_t      mprv;
    csr_state_t      machine;
    longint unsigned h;
    longint unsigned g;
    longint unsigned far;
    h   = HYP_WINDOW;
    g   = GUEST_FAULT_PAGE;
    far = 64'h0001_0000_8000_0000;

    hs         = '0;
    hs.priv    = PRIV_S;
    hs.ls_priv = PRIV_S;
    hs.spvp    = 1'b1;
    mprv         = '0;
    mprv.priv    = PRIV_M;
    mprv.ls_priv = PRIV_U;
    mprv.ls_virt = 1'b1;
    machine         = '0;
    machine.priv    = PRIV_M;
    machine.ls_priv = PRIV_M;

    prog.push_back(barrier_branch());
    mode_at[prog.size()] = hs;
    push_hyp(hyp_instr(KIND_LOAD, h, 3, 1'b0), hs);
    push_hyp(hyp_instr(KIND_LOAD, h + 8'h10, 2, 1'b1), hs);
    push_hyp(hyp_instr(KIND_STORE, h + 8'h20, 2, 1'b0), hs);
    push_hyp(mem_instr(KIND_LOAD, h + 8'h30, 3), hs);
    push_hyp(mem_instr(KIND_STORE, h + 8'h40, 3), hs);
    push_hyp(hyp_instr(KIND_LOAD, h + 8'h20, 2, 1'b0), hs);
    push_hyp(hyp_instr(KIND_LOAD, g + 8'h48, 2, 1'b0), hs, EXC_LOAD_GUEST_PAGE, 1'b1);
    push_hyp(hyp_instr(KIND_STORE, g + 8'h80, 3, 1'b0), hs, EXC_STORE_GUEST_PAGE, 1'b1);
    push_hyp(mem_instr(KIND_LOAD, g + 8'h88, 3), hs);
    push_hyp(hyp_instr(KIND_LOAD, h + 8'h51, 1, 1'b0), hs, EXC_LOAD_MISALIGNED, 1'b1);
    push_hyp(hyp_instr(KIND_STORE, far + 8'h40, 2, 1'b0), hs, EXC_STORE_ACCESS, 1'b1);
    push_hyp(mem_instr(KIND_LOAD, far + 8'h80, 3), hs, EXC_LOAD_ACCESS, 1'b1);
    push_hyp(hyp_instr(KIND_LOAD, IO_WINDOW + 8'h40, 2, 1'b0), hs);
    push_hyp(hyp_instr(KIND_STORE, IO_ERROR_BASE + 8'h40, 2, 1'b0), hs, EXC_STORE_ACCESS, 1'b1);
    prog.push_back(barrier_branch());
    mode_at[prog.size()] = mprv;
    push_hyp(mem_instr(KIND_LOAD, g + 8'h90, 3), mprv, EXC_LOAD_GUEST_PAGE, 1'b1);
    push_hyp(mem_instr(KIND_STORE, g + 8'h98, 3), mprv, EXC_STORE_GUEST_PAGE, 1'b1);
    push_hyp(hyp_instr(KIND_LOAD, h + 8'h60, 1, 1'b1), mprv);
    push_hyp(mem_instr(KIND_STORE, h + 8'h70, 3), mprv);
    push_hyp(hyp_instr(KIND_LOAD, h + 8'h78, 3, 1'b0), mprv);
    push_hyp(mem_instr(KIND_STORE, h + 8'h83, 2), mprv, EXC_STORE_MISALIGNED, 1'b1);
    push_hyp(mem_instr(KIND_LOAD, IO_ERROR_BASE + 8'h80, 3), mprv, EXC_LOAD_ACCESS, 1'b1);
    prog.push_back(barrier_branch());
    mode_at[prog.size()] = machine;
  endtask

  task automatic build_directed(string name);
    instr_t in;
    case (name)
      "disjoint": build_disjoint();
      "hypervisor": build_hypervisor();
      // I/O loads and stores of every size among cacheable ones, with
      // interrupts at random wherever the GCT may take them
      "io": begin
        for (int k = 0; k < 400; k++) begin
          int unsigned pick;
          int unsigned size;
          pick = $urandom % 100;
          size = $urandom % 4;
          if (pick < 20) begin
            in = mem_instr(KIND_LOAD, IO_WINDOW + ((64'($urandom % 64)) & ~((64'd1 << size) - 1)),
                           size);
          end else if (pick < 40) begin
            in = mem_instr(KIND_STORE, IO_WINDOW + ((64'($urandom % 64)) & ~((64'd1 << size) - 1)),
                           size);
            in.data_delay = $urandom % 6;
          end else if (pick < 65) begin
            in = mem_instr(KIND_LOAD, random_addr(size, 1), size);
          end else if (pick < 90) begin
            in = mem_instr(KIND_STORE, random_addr(size, 1), size);
          end else begin
            in = branch_instr(1'b0);
          end
          prog.push_back(in);
        end
      end
      // LR, SC and AMOs of both sizes behind a plain store to the same
      // doubleword, an SC without a reservation, an SC after a trap, an SC
      // to another line and one to another word of the LR's line, then
      // loads of every word written
      "atomics": begin
        longint unsigned a;
        longint unsigned b;
        a  = WINDOW + 64'h600;
        b  = WINDOW + 64'h640;
        // Signs chosen so that signed and unsigned compares disagree
        in = mem_instr(KIND_STORE, b, 2);
        in.data = 64'h10; prog.push_back(in);
        in = mem_instr(KIND_STORE, b + 4, 2);
        in.data = 64'h7000_0000; prog.push_back(in);
        in = mem_instr(KIND_STORE, b + 8, 3);
        in.data = 64'h1; prog.push_back(in);
        in = mem_instr(KIND_STORE, b + 16, 3);
        in.data = 64'h100; prog.push_back(in);
        in = mem_instr(KIND_STORE, a, 3);
        in.data = 64'h0000_0001_7fff_fff0; prog.push_back(in);
        prog.push_back(atomic_instr(MEM_AMOADD, a, 3, 64'h5));
        prog.push_back(atomic_instr(MEM_AMOADD, a, 2, 64'h20));
        prog.push_back(atomic_instr(MEM_AMOSWAP, a + 4, 2, 64'h8000_0001));
        prog.push_back(atomic_instr(MEM_LR, a, 3, 0));
        prog.push_back(atomic_instr(MEM_SC, a, 3, 64'h1234_5678_9abc_def0));
        prog.push_back(atomic_instr(MEM_SC, a, 3, 64'h1111));
        prog.push_back(atomic_instr(MEM_LR, b + 4, 2, 0));
        in = mem_instr(KIND_LOAD, b + 1, 2);
        in.expect_exc = 1'b1; in.expect_cause = EXC_LOAD_MISALIGNED; prog.push_back(in);
        prog.push_back(atomic_instr(MEM_SC, b + 4, 2, 64'h2222));
        prog.push_back(atomic_instr(MEM_AMOMIN, b, 2, 64'hffff_fff0));
        prog.push_back(atomic_instr(MEM_AMOMAX, b, 2, 64'h7));
        prog.push_back(atomic_instr(MEM_AMOMINU, b + 4, 2, 64'hffff_fff0));
        prog.push_back(atomic_instr(MEM_AMOMAXU, b + 8, 3, 64'h8000_0000_0000_0000));
        prog.push_back(atomic_instr(MEM_AMOMIN, b + 16, 3, 64'h8000_0000_0000_0001));
        prog.push_back(atomic_instr(MEM_AMOMAX, b + 16, 3, 64'h5));
        prog.push_back(atomic_instr(MEM_AMOXOR, b + 24, 3, 64'hff00_ff00_ff00_ff00));
        prog.push_back(atomic_instr(MEM_AMOAND, b + 24, 3, 64'h0ff0_0ff0_0ff0_0ff0));
        prog.push_back(atomic_instr(MEM_AMOOR, b + 32, 2, 64'h8000_0000));
        prog.push_back(atomic_instr(MEM_LR, a, 3, 0));
        prog.push_back(atomic_instr(MEM_SC, b, 3, 64'h3333));
        prog.push_back(atomic_instr(MEM_LR, b + 4, 2, 0));
        prog.push_back(atomic_instr(MEM_SC, b + 8, 2, 64'h4444));
        for (int k = 0; k < 10; k++) begin
          in = mem_instr(KIND_LOAD, ((k < 2) ? a : b) + 64'(4 * ((k < 2) ? k : k - 2)), 2);
          prog.push_back(in);
        end
      end
      // Load over three older stores, the middle one's data late
      "fwd3": begin
        in = mem_instr(KIND_STORE, WINDOW + 8'h40, 1);
        in.data = 64'h1111; prog.push_back(in);
        in = mem_instr(KIND_STORE, WINDOW + 8'h42, 0);
        in.data = 64'h22; in.data_delay = 40; prog.push_back(in);
        in = mem_instr(KIND_STORE, WINDOW + 8'h44, 2);
        in.data = 64'h4444_3333; prog.push_back(in);
        in = mem_instr(KIND_LOAD, WINDOW + 8'h40, 3);
        in.addr_delay = 8; prog.push_back(in);
      end
      // Set mispredict, then a miss to the same index
      "setpred_miss": begin
        in = mem_instr(KIND_LOAD, WINDOW + 8'h80, 3);
        prog.push_back(in);
        in = mem_instr(KIND_LOAD, WINDOW + 64'h5000 + 8'h80, 3);
        in.addr_delay = 1; prog.push_back(in);
      end
      // STA and a younger load to the same bytes issue together
      "review1": begin
        in = mem_instr(KIND_STORE, WINDOW + 8'h10, 3);
        in.pipe = 0; in.addr_delay = 4; prog.push_back(in);
        in = mem_instr(KIND_LOAD, WINDOW + 8'h10, 3);
        in.pipe = 1; in.addr_delay = 4; prog.push_back(in);
        for (int i = 0; i < 4; i++) begin
          in = mem_instr(KIND_LOAD, WINDOW + 8'h10, 2);
          in.addr_delay = 20; prog.push_back(in);
        end
      end
      // An STA and a younger load of its group to the same bytes on the
      // other pipe, the STA from a few cycles ahead to a few cycles behind.
      // A barrier branch before each pair closes the group, so the pair
      // shares one, and keeps the pairs apart. The load is first issued,
      // then recycled after an older store to the same bytes rejected it for
      // its late data: alone it is recycled on pipe 0, and beside an older
      // load that the same store rejected, on pipe 1.
      "sta_load_race": begin
        int block;
        block = 0;
        for (int sta_pipe = 0; sta_pipe < NUM_LS_PIPES; sta_pipe++) begin
          for (int skew = -2; skew <= 2; skew++) begin
            longint unsigned addr;
            addr = WINDOW + 64'h400 + 64'(block * 64);
            race_line.push_back(addr >> LINE_OFF_W);
            prog.push_back(barrier_branch());
            in = mem_instr(KIND_STORE, addr, 3);
            in.pipe       = sta_pipe;
            in.addr_delay = 4 + skew;
            prog.push_back(in);
            in = mem_instr(KIND_LOAD, addr, 3);
            in.pipe       = NUM_LS_PIPES - 1 - sta_pipe;
            in.addr_delay = 4;
            prog.push_back(in);
            block++;
          end
        end
        for (int sta_pipe = 0; sta_pipe < NUM_LS_PIPES; sta_pipe++) begin
          for (int skew = -4; skew <= 8; skew++) begin
            longint unsigned addr;
            addr = WINDOW + 64'h400 + 64'(block * 64);
            race_line.push_back(addr >> LINE_OFF_W);
            prog.push_back(barrier_branch());
            in = mem_instr(KIND_STORE, addr, 3);
            in.pipe       = 0;
            in.data_delay = RACE_DATA_DELAY;
            prog.push_back(in);
            if (sta_pipe == 0) begin
              in = mem_instr(KIND_LOAD, addr, 3);
              in.pipe       = 0;
              in.addr_delay = 2;
              prog.push_back(in);
            end
            in = mem_instr(KIND_STORE, addr, 3);
            in.pipe       = sta_pipe;
            in.addr_delay = RACE_DATA_DELAY + skew;
            prog.push_back(in);
            in = mem_instr(KIND_LOAD, addr, 3);
            in.pipe       = 1;
            in.addr_delay = 2;
            prog.push_back(in);
            block++;
          end
        end
      end
      // An STA and a younger load of its group to the same bytes of an
      // absent line, the load one cycle ahead of the STA or beside it, on
      // both pipe orders. The load misses and returns no data, so its STA
      // must not flush it.
      "reject_race": begin
        int block;
        block = 0;
        for (int sta_pipe = 0; sta_pipe < NUM_LS_PIPES; sta_pipe++) begin
          for (int lead = 0; lead <= 1; lead++) begin
            longint unsigned addr;
            addr = WINDOW + 64'h400 + 64'(block * 64);
            prog.push_back(barrier_branch());
            in = mem_instr(KIND_STORE, addr, 3);
            in.pipe       = sta_pipe;
            in.addr_delay = 4 + lead;
            prog.push_back(in);
            in = mem_instr(KIND_LOAD, addr, 3);
            in.pipe       = NUM_LS_PIPES - 1 - sta_pipe;
            in.addr_delay = 4;
            prog.push_back(in);
            block++;
          end
        end
      end
      // Snoop between the STA's tag read and its queue write
      "review4": begin
        in = mem_instr(KIND_STORE, WINDOW + 8'hc0, 3);
        prog.push_back(in);
        in = mem_instr(KIND_LOAD, WINDOW + 8'hc0, 3);
        in.addr_delay = 4; prog.push_back(in);
      end
      // A load served wholly from the SQ takes no cache reject
      "review10": begin
        in = mem_instr(KIND_STORE, WINDOW + 64'h7000, 3);
        prog.push_back(in);
        in = mem_instr(KIND_LOAD, WINDOW + 64'h7000, 3);
        in.addr_delay = 6; prog.push_back(in);
        in = mem_instr(KIND_LOAD, WINDOW + 64'h7002, 1);
        in.addr_delay = 6; prog.push_back(in);
      end
      // A store to an absent line asks for ownership from its STA
      "review13": begin
        in = mem_instr(KIND_STORE, WINDOW + 64'h9000, 3);
        in.data_delay = 30; prog.push_back(in);
      end
      // An older load that executes after an invalidation of the line a
      // younger load already read
      "load_order": begin
        in = mem_instr(KIND_LOAD, WINDOW + 8'h30, 3);
        in.addr_delay = 30; prog.push_back(in);
        in = mem_instr(KIND_LOAD, WINDOW + 8'h34, 2);
        prog.push_back(in);
      end
      // Issue to result of a cache hit and of a forwarded load
      "latency": begin
        in = mem_instr(KIND_LOAD, WINDOW, 3);
        prog.push_back(in);
        in = mem_instr(KIND_LOAD, WINDOW + 8, 3);
        in.addr_delay = 40; prog.push_back(in);
        in = mem_instr(KIND_STORE, WINDOW + 8'h20, 3);
        prog.push_back(in);
        in = mem_instr(KIND_LOAD, WINDOW + 8'h20, 3);
        in.addr_delay = 8; prog.push_back(in);
      end
      // Misaligned accesses and a fill that fails
      "exceptions": begin
        in = mem_instr(KIND_LOAD, WINDOW + 1, 2);
        in.expect_exc = 1'b1; in.expect_cause = EXC_LOAD_MISALIGNED; prog.push_back(in);
        in = mem_instr(KIND_STORE, WINDOW + 2, 3);
        in.expect_exc = 1'b1; in.expect_cause = EXC_STORE_MISALIGNED; prog.push_back(in);
        in = mem_instr(KIND_LOAD, 64'h0000_0000_1000_0000, 3);
        in.expect_exc = 1'b1; in.expect_cause = EXC_LOAD_ACCESS; prog.push_back(in);
        in = mem_instr(KIND_STORE, 64'h0000_0000_1000_0040, 2);
        in.expect_exc = 1'b1; in.expect_cause = EXC_STORE_ACCESS; prog.push_back(in);
        in = mem_instr(KIND_LOAD, WINDOW + 64'h3000, 3);
        in.expect_exc = 1'b1; in.expect_cause = EXC_LOAD_ACCESS; prog.push_back(in);
        in = mem_instr(KIND_STORE, 64'h0001_0000_8000_0000, 3);
        in.expect_exc = 1'b1; in.expect_cause = EXC_STORE_ACCESS; prog.push_back(in);
      end
      // Stores to lines whose fills fail: one that completes long before
      // its A3 fill fails, then stores whose group waits for its data past
      // the failed fill in each context, then stores whose data arrives
      // around the failed fill
      "bus_error": begin
        csr_state_t hs;
        csr_state_t guest;
        hs            = '0;
        hs.priv       = PRIV_S;
        hs.ls_priv    = PRIV_S;
        guest         = '0;
        guest.priv    = PRIV_M;
        guest.ls_priv = PRIV_U;
        guest.ls_virt = 1'b1;
        prog.push_back(barrier_branch());
        prog.push_back(mem_instr(KIND_STORE, ERR_LINE_ALL + 8'h08, 3));
        prog.push_back(mem_instr(KIND_LOAD, WINDOW + 64'h100, 3));
        prog.push_back(barrier_branch());
        for (int k = 0; k < 2; k++) begin
          in = mem_instr(KIND_STORE, (k == 0) ? ERR_LINE_ALL + 8'h10 : ERR_PAGE_A3 + 8'h14, 3 - k);
          in.data_delay   = 150;
          in.expect_exc   = 1'b1;
          in.expect_cause = EXC_STORE_ACCESS;
          prog.push_back(in);
          prog.push_back(barrier_branch());
        end
        mode_at[prog.size()] = hs;
        in = hyp_instr(KIND_STORE, ERR_LINE_ALL + 8'h20, 3, 1'b0);
        in.data_delay = 150;
        push_hyp(in, hs, EXC_STORE_ACCESS, 1'b1);
        prog.push_back(barrier_branch());
        mode_at[prog.size()] = guest;
        in = mem_instr(KIND_STORE, ERR_PAGE_A3 + 8'h68, 1);
        in.data_delay = 150;
        push_hyp(in, guest, EXC_STORE_ACCESS, 1'b1);
        prog.push_back(barrier_branch());
        mode_at[prog.size()] = '0;
        // A store that shares its group with a late load: its fault comes
        // through a scalar replay, where it is alone and waits for nothing
        in = mem_instr(KIND_STORE, ERR_LINE_ALL + 8'h30, 3);
        in.expect_exc   = 1'b1;
        in.expect_cause = EXC_STORE_ACCESS;
        prog.push_back(in);
        in = mem_instr(KIND_LOAD, WINDOW + 64'h110, 3);
        in.addr_delay = 150;
        prog.push_back(in);
        // A younger store of the next group joins the same failed fill and
        // is reported after it
        in = mem_instr(KIND_STORE, ERR_LINE_ALL + 8'h38, 3);
        in.late_fault_ok = 1'b1;
        prog.push_back(in);
        prog.push_back(barrier_branch());
        // Each store to the second kind takes a line of its own, which is
        // missing when its STA runs
        for (int d = 50; d < 80; d++) begin
          for (int k = 0; k < 2; k++) begin
            in = mem_instr(KIND_STORE, (k == 0) ? ERR_LINE_ALL + 64'(8 * (d % 4))
                                                : ERR_PAGE_A3 + 64'((d - 48) << LINE_OFF_W), 3);
            in.data_delay    = d;
            in.late_fault_ok = 1'b1;
            prog.push_back(in);
            prog.push_back(barrier_branch());
          end
        end
        prog.push_back(mem_instr(KIND_LOAD, WINDOW + 64'h108, 3));
      end
      default: begin
        $error("tb: unknown test %s", name);
        errors++;
      end
    endcase
  endtask

  // Stimulus the directed tests add while running
  task automatic directed_actions();
    // A mode change follows a barrier, as a refetch would
    if (mode_at.exists(committed_instr())) begin
      gct_csr <= mode_at[committed_instr()];
    end
`ifndef LSU_REAL_DCU
    case (test_name)
      "setpred_miss": begin
        // The line sits in way 5 while the predictor still says way 0
        if (cycle == 2) begin
          dcache.install((WINDOW + 8'h80) >> LINE_OFF_W, 5, MESI_E);
        end
      end
      "review4": begin
        // Invalidate the way while the STA is in A1 or A2, then refill it
        // with another line
        if (cycle == 2) begin
          dcache.install((WINDOW + 8'hc0) >> LINE_OFF_W, 3, MESI_E);
        end
        if (((rf_uop[0] != null) || (rf_uop[1] != null)) && !review4_done) begin
          review4_done = 1'b1;
          review4_at   = cycle + 2;
        end
        if (cycle == review4_at) begin
          dcache.push_event(LINE_INVAL, (WINDOW + 8'hc0) >> LINE_OFF_W, 3, MESI_I);
          dcache.push_event(LINE_FILL, (WINDOW + 64'h6000 + 8'hc0) >> LINE_OFF_W, 3, MESI_M);
        end
      end
      "review1": begin
        if (cycle == 2) begin
          dcache.install((WINDOW + 8'h10) >> LINE_OFF_W, 0, MESI_E);
        end
      end
      "sta_load_race": begin
        // Way 0 is what the set predictor starts with
        if (cycle == 2) begin
          foreach (race_line[i]) begin
            dcache.install(race_line[i], 0, MESI_E);
          end
        end
      end
      "latency": begin
        if (cycle == 2) begin
          dcache.install(WINDOW >> LINE_OFF_W, 0, MESI_E);
        end
      end
      "load_order": begin
        if (cycle == 2) begin
          dcache.install((WINDOW + 8'h30) >> LINE_OFF_W, 0, MESI_E);
        end
        if (cycle == 20) begin
          dcache.push_event(LINE_INVAL, (WINDOW + 8'h30) >> LINE_OFF_W, 0, MESI_I);
        end
      end
      "exceptions": begin
        dcache.err_rate = 100;
      end
      "bus_error": begin
        dcache.err_lines   = 1'b1;
        dcache.err_line    = ERR_LINE_ALL >> LINE_OFF_W;
        dcache.err_a3_line = ERR_PAGE_A3 >> LINE_OFF_W;
      end
      default: ;
    endcase
    if ((disjoint_end > 0) && (cycle == 2)) begin
      for (int k = 0; k < DISJOINT_PAIRS; k++) begin
        dcache.install((WINDOW + 64'h800 + 64'(k * 64)) >> LINE_OFF_W, 0, MESI_E);
      end
    end
`endif
  endtask

  // ==========================================================================
  // RUN
  // ==========================================================================
  initial begin
    int count;
    model  = new();
    errors = 0;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = DEFAULT_TEST;
    end
    if (!$value$plusargs("COUNT=%d", count)) begin
      count = 3000;
    end

    random_issue        = 1'b0;
    random_stream       = 1'b0;
    disjoint_end        = 0;
    irq_rate            = (test_name == "io") ? 16 : 0;
    interrupts          = 0;
    io_checked          = 0;
    dispatch_gaps       = !(test_name inside {"sta_load_race", "reject_race"});
    dcache.pred_by_set  = (test_name != "setpred_pingpong");
    case (test_name)
      "random": begin
        build_disjoint();
        build_trap_clear();
        build_hypervisor();
        build_random(count, 1);
        random_stream = 1'b1;
      end
      "random_alias", "setpred_pingpong": begin
        build_random(count, 12);
        dcache.snoop_rate = 2;
        random_issue      = 1'b1;
      end
      "reset": begin
        build_random(count, 2);
        random_issue = 1'b1;
      end
      default: build_directed(test_name);
    endcase

    case (test_name)
      "latency", "review1", "review10", "fwd3", "setpred_miss", "review13", "load_order",
      "sta_load_race", "disjoint", "atomics", "reject_race", "bus_error": begin
        dcache.bank_rate   = 0;
        dcache.refuse_rate = 0;
        dcache.snoop_rate  = 0;
        dcache.shared_rate = 0;
      end
      "review4": begin
        dcache.bank_rate  = 0;
        dcache.snoop_rate = 0;
      end
      default: ;
    endcase

    next_instr            = 0;
    committed             = 0;
    gct_tail              = '0;
    preg_next             = 0;
    last_commit_cycle     = 0;
    reset_at              = (test_name == "reset") ? 1500 + int'($urandom % 500) : -1;
    cycle                 = 0;
    dispatched_loads_now  = 0;
    dispatched_stores_now = 0;
    review4_done          = 1'b0;
    review4_at            = -1;
    last_kill_cycle       = -2;
    clear_inflight();

    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    forever begin
      @(posedge clk);
      cycle++;
      directed_actions();
      if (random_stream) begin
        random_issue = (committed_instr() >= disjoint_end);
      end
      step();
      race_cover();

      // Reset in mid-traffic, then dispatch from the first cycle after it
      if (cycle == reset_at) begin
        next_instr = committed_instr();
        rst_n <= 1'b0;
        idle_inputs();
        repeat (3) @(posedge clk);
`ifdef LSU_REAL_DCU
        model.reset_to(dcache.u_memory.mem);
`else
        model.reset_to(dcache.mem);
`endif
        clear_inflight();
        gct_tail              = '0;
        dispatched_loads_now  = 0;
        dispatched_stores_now = 0;
        resets++;
        rst_n <= 1'b1;
        cycle += 3;
        last_commit_cycle = cycle;
      end

      if ((next_instr >= prog.size()) && (groups.size() == 0) && sq_empty
          && (model.drain_queue.size() == 0)) begin
        idle_inputs();
        repeat (5) @(posedge clk);
        finish_test();
      end
      if (cycle - last_commit_cycle > WATCHDOG) begin
        fail("watchdog: no completion for too long");
        finish_test();
      end
    end
  end

  // Relative A1 timing of an STA and a younger load of its group to the same
  // doubleword on the other pipe. Bin: timing + 3 * STA pipe + 6 * recycled,
  // timing 0 with the load one cycle ahead, 1 beside the STA, 2 one behind.
  enc_lsu_pkg::ls_op_t [NUM_LS_PIPES-1:0] a1_op_d1;
  logic [NUM_LS_PIPES-1:0]                 a1_live_d1;
  vaddr_t [NUM_LS_PIPES-1:0]               a1_vaddr_d1;

  function automatic bit race_pair(enc_lsu_pkg::ls_op_t sta, vaddr_t sta_vaddr,
                                   enc_lsu_pkg::ls_op_t load, vaddr_t load_vaddr);
    return !sta.load && load.load && (sta.gct == load.gct) && (load.slot > sta.slot)
           && ((sta_vaddr >> 3) == (load_vaddr >> 3));
  endfunction

  task automatic race_cover();
    for (int s = 0; s < NUM_LS_PIPES; s++) begin
      int l;
      l = NUM_LS_PIPES - 1 - s;
      if (a1_live[s] && a1_live_d1[l]
          && race_pair(a1_op[s], a1_vaddr[s], a1_op_d1[l], a1_vaddr_d1[l])) begin
        race_bin[3 * s + 6 * int'(a1_op_d1[l].recycled)] = 1'b1;
        reject_race_bin[2 * s] = 1'b1;
      end
      if (a1_live[s] && a1_live[l]
          && race_pair(a1_op[s], a1_vaddr[s], a1_op[l], a1_vaddr[l])) begin
        race_bin[1 + 3 * s + 6 * int'(a1_op[l].recycled)] = 1'b1;
        reject_race_bin[1 + 2 * s] = 1'b1;
      end
      if (a1_live_d1[s] && a1_live[l]
          && race_pair(a1_op_d1[s], a1_vaddr_d1[s], a1_op[l], a1_vaddr[l])) begin
        race_bin[2 + 3 * s + 6 * int'(a1_op[l].recycled)] = 1'b1;
      end
    end
    a1_op_d1    = a1_op;
    a1_live_d1  = a1_live;
    a1_vaddr_d1 = a1_vaddr;
  endtask

  // Program index of the oldest instruction not yet completed
  function automatic int committed_instr();
    return (groups.size() > 0) ? groups[0].first_instr : next_instr;
  endfunction

  // ==========================================================================
  // END OF TEST
  // ==========================================================================
  task automatic finish_test();
    bit ok;
    ok = (errors == 0) && (model.errors == 0) && (dcache.errors == 0);
`ifndef LSU_REAL_DCU
    if (clear_owed) begin
      $display("tb: ERROR no ATOM_CLEAR after the last trap or return flush");
      ok = 1'b0;
    end
`endif
    case (test_name)
      "fwd3":         ok &= (reject_count[4] > 0);
      "setpred_miss": ok &= (reject_count[1] > 0) && (reject_count[2] > 0);
      "review1":      ok &= (order_flushes > 0);
      "review4":      ok &= (dcache.stale_drains == 0);
      "review10":     ok &= (load_fwd_fast >= 2) && (reject_count[1] + reject_count[2] + reject_count[3] == 0);
      "review13":     ok &= (own_early > 0);
      "load_order":   ok &= (order_flushes > 0);
      "sta_load_race": begin
        ok &= (order_flushes > 0) && (model.loads_checked > 0);
        // The LQ recycles on pipe 1 only beside a recycle on pipe 0, so an
        // STA on pipe 0 never meets a recycled load in the same cycle
        foreach (race_bin[b]) begin
          ok &= race_bin[b] || (b == 7);
        end
        for (int b = 0; b < 12; b++) begin
          string timing;
          string seen;
          timing = (b % 3 == 0) ? "one cycle ahead"
                   : ((b % 3 == 1) ? "in the same cycle" : "one cycle behind");
          seen   = race_bin[b] ? "seen" : ((b == 7) ? "cannot occur" : "not seen");
          $display("tb: STA on pipe %0d, %s load %s: %s", (b / 3) % 2,
                   (b >= 6) ? "recycled" : "issued", timing, seen);
        end
      end
      "reject_race": begin
        ok &= (order_flushes == 0) && (reject_count[2] > 0) && (model.loads_checked == 4);
        for (int b = 0; b < 4; b++) begin
          ok &= reject_race_bin[b];
          $display("tb: STA on pipe %0d, missing load %s: %s", b / 2,
                   (b % 2 == 0) ? "one cycle ahead" : "in the same cycle",
                   reject_race_bin[b] ? "seen" : "not seen");
        end
      end
      "latency":      ok &= (load_hits_fast > 0) && (load_fwd_fast > 0) && (latency_errors == 0);
      "exceptions":   ok &= (exc_instr.size() == 6);
      "bus_error": begin
        // Five stores fault precisely, and the data of the race stores
        // arrives both before and after their failed fill on each line
        ok &= (exc_instr.size() == 5) && (model.loads_checked == 3)
              && (model.stores_discarded > 0) && (model.stores_drained > 0);
        for (int k = 0; k < 2; k++) begin
          ok &= (late_bins[k][0].size() > 0) && (late_bins[k][1].size() > 0);
          $display("tb: race stores to lines that fail %s: %0d faulted, %0d completed",
                   (k == 0) ? "every fill" : "A3 fills", late_bins[k][0].size(),
                   late_bins[k][1].size());
        end
        $display("tb: late faults %0d (%0d after completion), stores discarded %0d",
                 late_faults, late_dropped, model.stores_discarded);
      end
      "hypervisor":   ok &= (model.loads_checked > 0);
      "atomics":      ok &= (model.atomics_checked == 17) && (model.loads_checked == 14);
      "io":           ok &= (io_checked > 100) && (interrupts > 5) && (io_sent.size() == 0);
      "reset":        ok &= (resets == 1) && (model.loads_checked > 0);
      default:        ok &= (model.loads_checked > 0);
    endcase
    // Every access of the hypervisor program reached the MMU with its
    // context, and every fault of it finished with its trap values
    foreach (ctx_at[a]) begin
      if (!ctx_seen.exists(a)) begin
        $display("tb: ERROR no MMU request seen for %h", a);
        ok = 1'b0;
      end
    end
    ok &= (htrap_ok.size() == htrap_expected.size());
    if (ctx_at.size() > 0) begin
      $display("tb: contexts checked at %0d addresses, trap values of %0d of %0d faults",
               ctx_seen.size(), htrap_ok.size(), htrap_expected.size());
    end
    $display("tb: test %s, %0d instructions, %0d loads checked, %0d stores drained",
             test_name, prog.size(), model.loads_checked, model.stores_drained);
    $display("tb: rejects set %0d miss %0d bank %0d data %0d address %0d",
             reject_count[1], reject_count[2], reject_count[3], reject_count[4], reject_count[6]);
    $display("tb: order flushes %0d (scalar %0d), redirects %0d, early ownership %0d",
             order_flushes, scalar_flushes, redirects, own_early);
    $display("tb: load-to-use 4 cycles: %0d from the cache, %0d from the SQ; %0d after rejects",
             load_hits_fast, load_fwd_fast, load_slow);
    $display("tb: dcache fills %0d snoops %0d", dcache.fills, dcache.snoops);
    $display("tb: SC and AMOs checked %0d, I/O accesses checked %0d, interrupts %0d, head refetches %0d",
             model.atomics_checked, io_checked, interrupts, head_refetches);
`ifndef LSU_REAL_DCU
    $display("tb: reservation clears %0d", clears_seen);
`endif
    if (ok) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  endtask

endmodule
