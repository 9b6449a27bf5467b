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
    int unsigned     errors;

    function new();
      loads_checked  = 0;
      stores_drained = 0;
      errors         = 0;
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

    // After a reset the committed stores not yet drained are gone
    function void reset_to(byte unsigned image[longint unsigned]);
      mem = image;
      drain_queue.delete();
    endfunction

  endclass

endpackage
