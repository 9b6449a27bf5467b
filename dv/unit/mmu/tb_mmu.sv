// Testbench of the memory management unit's first part: Bare translation and PMP.
module tb_mmu;

  import enc_pkg::*;

  // ==========================================================================
  // CLOCK AND RESET
  // ==========================================================================
  logic clk;
  logic rst_n;
  int   errors;
  int   checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  initial begin
    #2000000;
    $display("tb: watchdog");
    $display("TEST FAILED");
    $finish;
  end

  // ==========================================================================
  // DUT
  // ==========================================================================
  csr_state_t                     gct_csr;
  flush_t                         gct_flush;
  csr_bus_t                       csr_bus;
  xlen_t                          csr_rdata;
  sfence_t                        sfence;
  logic                           sfence_done;
  sfence_t                        ifu_sfence;
  tlb_req_t  [NUM_LS_PIPES-1:0]   req;
  tlb_resp_t [NUM_LS_PIPES-1:0]   resp;
  logic                           fill;
  walk_req_t                      walk_req;
  itlb_req_t                      itlb_req;
  itlb_fill_t                     itlb_fill;
  pmp_req_t                       fetch_pmp;
  logic                           fetch_fault;

  enc_mmu dut (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .gct_csr_i              (gct_csr),
    .gct_flush_i            (gct_flush),
    .gct_mmu_csr_i          (csr_bus),
    .mmu_gct_csr_rdata_o    (csr_rdata),
    .gct_mmu_sfence_i       (sfence),
    .mmu_gct_sfence_done_o  (sfence_done),
    .mmu_ifu_sfence_o       (ifu_sfence),
    .lsu_mmu_req_i          (req),
    .mmu_lsu_resp_o         (resp),
    .mmu_lsu_fill_o         (fill),
    .mmu_lsu_walk_req_o     (walk_req),
    .lsu_mmu_walk_ready_i   (1'b0),
    .lsu_mmu_walk_resp_i    ('0),
    .ifu_mmu_itlb_req_i     (itlb_req),
    .mmu_ifu_itlb_fill_o    (itlb_fill),
    .ifu_mmu_pmp_i          (fetch_pmp),
    .mmu_ifu_pmp_fault_o    (fetch_fault)
  );

  // ==========================================================================
  // REFERENCE PMP
  // ==========================================================================
  // Written from the privileged specification: entries are checked in
  // order, the first whose range holds the address decides, M mode passes
  // unlocked entries and any address that no entry matches.
  class pmp_ref;
    byte unsigned    cfg[16];
    longint unsigned addr[16];

    function new();
      foreach (cfg[i]) begin
        cfg[i]  = 0;
        addr[i] = 0;
      end
    endfunction

    function bit locked(int i);
      return cfg[i][7];
    endfunction

    function void write(int csr, longint unsigned value);
      if ((csr == 'h3a0) || (csr == 'h3a2)) begin
        int first;
        first = (csr == 'h3a0) ? 0 : 8;
        for (int k = 0; k < 8; k++) begin
          byte unsigned b;
          b = byte'(value >> (8 * k));
          if (!locked(first + k)) begin
            b = b & 8'h9f;
            if (!b[0]) begin
              b[1] = 1'b0;
            end
            cfg[first + k] = b;
          end
        end
      end else if ((csr >= 'h3b0) && (csr < 'h3c0)) begin
        int i;
        bit tor_above;
        i = csr - 'h3b0;
        tor_above = (i < 15) && locked(i + 1) && (cfg[i + 1][4:3] == 2'd1);
        if (!locked(i) && !tor_above) begin
          addr[i] = value & ((64'd1 << 54) - 1);
        end
      end
    endfunction

    function longint unsigned read(int csr);
      longint unsigned value;
      value = 0;
      if ((csr == 'h3a0) || (csr == 'h3a2)) begin
        int first;
        first = (csr == 'h3a0) ? 0 : 8;
        for (int k = 0; k < 8; k++) begin
          value |= longint'(cfg[first + k]) << (8 * k);
        end
      end else if ((csr >= 'h3b0) && (csr < 'h3c0)) begin
        value = addr[csr - 'h3b0];
      end
      return value;
    endfunction

    // Byte range [lo, hi) of entry i
    function bit in_range(int i, longint unsigned pa);
      longint unsigned lo;
      longint unsigned hi;
      case (cfg[i][4:3])
        2'd1: begin
          lo = (i == 0) ? 0 : (addr[i-1] << 2);
          hi = addr[i] << 2;
          return (pa >= lo) && (pa < hi);
        end
        2'd2: begin
          lo = addr[i] << 2;
          return (pa >= lo) && (pa < lo + 4);
        end
        2'd3: begin
          int ones;
          longint unsigned size;
          ones = 0;
          while ((ones < 54) && addr[i][ones]) begin
            ones++;
          end
          if (ones >= 53) begin
            return 1'b1;
          end
          size = 64'd8 << ones;
          lo   = (addr[i] << 2) & ~(size - 1);
          return (pa >= lo) && (pa < lo + size);
        end
        default: return 1'b0;
      endcase
    endfunction

    function bit allow(longint unsigned pa, int priv, int access);
      for (int i = 0; i < 16; i++) begin
        if (in_range(i, pa)) begin
          if ((priv == 3) && !locked(i)) begin
            return 1'b1;
          end
          return cfg[i][access];
        end
      end
      return priv == 3;
    endfunction
  endclass

  pmp_ref ref_pmp;

  // ==========================================================================
  // DRIVERS
  // ==========================================================================
  task automatic csr_write(int csr, longint unsigned value);
    @(posedge clk);
    csr_bus.we    <= 1'b1;
    csr_bus.addr  <= 12'(csr);
    csr_bus.wdata <= value;
    @(posedge clk);
    csr_bus.we    <= 1'b0;
    ref_pmp.write(csr, value);
  endtask

  task automatic csr_check(int csr);
    @(posedge clk);
    csr_bus.addr <= 12'(csr);
    @(negedge clk);
    if (csr_rdata != ref_pmp.read(csr)) begin
      errors++;
      $error("csr %03h reads %016h, expected %016h", csr, csr_rdata, ref_pmp.read(csr));
    end
    checks++;
  endtask

  task automatic set_mode(priv_e priv, logic [3:0] satp_mode);
    @(posedge clk);
    gct_csr.priv      <= priv;
    gct_csr.ls_priv   <= priv;
    gct_csr.satp_mode <= satp_mode;
    @(posedge clk);
  endtask

  // One access on a load pipe, checked in A2
  task automatic access(int pipe, longint unsigned vaddr, bit store, bit want_fault);
    @(posedge clk);
    req[pipe].valid <= 1'b1;
    req[pipe].vaddr <= vaddr;
    req[pipe].store <= store;
    @(posedge clk);
    req[pipe] <= '0;
    @(posedge clk);
    @(negedge clk);
    checks++;
    if (!resp[pipe].valid || (resp[pipe].exc.valid != want_fault)
        || (resp[pipe].paddr != vaddr[PADDR_W-1:0])
        || (resp[pipe].io != (vaddr[PADDR_W-1:0] < 48'h8000_0000))
        || (want_fault && (resp[pipe].exc.cause != (store ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS)))) begin
      errors++;
      $error("pipe %0d %s %016h: fault %0d, expected %0d", pipe, store ? "store" : "load", vaddr,
             resp[pipe].exc.valid, want_fault);
    end
  endtask

  function automatic bit ls_fault(longint unsigned vaddr, bit store);
    if (vaddr[63:48] != 0) begin
      return 1'b1;
    end
    if ((gct_csr.satp_mode != SATP_MODE_BARE) && (gct_csr.ls_priv != PRIV_M)) begin
      return 1'b1;
    end
    return !ref_pmp.allow(vaddr, int'(gct_csr.ls_priv), store ? 1 : 0);
  endfunction

  task automatic fetch(longint unsigned paddr);
    bit want;
    @(posedge clk);
    fetch_pmp.valid <= 1'b1;
    fetch_pmp.paddr <= paddr[PADDR_W-1:0];
    @(negedge clk);
    want = !ref_pmp.allow(paddr, int'(gct_csr.priv), 2) || (paddr < 64'h8000_0000);
    checks++;
    if (fetch_fault != want) begin
      errors++;
      $error("fetch %012h: fault %0d, expected %0d", paddr, fetch_fault, want);
    end
    @(posedge clk);
    fetch_pmp <= '0;
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  initial begin
    ref_pmp  = new();
    errors   = 0;
    checks   = 0;
    rst_n    = 1'b0;
    gct_csr  = '0;
    gct_csr.priv    = PRIV_M;
    gct_csr.ls_priv = PRIV_M;
    gct_flush = '0;
    csr_bus  = '0;
    sfence   = '0;
    req      = '0;
    itlb_req = '0;
    fetch_pmp = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Reset: every entry off, M passes, S fails
    access(0, 64'h8000_1000, 1'b0, 1'b0);
    access(1, 64'h0000_1000, 1'b1, 1'b0);
    set_mode(PRIV_S, SATP_MODE_BARE);
    access(0, 64'h8000_1000, 1'b0, 1'b1);
    fetch(64'h8000_0000);

    // TOR over the low 2 GiB plus 8 KiB, read only
    set_mode(PRIV_M, SATP_MODE_BARE);
    csr_write('h3b0, (64'h8000_2000) >> 2);
    csr_write('h3a0, 64'h09);
    set_mode(PRIV_S, SATP_MODE_BARE);
    access(0, 64'h8000_1ff8, 1'b0, 1'b0);
    access(1, 64'h8000_1ff8, 1'b1, 1'b1);
    access(0, 64'h8000_2000, 1'b0, 1'b1);

    // NA4 and NAPOT ahead of it
    set_mode(PRIV_M, SATP_MODE_BARE);
    csr_write('h3b1, (64'h8000_1000) >> 2);
    csr_write('h3b2, ((64'h8000_4000) >> 2) | 64'h1ff);   // NAPOT 4 KiB
    csr_write('h3a0, 64'h1f_17_09);
    set_mode(PRIV_U, SATP_MODE_BARE);
    access(0, 64'h8000_1000, 1'b1, 1'b1);                  // TOR entry 0 matches first
    access(0, 64'h8000_4ff8, 1'b1, 1'b0);
    access(1, 64'h8000_5000, 1'b0, 1'b1);
    fetch(64'h8000_4100);
    fetch(64'h0000_4100);

    // Lock: entry 3 TOR locked, no execute, binds M too
    set_mode(PRIV_M, SATP_MODE_BARE);
    csr_write('h3b3, (64'h9000_0000) >> 2);
    csr_write('h3a0, 64'h89_1f_17_09);
    access(0, 64'h8800_0000, 1'b1, 1'b1);
    access(0, 64'h8800_0000, 1'b0, 1'b0);
    fetch(64'h8800_0000);
    csr_write('h3b3, 64'h0);                             // ignored, locked
    csr_write('h3b2, 64'h0);                             // allowed, entry 3 is TOR but 2 is not locked
    csr_write('h3a0, 64'h00_00_00_00);                   // entry 3 keeps its lock
    for (int c = 0; c < 2; c++) begin
      csr_check('h3a0 + 2 * c);
    end
    for (int a = 0; a < 16; a++) begin
      csr_check('h3b0 + a);
    end

    // R=0 with W=1 keeps W clear
    csr_write('h3a2, 64'h0e);
    csr_check('h3a2);

    // Bare range and translated modes
    access(1, 64'h0001_0000_8000_0000, 1'b0, 1'b1);
    set_mode(PRIV_S, SATP_MODE_SV39);
    access(0, 64'h8800_0000, 1'b0, 1'b1);
    set_mode(PRIV_M, SATP_MODE_SV39);
    access(0, 64'h8000_0000, 1'b0, 1'b0);

    // SFENCE and ITLB fill in Bare mode
    set_mode(PRIV_S, SATP_MODE_BARE);
    @(posedge clk);
    sfence.valid <= 1'b1;
    itlb_req.valid <= 1'b1;
    itlb_req.vaddr <= 64'h8000_3456;
    @(posedge clk);
    sfence.valid <= 1'b0;
    itlb_req.valid <= 1'b0;
    @(negedge clk);
    checks++;
    if (!sfence_done || !itlb_fill.valid || itlb_fill.exc.valid
        || (itlb_fill.ppn != 36'h8_0003)) begin
      errors++;
      $error("sfence or ITLB fill wrong");
    end

    // Random entries and accesses against the reference
    for (int round = 0; round < 60; round++) begin
      rst_n <= 1'b0;
      ref_pmp = new();
      @(posedge clk);
      rst_n <= 1'b1;
      set_mode(PRIV_M, SATP_MODE_BARE);
      for (int e = 0; e < 16; e++) begin
        longint unsigned base;
        base = 64'h8000_0000 + ($urandom % 64) * 64'h100;
        csr_write('h3b0 + e, (base >> 2) | ($urandom % 2 ? 64'(($urandom % 32)) : 64'h0));
      end
      csr_write('h3a0, {$urandom, $urandom} & 64'h9f9f_9f9f_9f9f_9f9f & ~64'h8080_8080_0000_0000);
      csr_write('h3a2, {$urandom, $urandom} & 64'h1f1f_1f1f_1f1f_1f1f);
      for (int k = 0; k < 20; k++) begin
        longint unsigned va;
        priv_e           priv;
        bit              store;
        va    = 64'h8000_0000 + ($urandom % 64'h5000);
        va    = va & ~64'h7;
        priv  = ($urandom % 3 == 0) ? PRIV_M : (($urandom % 2) ? PRIV_S : PRIV_U);
        store = $urandom % 2;
        set_mode(priv, SATP_MODE_BARE);
        access(k % 2, va, store, ls_fault(va, store));
        fetch(va);
      end
    end

    $display("tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
