// Testbench of the ITLB with guest fetch: kinds, VMIDs, guest-page faults, fences and pieces.
module tb_ifu_itlb_guest;

  import enc_pkg::*;

  logic clk;
  logic rst_n;
  int   errors;
  int   checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // DUT
  // ==========================================================================
  csr_state_t       csr;
  vaddr_t           pc;
  logic             translate;
  logic             known;
  logic [PPN_W-1:0] ppn;
  logic             fault;
  exc_cause_e       cause;
  hyp_trap_t        htrap;
  logic             want;
  logic             clear;
  itlb_req_t        req;
  itlb_fill_t       fill;
  sfence_t          sfence;

  enc_ifu_itlb dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .gct_csr_i          (csr),
    .pc_i               (pc),
    .translate_o        (translate),
    .known_o            (known),
    .ppn_o              (ppn),
    .fault_o            (fault),
    .no_exec_o          (),
    .cause_o            (cause),
    .htrap_o            (htrap),
    .want_i             (want),
    .clear_i            (clear),
    .ifu_mmu_itlb_req_o (req),
    .mmu_ifu_itlb_fill_i(fill),
    .mmu_ifu_sfence_i   (sfence)
  );

  // ==========================================================================
  // DRIVERS
  // ==========================================================================
  task automatic expect_lookup(vaddr_t va, bit want_known, bit want_fault,
                               longint unsigned want_ppn, string what);
    @(negedge clk);
    pc   = va;
    want = 1'b1;
    #1;
    checks++;
    if ((known != want_known) || (known && (fault != want_fault))
        || (known && !fault && (ppn != PPN_W'(want_ppn))) || (req.valid != !want_known)) begin
      errors++;
      $error("%s: va %016h known %0d fault %0d ppn %09h, expected known %0d fault %0d ppn %09h",
             what, va, known, fault, ppn, want_known, want_fault, want_ppn);
    end
    want = 1'b0;
  endtask

  task automatic expect_fault(vaddr_t va, exc_cause_e want_cause, bit want_pte_read,
                              longint unsigned want_gpa_shift, string what);
    @(negedge clk);
    pc = va;
    #1;
    checks++;
    if (!known || !fault || (cause != want_cause) || (htrap.gva != csr.virt)
        || (htrap.pte_read != want_pte_read) || (htrap.gpa_shift != want_gpa_shift)) begin
      errors++;
      $error("%s: va %016h known %0d fault %0d cause %0d gva %0d pte_read %0d gpa_shift %016h",
             what, va, known, fault, cause, htrap.gva, htrap.pte_read, htrap.gpa_shift);
    end
  endtask

  task automatic give(vaddr_t va, longint unsigned pa, page_size_e size, bit virt, int vmid,
                      int asid, bit g, bit piece);
    @(negedge clk);
    fill       = '0;
    fill.valid = 1'b1;
    fill.vaddr = va;
    fill.ppn   = PPN_W'(pa >> 12);
    fill.size  = size;
    fill.r     = 1'b1;
    fill.x     = 1'b1;
    fill.u     = 1'b0;
    fill.g     = g;
    fill.asid  = ASID_W'(asid);
    fill.virt  = virt;
    fill.vmid  = VMID_W'(vmid);
    fill.piece = piece;
    @(negedge clk);
    fill = '0;
  endtask

  task automatic fence(sfence_kind_e kind, bit has_addr, vaddr_t va, bit has_asid, int asid,
                       bit has_vmid, int vmid);
    @(negedge clk);
    sfence          = '0;
    sfence.valid    = 1'b1;
    sfence.kind     = kind;
    sfence.has_addr = has_addr;
    sfence.vaddr    = va;
    sfence.has_asid = has_asid;
    sfence.asid     = ASID_W'(asid);
    sfence.has_vmid = has_vmid;
    sfence.vmid     = VMID_W'(vmid);
    @(negedge clk);
    sfence = '0;
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    errors = 0;
    checks = 0;
    rst_n  = 1'b0;
    csr    = '0;
    pc     = '0;
    want   = 1'b0;
    clear  = 1'b0;
    fill   = '0;
    sfence = '0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;

    csr.priv       = PRIV_S;
    csr.satp_mode  = SATP_MODE_SV39;
    csr.satp_asid  = 16'd1;
    csr.vsatp_mode = SATP_MODE_SV39;
    csr.vsatp_asid = 16'd2;
    csr.hgatp_mode = HGATP_MODE_SV39X4;
    csr.hgatp_vmid = 14'd5;

    // Host and guest entries for the same address
    give(64'h0000_0000_1000_0000, 64'h8100_0000, PAGE_4K, 0, 0, 1, 0, 0);
    give(64'h0000_0000_1000_0000, 64'h8200_0000, PAGE_4K, 1, 5, 2, 0, 0);
    expect_lookup(64'h0000_0000_1000_0040, 1, 0, 64'h81000, "host entry in HS");
    csr.virt = 1'b1;
    expect_lookup(64'h0000_0000_1000_0040, 1, 0, 64'h82000, "guest entry in VS");
    csr.hgatp_vmid = 14'd6;
    expect_lookup(64'h0000_0000_1000_0040, 0, 0, 0, "guest entry of another VMID");
    csr.hgatp_vmid = 14'd5;
    csr.vsatp_asid = 16'd3;
    expect_lookup(64'h0000_0000_1000_0040, 0, 0, 0, "guest entry of another ASID");
    csr.vsatp_asid = 16'd2;

    // Translation in V=1 whatever the privilege register says about satp
    csr.satp_mode = SATP_MODE_BARE;
    expect_lookup(64'h0000_0000_1000_0040, 1, 0, 64'h82000, "guest with satp Bare");
    csr.satp_mode = SATP_MODE_SV39;

    // VS-stage canonical form, then vsatp Bare with the G-stage width
    expect_fault(64'h0000_0040_0000_0000, EXC_INSTR_PAGE, 0, 0, "VS stage not canonical");
    csr.vsatp_mode = SATP_MODE_BARE;
    expect_fault(64'h0000_0200_0000_0000, EXC_INSTR_GUEST_PAGE, 0, 64'h0000_0080_0000_0000,
                 "guest physical address past Sv39x4");
    expect_lookup(64'h0000_01ff_0000_0000, 0, 0, 0, "guest physical address within Sv39x4");
    csr.hgatp_mode = HGATP_MODE_SV48X4;
    expect_lookup(64'h0000_0200_0000_0000, 0, 0, 0, "guest physical address within Sv48x4");
    expect_fault(64'h0004_0000_0000_0000, EXC_INSTR_GUEST_PAGE, 0, 64'h0001_0000_0000_0000,
                 "guest physical address past Sv48x4");
    give(64'h0003_ff00_0000_1000, 64'h8300_1000, PAGE_4K, 1, 5, 2, 0, 0);
    expect_lookup(64'h0003_ff00_0000_1010, 1, 0, 64'h83001, "50-bit guest address");
    csr.priv = PRIV_U;
    expect_lookup(64'h0003_ff00_0000_1010, 1, 0, 64'h83001, "no VS stage, from VU");
    csr.priv = PRIV_S;

    // Both stages Bare: no translation
    csr.hgatp_mode = 4'd0;
    checks++;
    pc = 64'h8000_0000;
    #1;
    if (translate) begin
      errors++;
      $error("translated with both stages Bare");
    end
    csr.hgatp_mode = HGATP_MODE_SV39X4;
    csr.vsatp_mode = SATP_MODE_SV39;

    // A guest-page fault of the walk waits with its trap values
    @(negedge clk);
    fill                 = '0;
    fill.valid           = 1'b1;
    fill.vaddr           = 64'h0000_0000_2000_0000;
    fill.asid            = 16'd2;
    fill.virt            = 1'b1;
    fill.vmid            = 14'd5;
    fill.exc.valid       = 1'b1;
    fill.exc.cause       = EXC_INSTR_GUEST_PAGE;
    fill.htrap.gva       = 1'b1;
    fill.htrap.pte_read  = 1'b1;
    fill.htrap.gpa_shift = 64'h0000_0000_0123_4000;
    @(negedge clk);
    fill = '0;
    expect_fault(64'h0000_0000_2000_0010, EXC_INSTR_GUEST_PAGE, 1, 64'h0000_0000_0123_4000,
                 "recorded guest-page fault");
    csr.virt = 1'b0;
    expect_lookup(64'h0000_0000_2000_0010, 0, 0, 0, "the guest record is not the host's");
    csr.virt = 1'b1;

    // Guest fence by address: the page named and every guest piece
    give(64'h0000_0000_4000_0000, 64'h9000_0000, PAGE_2M, 1, 5, 2, 0, 1);
    give(64'h0000_0000_5000_3000, 64'h9100_3000, PAGE_4K, 1, 5, 2, 0, 1);
    give(64'h0000_0000_6000_0000, 64'h9200_0000, PAGE_4K, 1, 5, 2, 0, 0);
    give(64'h0000_0000_7000_0000, 64'h9300_0000, PAGE_4K, 0, 0, 1, 0, 1);
    fence(SFENCE_GUEST, 1, 64'h0000_0000_1000_0000, 0, 0, 1, 5);
    expect_lookup(64'h0000_0000_1000_0040, 0, 0, 0, "guest page fenced");
    expect_lookup(64'h0000_0000_4000_0040, 0, 0, 0, "2 MiB guest piece fenced");
    expect_lookup(64'h0000_0000_5000_3040, 0, 0, 0, "4 KiB guest piece fenced");
    expect_lookup(64'h0000_0000_6000_0040, 1, 0, 64'h92000, "guest page kept");
    csr.virt = 1'b0;
    expect_lookup(64'h0000_0000_1000_0040, 1, 0, 64'h81000, "host page kept");
    expect_lookup(64'h0000_0000_7000_0040, 1, 0, 64'h93000, "host piece kept");

    // Host fence by address clears the host pieces only
    fence(SFENCE_HOST, 1, 64'h0000_0000_1234_5000, 0, 0, 0, 0);
    expect_lookup(64'h0000_0000_7000_0040, 0, 0, 0, "host piece fenced");
    expect_lookup(64'h0000_0000_1000_0040, 1, 0, 64'h81000, "host page of another address kept");
    csr.virt = 1'b1;
    expect_lookup(64'h0000_0000_6000_0040, 1, 0, 64'h92000, "guest page kept by a host fence");

    // G-stage fences: one VMID, then every VMID
    give(64'h0000_0000_6000_0000, 64'ha200_0000, PAGE_4K, 1, 9, 2, 1, 0);
    fence(SFENCE_GSTAGE, 1, 64'h0000_0000_6000_0000, 0, 0, 1, 5);
    expect_lookup(64'h0000_0000_6000_0040, 0, 0, 0, "page of the VMID fenced");
    csr.hgatp_vmid = 14'd9;
    expect_lookup(64'h0000_0000_6000_0040, 1, 0, 64'ha2000, "page of another VMID kept");
    fence(SFENCE_GSTAGE, 0, 0, 0, 0, 0, 0);
    expect_lookup(64'h0000_0000_6000_0040, 0, 0, 0, "page of every VMID fenced");
    csr.virt = 1'b0;
    expect_lookup(64'h0000_0000_1000_0040, 1, 0, 64'h81000, "host page kept by a G-stage fence");

    // A VU walk's fault that lands after a restart into VS is dropped
    csr.virt       = 1'b1;
    csr.priv       = PRIV_U;
    csr.vsatp_asid = 16'd2;
    expect_lookup(64'h0000_0000_8020_02c0, 0, 0, 0, "VU fetch misses");
    want = 1'b1;
    @(negedge clk);
    want     = 1'b0;
    clear    = 1'b1;
    csr.priv = PRIV_S;
    @(negedge clk);
    clear          = 1'b0;
    fill           = '0;
    fill.valid     = 1'b1;
    fill.vaddr     = 64'h0000_0000_8020_02c0;
    fill.asid      = 16'd2;
    fill.virt      = 1'b1;
    fill.vmid      = 14'd9;
    fill.exc.valid = 1'b1;
    fill.exc.cause = EXC_INSTR_PAGE;
    @(negedge clk);
    fill = '0;
    expect_lookup(64'h0000_0000_8020_04c8, 0, 0, 0, "VU fault not kept for VS");

    // A record made in VS does not answer VU, even in the restart cycle
    @(negedge clk);
    fill           = '0;
    fill.valid     = 1'b1;
    fill.vaddr     = 64'h0000_0000_8030_0000;
    fill.asid      = 16'd2;
    fill.virt      = 1'b1;
    fill.vmid      = 14'd9;
    fill.exc.valid = 1'b1;
    fill.exc.cause = EXC_INSTR_PAGE;
    @(negedge clk);
    fill = '0;
    expect_fault(64'h0000_0000_8030_0010, EXC_INSTR_PAGE, 0, 64'h4, "VS record answers VS");
    @(negedge clk);
    clear    = 1'b1;
    csr.priv = PRIV_U;
    pc       = 64'h0000_0000_8030_0010;
    #1;
    checks++;
    if (known) begin
      errors++;
      $error("VS record answered a VU fetch");
    end
    @(negedge clk);
    clear = 1'b0;

    $display("tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
