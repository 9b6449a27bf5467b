// LR, SC, AMO and I/O accesses, performed one at a time at the head of the completion table.
module enc_lsu_head
  import enc_pkg::*;
  import enc_lsu_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,

  // COMPLETION TABLE
  input  gct_tag_t            gct_head_i,
  // verilator lint_off UNUSEDSIGNAL
  // Only the valid bits and the flush kind are read
  input  flush_t              gct_flush_i,
  input  complete_t           gct_complete_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic                side_effect_o,

  // QUEUE ENTRIES
  input  head_entry_t         lq_entry_i,
  input  head_entry_t         sq_entry_i,
  input  logic                sq_drained_i,

  // D-CACHE CHANNELS
  output io_req_t             io_o,
  input  logic                io_ready_i,
  input  io_resp_t            io_resp_i,
  output atomic_req_t         atomic_o,
  input  logic                atomic_ready_i,
  input  atomic_resp_t        atomic_resp_i,

  // RESULT THROUGH PIPE 0
  output recycle_t            recycle_o,
  output logic                lq_hold_o,
  output ls_op_t              recycle_op_o,
  output vaddr_t              recycle_vaddr_o,
  output xlen_t               result_o,
  output exc_t                exc_o
);

  // ==========================================================================
  // STATE
  // ==========================================================================
  typedef enum logic [3:0] {
    HEAD_IDLE,
    HEAD_REQUEST,           // first request up until ready
    HEAD_RESPONSE,
    HEAD_COMPUTE,           // AMO: new value from the old one
    HEAD_WRITE,             // AMO: write request up until ready
    HEAD_WRITE_RESPONSE,
    HEAD_RESULT,            // keep the LQ off pipe 0 for the next cycle
    HEAD_ANNOUNCE,          // announce the result on pipe 0
    HEAD_DONE               // wait for the group to complete
  } head_state_e;

  head_state_e  state_q;
  head_state_e  state_d;
  // verilator lint_off UNUSEDSIGNAL
  // The valid bit stays with the state
  head_entry_t  entry_q;
  // verilator lint_on UNUSEDSIGNAL
  logic         from_lq_q;
  logic         flushed_q;         // flushed after the access went out
  logic         clear_q;           // reservation clear owed after a trap
  logic         lr_valid_q;        // address of the last LR, until an SC or a trap
  paddr_t       lr_addr_q;
  logic         sc_match_q;        // the SC names the LR's exact address
  logic         side_effect_q;
  xlen_t        result_q;
  xlen_t        write_data_q;
  exc_t         exc_q;
  logic         inject_rf_q;
  logic         inject_a0_q;

  // ==========================================================================
  // OP CLASS
  // ==========================================================================
  logic is_lr;
  logic is_sc;
  logic is_io;
  logic is_amo;

  assign is_lr  = from_lq_q && (entry_q.op == op_t'(MEM_LR));
  assign is_io  = (entry_q.op == op_t'(MEM_LOAD)) || (entry_q.op == op_t'(MEM_STORE));
  assign is_sc  = !from_lq_q && (entry_q.op == op_t'(MEM_SC));
  assign is_amo = !from_lq_q && !is_io && !is_sc;

  // ==========================================================================
  // ENTRY SELECT
  // ==========================================================================
  logic take_lq;
  logic take_sq;
  logic take;

  // A load waits for every committed store to drain; a store-side entry is
  // the SQ head, so the stores before it have drained already
  assign take_lq = lq_entry_i.valid && (lq_entry_i.gct == gct_head_i) && sq_drained_i;
  assign take_sq = sq_entry_i.valid && (sq_entry_i.gct == gct_head_i);
  assign take    = (state_q == HEAD_IDLE) && !clear_q && !gct_flush_i.valid
                   && (take_lq || take_sq);

  // ==========================================================================
  // RESULTS
  // ==========================================================================
  function automatic xlen_t extend(xlen_t data, mem_size_e size, logic sign);
    unique case (size)
      SIZE_B:  return {{(XLEN - 8){sign && data[7]}}, data[7:0]};
      SIZE_H:  return {{(XLEN - 16){sign && data[15]}}, data[15:0]};
      SIZE_W:  return {{(XLEN - 32){sign && data[31]}}, data[31:0]};
      default: return data;
    endcase
  endfunction

  // The old value is held sign-extended; unsigned word compares use the
  // zero-extended halves
  function automatic xlen_t amo_value(op_t op, mem_size_e size, xlen_t old, xlen_t operand);
    xlen_t signed_old;
    xlen_t signed_operand;
    xlen_t unsigned_old;
    xlen_t unsigned_operand;
    logic  less_signed;
    logic  less_unsigned;
    signed_old       = extend(old, size, 1'b1);
    signed_operand   = extend(operand, size, 1'b1);
    unsigned_old     = extend(old, size, 1'b0);
    unsigned_operand = extend(operand, size, 1'b0);
    less_signed      = $signed(signed_old) < $signed(signed_operand);
    less_unsigned    = unsigned_old < unsigned_operand;
    unique case (mem_op_e'(op))
      MEM_AMOADD:  return old + operand;
      MEM_AMOXOR:  return old ^ operand;
      MEM_AMOAND:  return old & operand;
      MEM_AMOOR:   return old | operand;
      MEM_AMOMIN:  return less_signed ? old : operand;
      MEM_AMOMAX:  return less_signed ? operand : old;
      MEM_AMOMINU: return less_unsigned ? old : operand;
      MEM_AMOMAXU: return less_unsigned ? operand : old;
      default:     return operand;
    endcase
  endfunction

  exc_t access_fault;

  assign access_fault = '{valid: 1'b1, cause: from_lq_q ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS};

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  logic request_accepted;
  logic write_accepted;
  logic clear_accepted;
  logic response;

  assign request_accepted = (state_q == HEAD_REQUEST) && !gct_flush_i.valid
                            && (is_io ? io_ready_i : atomic_ready_i);
  assign write_accepted   = (state_q == HEAD_WRITE) && atomic_ready_i;
  assign clear_accepted   = (state_q == HEAD_IDLE) && clear_q && atomic_ready_i;
  assign response         = is_io ? io_resp_i.valid : atomic_resp_i.valid;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      HEAD_IDLE: begin
        if (take) begin
          state_d = HEAD_REQUEST;
        end
      end
      HEAD_REQUEST: begin
        if (gct_flush_i.valid) begin
          state_d = HEAD_IDLE;
        end else if (request_accepted) begin
          state_d = HEAD_RESPONSE;
        end
      end
      HEAD_RESPONSE: begin
        if (response) begin
          state_d = (is_amo && !atomic_resp_i.err) ? HEAD_COMPUTE : HEAD_RESULT;
        end
      end
      HEAD_COMPUTE: begin
        state_d = HEAD_WRITE;
      end
      HEAD_WRITE: begin
        if (write_accepted) begin
          state_d = HEAD_WRITE_RESPONSE;
        end
      end
      HEAD_WRITE_RESPONSE: begin
        if (atomic_resp_i.valid) begin
          state_d = HEAD_RESULT;
        end
      end
      HEAD_RESULT: begin
        state_d = (flushed_q || gct_flush_i.valid) ? HEAD_IDLE : HEAD_ANNOUNCE;
      end
      HEAD_ANNOUNCE: begin
        state_d = gct_flush_i.valid ? HEAD_IDLE : HEAD_DONE;
      end
      default: begin
        if (gct_complete_i.valid || gct_flush_i.valid) begin
          state_d = HEAD_IDLE;
        end
      end
    endcase
  end

  // An SC to another address than its LR's fails here without asking the
  // D-cache, whose reservation covers the whole line. It still ends the
  // reservation with ATOM_CLEAR.
  logic sc_take;

  assign sc_take = take && !take_lq && (sq_entry_i.op == op_t'(MEM_SC));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lr_valid_q <= 1'b0;
      lr_addr_q  <= '0;
      sc_match_q <= 1'b0;
    end else begin
      if (sc_take) begin
        sc_match_q <= lr_valid_q && (lr_addr_q == sq_entry_i.paddr);
      end

      if (gct_flush_i.valid && (gct_flush_i.kind inside {FLUSH_TRAP, FLUSH_XRET})) begin
        lr_valid_q <= 1'b0;
      end else if (sc_take) begin
        lr_valid_q <= 1'b0;
      end else if (take && take_lq && (lq_entry_i.op == op_t'(MEM_LR))) begin
        lr_valid_q <= 1'b1;
        lr_addr_q  <= lq_entry_i.paddr;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= HEAD_IDLE;
      from_lq_q     <= 1'b0;
      flushed_q     <= 1'b0;
      clear_q       <= 1'b0;
      side_effect_q <= 1'b0;
      exc_q         <= '0;
    end else begin
      state_q <= state_d;

      if (take) begin
        from_lq_q <= take_lq;
        flushed_q <= 1'b0;
        exc_q     <= '0;
      end else if (gct_flush_i.valid && (state_q != HEAD_IDLE)) begin
        flushed_q <= 1'b1;
      end

      if ((state_q == HEAD_RESPONSE) && response
          && (is_io ? io_resp_i.err : atomic_resp_i.err)) begin
        exc_q <= access_fault;
      end
      if ((state_q == HEAD_WRITE_RESPONSE) && atomic_resp_i.valid && atomic_resp_i.err) begin
        exc_q <= access_fault;
      end

      // An SC after a trap or a return must fail
      if (gct_flush_i.valid && (gct_flush_i.kind inside {FLUSH_TRAP, FLUSH_XRET})) begin
        clear_q <= 1'b1;
      end else if (clear_accepted) begin
        clear_q <= 1'b0;
      end

      // Raised when the op is taken, a cycle before its request can be
      // accepted, so the GCT cannot start an interrupt flush that meets an
      // access already sent. A completion beside the take is the group
      // before.
      if (gct_flush_i.valid) begin
        side_effect_q <= 1'b0;
      end else if (take) begin
        side_effect_q <= 1'b1;
      end else if (gct_complete_i.valid) begin
        side_effect_q <= 1'b0;
      end
    end
  end

  // Captured entry and data
  always_ff @(posedge clk_i) begin
    if (take) begin
      entry_q <= take_lq ? lq_entry_i : sq_entry_i;
    end
    if ((state_q == HEAD_RESPONSE) && response) begin
      unique case (1'b1)
        is_io:   result_q <= extend(io_resp_i.data, entry_q.size, entry_q.sign);
        is_sc:   result_q <= XLEN'(atomic_resp_i.sc_fail || !sc_match_q);
        default: result_q <= extend(atomic_resp_i.data, entry_q.size, 1'b1);
      endcase
    end
    if (state_q == HEAD_COMPUTE) begin
      write_data_q <= amo_value(entry_q.op, entry_q.size, result_q, entry_q.data);
    end
  end

  assign side_effect_o = side_effect_q;
  assign result_o      = result_q;
  assign exc_o         = exc_q;

  // ==========================================================================
  // D-CACHE REQUESTS
  // ==========================================================================
  always_comb begin
    io_o       = '0;
    io_o.valid = (state_q == HEAD_REQUEST) && is_io && !gct_flush_i.valid;
    io_o.write = !from_lq_q;
    io_o.paddr = entry_q.paddr;
    io_o.size  = entry_q.size;
    io_o.data  = entry_q.data;

    atomic_o       = '0;
    atomic_o.paddr = entry_q.paddr;
    atomic_o.size  = entry_q.size;
    atomic_o.data  = entry_q.data;
    if ((state_q == HEAD_IDLE) && clear_q) begin
      atomic_o.valid = 1'b1;
      atomic_o.op    = ATOM_CLEAR;
    end else if ((state_q == HEAD_REQUEST) && !is_io && !gct_flush_i.valid) begin
      atomic_o.valid = 1'b1;
      atomic_o.op    = is_lr ? ATOM_LR : (is_sc ? (sc_match_q ? ATOM_SC : ATOM_CLEAR) : ATOM_LOCK);
    end else if (state_q == HEAD_WRITE) begin
      atomic_o.valid = 1'b1;
      atomic_o.op    = ATOM_WRITE;
      atomic_o.data  = write_data_q;
    end
  end

  // ==========================================================================
  // RESULT INJECTION
  // ==========================================================================
  // Announced in IS like a recycled load, so the ISU wakes rd for a write in
  // A3 five cycles later. The LQ announces its picks a cycle after it makes
  // them, so it is held from picking in the cycle before.
  logic announce;
  logic writes_rd;

  assign announce  = (state_q == HEAD_ANNOUNCE) && !gct_flush_i.valid;
  assign writes_rd = entry_q.dst_valid && !exc_q.valid;
  assign lq_hold_o = (state_q == HEAD_RESULT);

  always_comb begin
    recycle_o           = '0;
    recycle_o.valid     = announce;
    recycle_o.dst_valid = writes_rd;
    recycle_o.is_fp     = 1'b0;
    recycle_o.pdst      = entry_q.pdst;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_rf_q <= 1'b0;
      inject_a0_q <= 1'b0;
    end else begin
      inject_rf_q <= announce;
      inject_a0_q <= inject_rf_q && !gct_flush_i.valid;
    end
  end

  always_comb begin
    recycle_op_o           = '0;
    recycle_op_o.valid     = inject_a0_q && !gct_flush_i.valid;
    recycle_op_o.load      = from_lq_q;
    recycle_op_o.recycled  = 1'b1;
    recycle_op_o.result    = 1'b1;
    recycle_op_o.gct       = entry_q.gct;
    recycle_op_o.slot      = entry_q.slot;
    recycle_op_o.op        = entry_q.op;
    recycle_op_o.size      = SIZE_D;
    recycle_op_o.dst_valid = writes_rd;
    recycle_op_o.pdst      = entry_q.pdst;
    recycle_op_o.lq_id     = entry_q.lq_id;
    recycle_op_o.sq_id     = entry_q.sq_id;
    recycle_op_o.ctx       = entry_q.ctx;
  end

  assign recycle_vaddr_o = entry_q.vaddr;

endmodule
