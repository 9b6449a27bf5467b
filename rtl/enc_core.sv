// Enceladus-CPU core top: eleven units, the reset synchronizer and their wiring.
module enc_core
  import enc_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // CONFIGURATION
  input  logic [XLEN-1:0]        boot_addr_i,
  input  logic [XLEN-1:0]        hart_id_i,

  // INTERRUPTS AND TIME
  input  logic                   irq_m_ext_i,
  input  logic                   irq_s_ext_i,
  input  logic                   irq_m_timer_i,
  input  logic                   irq_m_soft_i,
  input  logic                   irq_s_timer_i,
  input  logic                   irq_s_soft_i,
  input  logic [63:0]            time_i,

  // AXI4 AW WITH ACE
  output logic                   axi_awvalid_o,
  input  logic                   axi_awready_i,
  output logic [AXI_ID_W-1:0]    axi_awid_o,
  output logic [AXI_ADDR_W-1:0]  axi_awaddr_o,
  output logic [7:0]             axi_awlen_o,
  output logic [2:0]             axi_awsize_o,
  output logic [1:0]             axi_awburst_o,
  output logic                   axi_awlock_o,
  output logic [3:0]             axi_awcache_o,
  output logic [2:0]             axi_awprot_o,
  output logic [2:0]             axi_awsnoop_o,
  output logic [1:0]             axi_awdomain_o,
  output logic [1:0]             axi_awbar_o,

  // AXI4 W
  output logic                   axi_wvalid_o,
  input  logic                   axi_wready_i,
  output logic [AXI_DATA_W-1:0]  axi_wdata_o,
  output logic [AXI_STRB_W-1:0]  axi_wstrb_o,
  output logic                   axi_wlast_o,

  // AXI4 B
  input  logic                   axi_bvalid_i,
  output logic                   axi_bready_o,
  input  logic [AXI_ID_W-1:0]    axi_bid_i,
  input  logic [1:0]             axi_bresp_i,
  output logic                   axi_wack_o,

  // AXI4 AR WITH ACE
  output logic                   axi_arvalid_o,
  input  logic                   axi_arready_i,
  output logic [AXI_ID_W-1:0]    axi_arid_o,
  output logic [AXI_ADDR_W-1:0]  axi_araddr_o,
  output logic [7:0]             axi_arlen_o,
  output logic [2:0]             axi_arsize_o,
  output logic [1:0]             axi_arburst_o,
  output logic                   axi_arlock_o,
  output logic [3:0]             axi_arcache_o,
  output logic [2:0]             axi_arprot_o,
  output logic [3:0]             axi_arsnoop_o,
  output logic [1:0]             axi_ardomain_o,
  output logic [1:0]             axi_arbar_o,

  // AXI4 R WITH ACE
  input  logic                   axi_rvalid_i,
  output logic                   axi_rready_o,
  input  logic [AXI_ID_W-1:0]    axi_rid_i,
  input  logic [AXI_DATA_W-1:0]  axi_rdata_i,
  input  logic [3:0]             axi_rresp_i,
  input  logic                   axi_rlast_i,
  output logic                   axi_rack_o,

  // ACE SNOOP ADDRESS
  input  logic                   ace_acvalid_i,
  output logic                   ace_acready_o,
  input  logic [AXI_ADDR_W-1:0]  ace_acaddr_i,
  input  logic [3:0]             ace_acsnoop_i,
  input  logic [2:0]             ace_acprot_i,

  // ACE SNOOP RESPONSE
  output logic                   ace_crvalid_o,
  input  logic                   ace_crready_i,
  output logic [4:0]             ace_crresp_o,

  // ACE SNOOP DATA
  output logic                   ace_cdvalid_o,
  input  logic                   ace_cdready_i,
  output logic [AXI_DATA_W-1:0]  ace_cddata_o,
  output logic                   ace_cdlast_o
);

  // ==========================================================================
  // RESET
  // ==========================================================================
  logic rst_n;

  enc_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // ==========================================================================
  // NETS
  // ==========================================================================
  // Broadcasts
  csr_state_t  gct_csr;
  flush_t      gct_flush;
  redirect_t   fxu_redirect;
  gct_tag_t    gct_head;
  complete_t   gct_complete;

  // Front end
  ftq_entry_t     bpu_ifu_ftq;
  logic           bpu_ifu_ftq_valid;
  logic           ifu_bpu_ftq_ready;
  prefetch_t      bpu_ifu_prefetch;
  fetch_packet_t  ifu_idu_fetch;
  logic           ifu_idu_fetch_valid;
  logic           idu_ifu_fetch_ready;
  idu_redirect_t  idu_redirect;

  // Dispatch resources and identifiers
  logic [GCT_IDX_W-1:0]                 gct_idu_free;
  logic                                 gct_idu_empty;
  logic [PREG_W-1:0]                    map_idu_free_int;
  logic [PREG_W-1:0]                    map_idu_free_fp;
  logic [ISU_SIDES-1:0][ISU_CNT_W-1:0]  isu_idu_free;
  logic [ISU_SIDES-1:0][BQ_IDX_W-1:0]   isu_idu_bq_free;
  logic [LSQ_IDX_W:0]                   lsu_idu_lq_free;
  logic [LSQ_IDX_W:0]                   lsu_idu_sq_free;
  gct_tag_t                             gct_map_tail;
  lsq_id_t                              lsu_map_lq_tail;
  lsq_id_t                              lsu_map_sq_tail;
  logic [ISU_SIDES-1:0][BQ_IDX_W-1:0]   isu_map_bq_tail;

  // Dispatch and rename
  disp_group_t  idu_dispatch;
  ren_group_t   map_rename;

  // Issue
  issue_t [NUM_FX_PIPES-1:0]  isu_fx_issue;
  issue_t [NUM_LS_PIPES-1:0]  isu_ls_issue;
  issue_t                     isu_fp_issue;
  logic   [NUM_FX_PIPES-1:0]  isu_fx_kill;
  logic   [NUM_LS_PIPES-1:0]  isu_ls_kill;
  logic                       isu_fp_kill;

  // Operands, results, wakeups
  xlen_t    [NUM_LS_PIPES-1:0]  fxu_lsu_base;
  xlen_t                        fxu_fpu_operand;
  wakeup_t                      fxu_isu_wakeup;
  wakeup_t                      fpu_isu_wakeup;
  recycle_t [NUM_LS_PIPES-1:0]  lsu_isu_recycle;
  logic     [NUM_LS_PIPES-1:0]  lsu_isu_reject;
  wb_t      [NUM_LS_PIPES-1:0]  lsu_wb;
  wb_t                          fpu_fxu_wb;
  std_t     [NUM_FX_PIPES-1:0]  fxu_lsu_std;
  std_t                         fpu_lsu_std;

  // Branches
  bq_resolve_t [NUM_FX_PIPES-1:0] fxu_isu_resolve;
  bp_train_t                      isu_bpu_train;

  // Finish and system
  finish_t [NUM_FX_PIPES-1:0]  fxu_gct_finish;
  finish_t [NUM_LS_PIPES-1:0]  lsu_gct_finish;
  finish_t                     fpu_gct_finish;
  sys_req_t                    fxu_gct_sys;
  sys_resp_t                   gct_fxu_sys;
  csr_bus_t                    gct_mmu_csr;
  xlen_t                       mmu_gct_csr_rdata;
  sfence_t                     gct_mmu_sfence;
  logic                        mmu_gct_sfence_done;
  sfence_t                     mmu_ifu_sfence;
  logic                        gct_ifu_fence_i;
  logic                        ifu_gct_fence_i_done;
  hyp_trap_t                   ifu_gct_fetch_htrap;
  logic                        lsu_gct_sq_empty;
  order_flush_t                lsu_gct_order;
  logic                        lsu_gct_side_effect;
  vaddr_t                      fxu_gct_head_pc;
  bus_err_t                    dcu_gct_bus_err;

  // MMU
  tlb_req_t   [NUM_LS_PIPES-1:0]  lsu_mmu_req;
  tlb_resp_t  [NUM_LS_PIPES-1:0]  mmu_lsu_resp;
  logic                           mmu_lsu_fill;
  walk_req_t                      mmu_lsu_walk_req;
  logic                           lsu_mmu_walk_ready;
  walk_resp_t                     lsu_mmu_walk_resp;
  itlb_req_t                      ifu_mmu_itlb_req;
  itlb_fill_t                     mmu_ifu_itlb_fill;
  pmp_req_t                       ifu_mmu_pmp;
  logic [FETCH_GRANULES-1:0]      mmu_ifu_pmp_fault;

  // LSU to D-cache
  dc_req_a0_t     [NUM_LS_PIPES-1:0]  lsu_dcu_req;
  dc_tag_a2_t     [NUM_LS_PIPES-1:0]  lsu_dcu_tag;
  dc_resp_a2_t    [NUM_LS_PIPES-1:0]  dcu_lsu_resp;
  dc_miss_req_t   [NUM_LS_PIPES-1:0]  lsu_dcu_miss;
  dc_miss_resp_t  [NUM_LS_PIPES-1:0]  dcu_lsu_miss;
  line_event_t                        dcu_lsu_event;
  drain_t                             lsu_dcu_drain;
  logic                               dcu_lsu_drain_ready;
  own_req_t                           lsu_dcu_own;
  logic                               dcu_lsu_own_ready;
  io_req_t                            lsu_dcu_io;
  logic                               dcu_lsu_io_ready;
  io_resp_t                           dcu_lsu_io_resp;
  atomic_req_t                        lsu_dcu_atomic;
  logic                               dcu_lsu_atomic_ready;
  atomic_resp_t                       dcu_lsu_atomic_resp;


  // I-cache lines through the D-cache
  iline_req_t   ifu_dcu_iline;
  logic         dcu_ifu_iline_ready;
  iline_resp_t  dcu_ifu_iline;

  // ==========================================================================
  // FRONT END
  // ==========================================================================
  enc_bpu u_bpu (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .boot_addr_i         (boot_addr_i),
    .gct_flush_i         (gct_flush),
    .fxu_redirect_i      (fxu_redirect),
    .idu_redirect_i      (idu_redirect),
    .isu_bpu_train_i     (isu_bpu_train),
    .bpu_ifu_ftq_o       (bpu_ifu_ftq),
    .bpu_ifu_ftq_valid_o (bpu_ifu_ftq_valid),
    .ifu_bpu_ftq_ready_i (ifu_bpu_ftq_ready),
    .bpu_ifu_prefetch_o  (bpu_ifu_prefetch)
  );

  enc_ifu u_ifu (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_n),
    .boot_addr_i            (boot_addr_i),
    .gct_csr_i              (gct_csr),
    .gct_flush_i            (gct_flush),
    .fxu_redirect_i         (fxu_redirect),
    .idu_redirect_i         (idu_redirect),
    .bpu_ifu_ftq_i          (bpu_ifu_ftq),
    .bpu_ifu_ftq_valid_i    (bpu_ifu_ftq_valid),
    .ifu_bpu_ftq_ready_o    (ifu_bpu_ftq_ready),
    .bpu_ifu_prefetch_i     (bpu_ifu_prefetch),
    .ifu_idu_fetch_o        (ifu_idu_fetch),
    .ifu_idu_fetch_valid_o  (ifu_idu_fetch_valid),
    .idu_ifu_fetch_ready_i  (idu_ifu_fetch_ready),
    .ifu_mmu_itlb_req_o     (ifu_mmu_itlb_req),
    .mmu_ifu_itlb_fill_i    (mmu_ifu_itlb_fill),
    .mmu_ifu_sfence_i       (mmu_ifu_sfence),
    .ifu_mmu_pmp_o          (ifu_mmu_pmp),
    .mmu_ifu_pmp_fault_i    (mmu_ifu_pmp_fault),
    .ifu_dcu_iline_o        (ifu_dcu_iline),
    .dcu_ifu_iline_ready_i  (dcu_ifu_iline_ready),
    .dcu_ifu_iline_i        (dcu_ifu_iline),
    .gct_ifu_fence_i_i      (gct_ifu_fence_i),
    .ifu_gct_fence_i_done_o (ifu_gct_fence_i_done),
    .lsu_gct_sq_empty_i     (lsu_gct_sq_empty),
    .ifu_gct_fetch_htrap_o  (ifu_gct_fetch_htrap)
  );

  enc_idu u_idu (
    .clk_i                 (clk_i),
    .rst_ni                (rst_n),
    .gct_csr_i             (gct_csr),
    .gct_flush_i           (gct_flush),
    .fxu_redirect_i        (fxu_redirect),
    .ifu_idu_fetch_i       (ifu_idu_fetch),
    .ifu_idu_fetch_valid_i (ifu_idu_fetch_valid),
    .idu_ifu_fetch_ready_o (idu_ifu_fetch_ready),
    .idu_redirect_o        (idu_redirect),
    .gct_idu_free_i        (gct_idu_free),
    .gct_idu_empty_i       (gct_idu_empty),
    .map_idu_free_int_i    (map_idu_free_int),
    .map_idu_free_fp_i     (map_idu_free_fp),
    .isu_idu_free_i        (isu_idu_free),
    .isu_idu_bq_free_i     (isu_idu_bq_free),
    .lsu_idu_lq_free_i     (lsu_idu_lq_free),
    .lsu_idu_sq_free_i     (lsu_idu_sq_free),
    .idu_dispatch_o        (idu_dispatch)
  );

  // ==========================================================================
  // RENAME, ISSUE, COMPLETION
  // ==========================================================================
  enc_map u_map (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .gct_flush_i        (gct_flush),
    .fxu_redirect_i     (fxu_redirect),
    .idu_dispatch_i     (idu_dispatch),
    .gct_map_tail_i     (gct_map_tail),
    .lsu_map_lq_tail_i  (lsu_map_lq_tail),
    .lsu_map_sq_tail_i  (lsu_map_sq_tail),
    .isu_map_bq_tail_i  (isu_map_bq_tail),
    .map_idu_free_int_o (map_idu_free_int),
    .map_idu_free_fp_o  (map_idu_free_fp),
    .map_rename_o       (map_rename),
    .gct_complete_i     (gct_complete)
  );

  enc_isu u_isu (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .gct_flush_i        (gct_flush),
    .fxu_redirect_i     (fxu_redirect),
    .gct_head_i         (gct_head),
    .gct_complete_i     (gct_complete),
    .idu_dispatch_i     (idu_dispatch),
    .map_rename_i       (map_rename),
    .isu_idu_free_o     (isu_idu_free),
    .isu_idu_bq_free_o  (isu_idu_bq_free),
    .isu_map_bq_tail_o  (isu_map_bq_tail),
    .isu_fx_issue_o     (isu_fx_issue),
    .isu_ls_issue_o     (isu_ls_issue),
    .isu_fp_issue_o     (isu_fp_issue),
    .isu_fx_kill_o      (isu_fx_kill),
    .isu_ls_kill_o      (isu_ls_kill),
    .isu_fp_kill_o      (isu_fp_kill),
    .fxu_isu_wakeup_i   (fxu_isu_wakeup),
    .fpu_isu_wakeup_i   (fpu_isu_wakeup),
    .lsu_isu_recycle_i  (lsu_isu_recycle),
    .lsu_isu_reject_i   (lsu_isu_reject),
    .fxu_isu_resolve_i  (fxu_isu_resolve),
    .isu_bpu_train_o    (isu_bpu_train)
  );

  enc_gct u_gct (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_n),
    .boot_addr_i            (boot_addr_i),
    .hart_id_i              (hart_id_i),
    .irq_m_ext_i            (irq_m_ext_i),
    .irq_s_ext_i            (irq_s_ext_i),
    .irq_m_timer_i          (irq_m_timer_i),
    .irq_m_soft_i           (irq_m_soft_i),
    .irq_s_timer_i          (irq_s_timer_i),
    .irq_s_soft_i           (irq_s_soft_i),
    .time_i                 (time_i),
    .idu_dispatch_i         (idu_dispatch),
    .map_rename_i           (map_rename),
    .gct_idu_free_o         (gct_idu_free),
    .gct_idu_empty_o        (gct_idu_empty),
    .gct_map_tail_o         (gct_map_tail),
    .gct_head_o             (gct_head),
    .fxu_gct_head_pc_i      (fxu_gct_head_pc),
    .fxu_gct_finish_i       (fxu_gct_finish),
    .lsu_gct_finish_i       (lsu_gct_finish),
    .fpu_gct_finish_i       (fpu_gct_finish),
    .fxu_redirect_i         (fxu_redirect),
    .lsu_gct_order_i        (lsu_gct_order),
    .lsu_gct_sq_empty_i     (lsu_gct_sq_empty),
    .lsu_gct_side_effect_i  (lsu_gct_side_effect),
    .fxu_gct_sys_i          (fxu_gct_sys),
    .gct_fxu_sys_o          (gct_fxu_sys),
    .gct_mmu_csr_o          (gct_mmu_csr),
    .mmu_gct_csr_rdata_i    (mmu_gct_csr_rdata),
    .gct_mmu_sfence_o       (gct_mmu_sfence),
    .mmu_gct_sfence_done_i  (mmu_gct_sfence_done),
    .gct_ifu_fence_i_o      (gct_ifu_fence_i),
    .ifu_gct_fence_i_done_i (ifu_gct_fence_i_done),
    .dcu_gct_bus_err_i      (dcu_gct_bus_err),
    .ifu_gct_fetch_htrap_i  (ifu_gct_fetch_htrap),
    .gct_complete_o         (gct_complete),
    .gct_flush_o            (gct_flush),
    .gct_csr_o              (gct_csr)
  );

  // ==========================================================================
  // EXECUTION
  // ==========================================================================
  enc_fxu u_fxu (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .gct_flush_i        (gct_flush),
    .gct_head_i         (gct_head),
    .map_rename_i       (map_rename),
    .isu_fx_issue_i     (isu_fx_issue),
    .isu_ls_issue_i     (isu_ls_issue),
    .isu_fp_issue_i     (isu_fp_issue),
    .isu_fx_kill_i      (isu_fx_kill),
    .isu_ls_kill_i      (isu_ls_kill),
    .isu_fp_kill_i      (isu_fp_kill),
    .lsu_wb_i           (lsu_wb),
    .fpu_fxu_wb_i       (fpu_fxu_wb),
    .fxu_lsu_base_o     (fxu_lsu_base),
    .fxu_fpu_operand_o  (fxu_fpu_operand),
    .fxu_lsu_std_o      (fxu_lsu_std),
    .fxu_isu_wakeup_o   (fxu_isu_wakeup),
    .fxu_isu_resolve_o  (fxu_isu_resolve),
    .fxu_redirect_o     (fxu_redirect),
    .fxu_gct_finish_o   (fxu_gct_finish),
    .fxu_gct_sys_o      (fxu_gct_sys),
    .gct_fxu_sys_i      (gct_fxu_sys),
    .fxu_gct_head_pc_o  (fxu_gct_head_pc)
  );

  enc_fpu u_fpu (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .gct_csr_i          (gct_csr),
    .gct_flush_i        (gct_flush),
    .fxu_redirect_i     (fxu_redirect),
    .isu_fp_issue_i     (isu_fp_issue),
    .isu_fp_kill_i      (isu_fp_kill),
    .fxu_fpu_operand_i  (fxu_fpu_operand),
    .lsu_wb_i           (lsu_wb),
    .fpu_fxu_wb_o       (fpu_fxu_wb),
    .fpu_lsu_std_o      (fpu_lsu_std),
    .fpu_isu_wakeup_o   (fpu_isu_wakeup),
    .fpu_gct_finish_o   (fpu_gct_finish)
  );

  // ==========================================================================
  // MEMORY
  // ==========================================================================
  enc_lsu u_lsu (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_n),
    .gct_csr_i              (gct_csr),
    .gct_flush_i            (gct_flush),
    .fxu_redirect_i         (fxu_redirect),
    .gct_head_i             (gct_head),
    .gct_complete_i         (gct_complete),
    .idu_dispatch_i         (idu_dispatch),
    .map_rename_i           (map_rename),
    .lsu_idu_lq_free_o      (lsu_idu_lq_free),
    .lsu_idu_sq_free_o      (lsu_idu_sq_free),
    .lsu_map_lq_tail_o      (lsu_map_lq_tail),
    .lsu_map_sq_tail_o      (lsu_map_sq_tail),
    .isu_ls_issue_i         (isu_ls_issue),
    .isu_ls_kill_i          (isu_ls_kill),
    .fxu_lsu_base_i         (fxu_lsu_base),
    .fxu_lsu_std_i          (fxu_lsu_std),
    .fpu_lsu_std_i          (fpu_lsu_std),
    .lsu_isu_recycle_o      (lsu_isu_recycle),
    .lsu_isu_reject_o       (lsu_isu_reject),
    .lsu_wb_o               (lsu_wb),
    .lsu_gct_finish_o       (lsu_gct_finish),
    .lsu_gct_order_o        (lsu_gct_order),
    .lsu_gct_sq_empty_o     (lsu_gct_sq_empty),
    .lsu_gct_side_effect_o  (lsu_gct_side_effect),
    .lsu_mmu_req_o          (lsu_mmu_req),
    .mmu_lsu_resp_i         (mmu_lsu_resp),
    .mmu_lsu_fill_i         (mmu_lsu_fill),
    .mmu_lsu_walk_req_i     (mmu_lsu_walk_req),
    .lsu_mmu_walk_ready_o   (lsu_mmu_walk_ready),
    .lsu_mmu_walk_resp_o    (lsu_mmu_walk_resp),
    .lsu_dcu_req_o          (lsu_dcu_req),
    .lsu_dcu_tag_o          (lsu_dcu_tag),
    .dcu_lsu_resp_i         (dcu_lsu_resp),
    .lsu_dcu_miss_o         (lsu_dcu_miss),
    .dcu_lsu_miss_i         (dcu_lsu_miss),
    .dcu_lsu_event_i        (dcu_lsu_event),
    .lsu_dcu_drain_o        (lsu_dcu_drain),
    .dcu_lsu_drain_ready_i  (dcu_lsu_drain_ready),
    .lsu_dcu_own_o          (lsu_dcu_own),
    .dcu_lsu_own_ready_i    (dcu_lsu_own_ready),
    .lsu_dcu_io_o           (lsu_dcu_io),
    .dcu_lsu_io_ready_i     (dcu_lsu_io_ready),
    .dcu_lsu_io_resp_i      (dcu_lsu_io_resp),
    .lsu_dcu_atomic_o       (lsu_dcu_atomic),
    .dcu_lsu_atomic_ready_i (dcu_lsu_atomic_ready),
    .dcu_lsu_atomic_resp_i  (dcu_lsu_atomic_resp)
  );

  enc_mmu u_mmu (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_n),
    .gct_csr_i              (gct_csr),
    .gct_flush_i            (gct_flush),
    .gct_mmu_csr_i          (gct_mmu_csr),
    .mmu_gct_csr_rdata_o    (mmu_gct_csr_rdata),
    .gct_mmu_sfence_i       (gct_mmu_sfence),
    .mmu_gct_sfence_done_o  (mmu_gct_sfence_done),
    .mmu_ifu_sfence_o       (mmu_ifu_sfence),
    .lsu_mmu_req_i          (lsu_mmu_req),
    .mmu_lsu_resp_o         (mmu_lsu_resp),
    .mmu_lsu_fill_o         (mmu_lsu_fill),
    .mmu_lsu_walk_req_o     (mmu_lsu_walk_req),
    .lsu_mmu_walk_ready_i   (lsu_mmu_walk_ready),
    .lsu_mmu_walk_resp_i    (lsu_mmu_walk_resp),
    .ifu_mmu_itlb_req_i     (ifu_mmu_itlb_req),
    .mmu_ifu_itlb_fill_o    (mmu_ifu_itlb_fill),
    .ifu_mmu_pmp_i          (ifu_mmu_pmp),
    .mmu_ifu_pmp_fault_o    (mmu_ifu_pmp_fault)
  );

  enc_dcu u_dcu (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_n),
    .lsu_dcu_req_i          (lsu_dcu_req),
    .lsu_dcu_tag_i          (lsu_dcu_tag),
    .dcu_lsu_resp_o         (dcu_lsu_resp),
    .lsu_dcu_miss_i         (lsu_dcu_miss),
    .dcu_lsu_miss_o         (dcu_lsu_miss),
    .dcu_lsu_event_o        (dcu_lsu_event),
    .lsu_dcu_drain_i        (lsu_dcu_drain),
    .dcu_lsu_drain_ready_o  (dcu_lsu_drain_ready),
    .lsu_dcu_own_i          (lsu_dcu_own),
    .dcu_lsu_own_ready_o    (dcu_lsu_own_ready),
    .lsu_dcu_io_i           (lsu_dcu_io),
    .dcu_lsu_io_ready_o     (dcu_lsu_io_ready),
    .dcu_lsu_io_resp_o      (dcu_lsu_io_resp),
    .lsu_dcu_atomic_i       (lsu_dcu_atomic),
    .dcu_lsu_atomic_ready_o (dcu_lsu_atomic_ready),
    .dcu_lsu_atomic_resp_o  (dcu_lsu_atomic_resp),
    .ifu_dcu_iline_i        (ifu_dcu_iline),
    .dcu_ifu_iline_ready_o  (dcu_ifu_iline_ready),
    .dcu_ifu_iline_o        (dcu_ifu_iline),
    .axi_awvalid_o          (axi_awvalid_o),
    .axi_awready_i          (axi_awready_i),
    .axi_awid_o             (axi_awid_o),
    .axi_awaddr_o           (axi_awaddr_o),
    .axi_awlen_o            (axi_awlen_o),
    .axi_awsize_o           (axi_awsize_o),
    .axi_awburst_o          (axi_awburst_o),
    .axi_awlock_o           (axi_awlock_o),
    .axi_awcache_o          (axi_awcache_o),
    .axi_awprot_o           (axi_awprot_o),
    .axi_awsnoop_o          (axi_awsnoop_o),
    .axi_awdomain_o         (axi_awdomain_o),
    .axi_awbar_o            (axi_awbar_o),
    .axi_wvalid_o           (axi_wvalid_o),
    .axi_wready_i           (axi_wready_i),
    .axi_wdata_o            (axi_wdata_o),
    .axi_wstrb_o            (axi_wstrb_o),
    .axi_wlast_o            (axi_wlast_o),
    .axi_bvalid_i           (axi_bvalid_i),
    .axi_bready_o           (axi_bready_o),
    .axi_bid_i              (axi_bid_i),
    .axi_bresp_i            (axi_bresp_i),
    .axi_wack_o             (axi_wack_o),
    .axi_arvalid_o          (axi_arvalid_o),
    .axi_arready_i          (axi_arready_i),
    .axi_arid_o             (axi_arid_o),
    .axi_araddr_o           (axi_araddr_o),
    .axi_arlen_o            (axi_arlen_o),
    .axi_arsize_o           (axi_arsize_o),
    .axi_arburst_o          (axi_arburst_o),
    .axi_arlock_o           (axi_arlock_o),
    .axi_arcache_o          (axi_arcache_o),
    .axi_arprot_o           (axi_arprot_o),
    .axi_arsnoop_o          (axi_arsnoop_o),
    .axi_ardomain_o         (axi_ardomain_o),
    .axi_arbar_o            (axi_arbar_o),
    .axi_rvalid_i           (axi_rvalid_i),
    .axi_rready_o           (axi_rready_o),
    .axi_rid_i              (axi_rid_i),
    .axi_rdata_i            (axi_rdata_i),
    .axi_rresp_i            (axi_rresp_i),
    .axi_rlast_i            (axi_rlast_i),
    .axi_rack_o             (axi_rack_o),
    .ace_acvalid_i          (ace_acvalid_i),
    .ace_acready_o          (ace_acready_o),
    .ace_acaddr_i           (ace_acaddr_i),
    .ace_acsnoop_i          (ace_acsnoop_i),
    .ace_acprot_i           (ace_acprot_i),
    .ace_crvalid_o          (ace_crvalid_o),
    .ace_crready_i          (ace_crready_i),
    .ace_crresp_o           (ace_crresp_o),
    .ace_cdvalid_o          (ace_cdvalid_o),
    .ace_cdready_i          (ace_cdready_i),
    .ace_cddata_o           (ace_cddata_o),
    .ace_cdlast_o           (ace_cdlast_o),
    .dcu_gct_bus_err_o      (dcu_gct_bus_err)
  );

endmodule
