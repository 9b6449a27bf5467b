// Transaction-level model of the load-store unit's visible results.
package lsu_model_pkg;

  // A committed store as it must leave the SQ
  typedef struct {
    longint unsigned addr;
    int unsigned     size;
    longint unsigned data;
  } store_txn_t;

  class lsu_model;

    // ARCHITECTURAL MEMORY
    // Bytes not yet written read as the backing pattern.
    byte unsigned    mem[longint unsigned];
    store_txn_t      drain_queue[$];
    int unsigned     loads_checked;
    int unsigned     stores_drained;
    int unsigned     stores_discarded;
    int unsigned     errors;

    // LR reservation and atomics
    bit              reserved;
    longint unsigned reserved_addr;
    int unsigned     atomics_checked;

    // Contexts expected at each address
    enc_pkg::acc_ctx_t contexts [longint unsigned][$];
    int unsigned       contexts_checked;
    int unsigned       hyp_contexts_checked;

    function new();
      loads_checked   = 0;
      stores_drained  = 0;
      stores_discarded = 0;
      errors          = 0;
      reserved        = 1'b0;
      atomics_checked = 0;
      contexts_checked = 0;
      hyp_contexts_checked = 0;
    endfunction

    static function byte unsigned backing(longint unsigned addr);
      return byte'((addr * 8'h3b) ^ (addr >> 8) ^ 8'ha5);
    endfunction

    function byte unsigned read_byte(longint unsigned addr);
      if (mem.exists(addr)) begin
        return mem[addr];
      end
      return backing(addr);
    endfunction

    // Value a load must return: every byte from the youngest older store,
    // else memory. Stores reach this model in program order at commit, so
    // the youngest older store's byte is the one last written here.
    function longint unsigned load_value(longint unsigned addr, int unsigned size,
                                         bit sign, bit is_fp);
      longint unsigned value;
      int unsigned     bytes;
      bytes = 1 << size;
      value = 0;
      for (int b = 0; b < bytes; b++) begin
        value |= longint'(read_byte(addr + b)) << (8 * b);
      end
      if (bytes < 8) begin
        if (is_fp && (bytes == 4)) begin
          value |= 64'hffff_ffff_0000_0000;
        end else if (sign && value[8*bytes-1]) begin
          value |= ~((64'd1 << (8 * bytes)) - 1);
        end
      end
      return value;
    endfunction

    function void commit_store(longint unsigned addr, int unsigned size, longint unsigned data);
      store_txn_t txn;
      for (int b = 0; b < (1 << size); b++) begin
        mem[addr + b] = byte'(data >> (8 * b));
      end
      txn.addr = addr;
      txn.size = size;
      txn.data = data;
      drain_queue.push_back(txn);
    endfunction

    // The oldest committed store leaves without a drain when its ownership
    // request ends with a bus error. Its bytes stay in the model, so a test
    // of it reads nothing back from the line.
    function void discard_head(longint unsigned line, int unsigned line_off);
      if (drain_queue.size() == 0) begin
        errors++;
        $error("model: store of line %0h discarded with no committed store", line << line_off);
        return;
      end
      if ((drain_queue[0].addr >> line_off) != line) begin
        errors++;
        $error("model: store of line %0h discarded while the oldest store is to %0h",
               line << line_off, drain_queue[0].addr);
      end
      void'(drain_queue.pop_front());
      stores_discarded++;
    endfunction

    // An I/O store writes at commit and never drains
    function void commit_uncached(longint unsigned addr, int unsigned size,
                                  longint unsigned data);
      for (int b = 0; b < (1 << size); b++) begin
        mem[addr + b] = byte'(data >> (8 * b));
      end
    endfunction

    function bit check_load(longint unsigned addr, int unsigned size, bit sign, bit is_fp,
                            longint unsigned got);
      longint unsigned want;
      want = load_value(addr, size, sign, is_fp);
      loads_checked++;
      if (want != got) begin
        errors++;
        $error("model: load %0h size %0d returned %016h, expected %016h", addr, 1 << size,
               got, want);
        return 0;
      end
      return 1;
    endfunction

    // A drained doubleword must be the oldest committed store not yet drained
    function void check_drain(longint unsigned dw_addr, byte unsigned mask, longint unsigned data);
      store_txn_t      txn;
      byte unsigned    want_mask;
      longint unsigned want_data;
      if (drain_queue.size() == 0) begin
        errors++;
        $error("model: drain to %0h with no committed store", dw_addr);
        return;
      end
      txn       = drain_queue.pop_front();
      want_mask = byte'(((1 << (1 << txn.size)) - 1) << txn.addr[2:0]);
      want_data = txn.data << (8 * txn.addr[2:0]);
      stores_drained++;
      if ((dw_addr != {txn.addr[63:3], 3'b000}) || (mask != want_mask)) begin
        errors++;
        $error("model: drain %0h mask %02h, expected %0h mask %02h", dw_addr, mask,
               {txn.addr[63:3], 3'b000}, want_mask);
        return;
      end
      for (int b = 0; b < 8; b++) begin
        if (mask[b] && (byte'(data >> (8 * b)) != byte'(want_data >> (8 * b)))) begin
          errors++;
          $error("model: drain %0h byte %0d data %016h, expected %016h", dw_addr, b, data,
                 want_data);
          return;
        end
      end
    endfunction

    // LR RESERVATION AND ATOMICS
    // One reservation on the LR's address; an SC and a trap clear it.
    function void reserve(longint unsigned addr);
      reserved      = 1'b1;
      reserved_addr = addr;
    endfunction

    function void clear_reservation();
      reserved = 1'b0;
    endfunction

    // Checks rd of an SC or AMO in program order and writes its new value
    function bit commit_atomic(enc_pkg::mem_op_e op, longint unsigned addr, int unsigned size,
                               longint unsigned operand, longint unsigned got);
      longint unsigned old;
      longint unsigned want;
      longint unsigned value;
      longint signed   old_signed;
      longint signed   operand_signed;
      longint unsigned old_unsigned;
      longint unsigned operand_unsigned;
      bit              writes;
      int unsigned     bits;
      bits             = 8 << size;
      old              = load_value(addr, size, 1'b1, 1'b0);
      old_unsigned     = load_value(addr, size, 1'b0, 1'b0);
      operand_unsigned = (bits == 64) ? operand : (operand & ((64'd1 << bits) - 1));
      operand_signed   = (bits == 64) ? operand
                         : longint'({{32{operand[31]}}, operand[31:0]});
      old_signed       = old;
      writes           = 1'b1;
      want             = old;
      case (op)
        enc_pkg::MEM_SC: begin
          writes = reserved && (reserved_addr == addr);
          want   = writes ? 0 : 1;
          value  = operand;
          reserved = 1'b0;
        end
        enc_pkg::MEM_AMOSWAP: value = operand;
        enc_pkg::MEM_AMOADD:  value = old + operand;
        enc_pkg::MEM_AMOXOR:  value = old ^ operand;
        enc_pkg::MEM_AMOAND:  value = old & operand;
        enc_pkg::MEM_AMOOR:   value = old | operand;
        enc_pkg::MEM_AMOMIN:  value = (old_signed < operand_signed) ? old : operand;
        enc_pkg::MEM_AMOMAX:  value = (old_signed < operand_signed) ? operand : old;
        enc_pkg::MEM_AMOMINU: value = (old_unsigned < operand_unsigned) ? old : operand;
        enc_pkg::MEM_AMOMAXU: value = (old_unsigned < operand_unsigned) ? operand : old;
        default: begin
          writes = 1'b0;
          value  = 0;
        end
      endcase
      if (writes) begin
        for (int b = 0; b < (1 << size); b++) begin
          mem[addr + b] = byte'(value >> (8 * b));
        end
      end
      atomics_checked++;
      if (got != want) begin
        errors++;
        $error("model: atomic op %0d at %0h size %0d returned %016h, expected %016h", op, addr,
               1 << size, got, want);
        return 0;
      end
      return 1;
    endfunction

    // ACCESS CONTEXT
    // An ordinary load or store translates in the load-store mode of the CSR
    // state, and an HLV, HLVX or HSV as V=1 at hstatus.SPVP. Ops that share
    // an address may carry other marks, so every context expected for an
    // address since the last change of the CSR state is allowed there.
    static function enc_pkg::acc_ctx_t access_context(enc_pkg::csr_state_t csr, logic [2:0] rm,
                                                      bit is_load);
      enc_pkg::acc_ctx_t ctx;
      if (rm[enc_pkg::RM_HYP]) begin
        ctx.virt = 1'b1;
        ctx.priv = csr.spvp ? enc_pkg::PRIV_S : enc_pkg::PRIV_U;
        ctx.hlvx = is_load && rm[enc_pkg::RM_HLVX];
      end else begin
        ctx.virt = csr.ls_virt;
        ctx.priv = csr.ls_priv;
        ctx.hlvx = 1'b0;
      end
      return ctx;
    endfunction

    function void expect_context(longint unsigned addr, enc_pkg::acc_ctx_t ctx);
      if (!contexts.exists(addr)) begin
        contexts[addr].push_back(ctx);
        return;
      end
      foreach (contexts[addr][i]) begin
        if (contexts[addr][i] == ctx) begin
          return;
        end
      end
      contexts[addr].push_back(ctx);
    endfunction

    function void forget_contexts();
      contexts.delete();
    endfunction

    // The context of a request to the MMU
    function bit check_context(enc_pkg::tlb_req_t req);
      if (!contexts.exists(64'(req.vaddr))) begin
        errors++;
        $error("model: %s of %0h sent to the MMU with no op at that address",
               req.store ? "store" : "load", req.vaddr);
        return 0;
      end
      contexts_checked++;
      foreach (contexts[64'(req.vaddr)][i]) begin
        if (contexts[64'(req.vaddr)][i] == req.ctx) begin
          if (req.ctx.virt) begin
            hyp_contexts_checked++;
          end
          return 1;
        end
      end
      errors++;
      $error("model: %s of %0h sent to the MMU with virt %0d priv %0d hlvx %0d, expected virt %0d priv %0d hlvx %0d",
             req.store ? "store" : "load", req.vaddr, req.ctx.virt, req.ctx.priv, req.ctx.hlvx,
             contexts[64'(req.vaddr)][0].virt, contexts[64'(req.vaddr)][0].priv,
             contexts[64'(req.vaddr)][0].hlvx);
      return 0;
    endfunction

    // After a reset the committed stores not yet drained are gone
    function void reset_to(byte unsigned image[longint unsigned]);
      mem = image;
      drain_queue.delete();
    endfunction

  endclass

endpackage
