// Assertions of the register mapper, bound into enc_map.
module enc_map_chk
  import enc_pkg::*;
#(
  parameter int unsigned ARCH_REGS  = enc_map_pkg::ARCH_REGS,
  parameter int unsigned INT_PREGS  = NUM_PREG_INT,
  parameter int unsigned FP_PREGS   = NUM_PREG_FP,
  localparam int unsigned INT_FREE   = INT_PREGS - ARCH_REGS,
  localparam int unsigned FP_FREE    = FP_PREGS - ARCH_REGS,
  localparam int unsigned INT_PREG_W = $clog2(INT_PREGS),
  localparam int unsigned FP_PREG_W  = $clog2(FP_PREGS),
  localparam int unsigned INT_PTR_W  = $clog2(INT_FREE) + 1,
  localparam int unsigned FP_PTR_W   = $clog2(FP_FREE) + 1
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic [INT_PREG_W-1:0]                int_entry [INT_FREE],
  input  logic [FP_PREG_W-1:0]                 fp_entry [FP_FREE],
  input  logic [ARCH_REGS-1:0][INT_PREG_W-1:0] int_arch_q,
  input  logic [ARCH_REGS-1:0][FP_PREG_W-1:0]  fp_arch_q,
  input  logic [ARCH_REGS-1:0][INT_PREG_W-1:0] int_map_q,
  input  logic [ARCH_REGS-1:0][FP_PREG_W-1:0]  fp_map_q,
  input  logic [INT_PTR_W-1:0]                 int_head_q,
  input  logic [INT_PTR_W-1:0]                 int_arch_head_q,
  input  logic [FP_PTR_W-1:0]                  fp_head_q,
  input  logic [FP_PTR_W-1:0]                  fp_arch_head_q,
  input  logic [SLOT_W-1:0]                    int_pops,
  input  logic [SLOT_W-1:0]                    fp_pops,
  input  logic [PREG_W-1:0]                    map_idu_free_int_o,
  input  logic [PREG_W-1:0]                    map_idu_free_fp_o,
  input  logic                                 restore_q,
  // Only the valid bit and the slot destinations are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  complete_t                            complete_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                 dispatch_valid,
  input  logic                                 flush_valid,
  input  logic                                 redirect_valid
);

  typedef logic [INT_PREG_W-1:0] int_preg_t;
  typedef logic [FP_PREG_W-1:0] fp_preg_t;

  // ==========================================================================
  // OWNERSHIP
  // ==========================================================================
  // Every register sits once in the free-list FIFO (free or held) or in the
  // architected mapper. Integer register 0 is x0 and owned by neither.
  function automatic logic owners_ok(
      input int_preg_t int_list[INT_FREE], input fp_preg_t fp_list[FP_FREE],
      input int_preg_t [ARCH_REGS-1:0] int_arch, input fp_preg_t [ARCH_REGS-1:0] fp_arch);
    int unsigned int_seen [INT_PREGS];
    int unsigned fp_seen [FP_PREGS];
    logic ok;
    ok = 1'b1;
    for (int p = 0; p < INT_PREGS; p++) int_seen[p] = 0;
    for (int p = 0; p < FP_PREGS; p++) fp_seen[p] = 0;
    for (int i = 0; i < INT_FREE; i++) int_seen[int_list[i]]++;
    for (int i = 0; i < FP_FREE; i++) fp_seen[fp_list[i]]++;
    for (int r = 1; r < ARCH_REGS; r++) int_seen[int_arch[r]]++;
    for (int r = 0; r < ARCH_REGS; r++) fp_seen[fp_arch[r]]++;
    if (int_seen[0] != 0) ok = 1'b0;
    for (int p = 1; p < INT_PREGS; p++) if (int_seen[p] != 1) ok = 1'b0;
    for (int p = 0; p < FP_PREGS; p++) if (fp_seen[p] != 1) ok = 1'b0;
    return ok;
  endfunction

  // A speculative mapping names an architected or a held register
  function automatic logic speculative_ok(
      input int_preg_t int_list[INT_FREE], input fp_preg_t fp_list[FP_FREE],
      input int_preg_t [ARCH_REGS-1:0] int_arch, input fp_preg_t [ARCH_REGS-1:0] fp_arch,
      input int_preg_t [ARCH_REGS-1:0] int_spec, input fp_preg_t [ARCH_REGS-1:0] fp_spec,
      input logic [INT_PTR_W-1:0] int_head, input logic [INT_PTR_W-1:0] int_arch_head,
      input logic [FP_PTR_W-1:0] fp_head, input logic [FP_PTR_W-1:0] fp_arch_head);
    logic [INT_PREGS-1:0] int_owned;
    logic [FP_PREGS-1:0]  fp_owned;
    logic [INT_PTR_W-1:0]    int_held;
    logic [FP_PTR_W-1:0]     fp_held;
    logic ok;
    ok        = 1'b1;
    int_owned = '0;
    fp_owned  = '0;
    int_held  = int_head - int_arch_head;
    fp_held   = fp_head - fp_arch_head;
    for (int r = 1; r < ARCH_REGS; r++) int_owned[int_arch[r]] = 1'b1;
    for (int r = 0; r < ARCH_REGS; r++) fp_owned[fp_arch[r]] = 1'b1;
    for (int i = 0; i < INT_FREE; i++) begin
      if (INT_PTR_W'(i) < int_held) begin
        int_owned[int_list[(int'(int_arch_head)+i)%INT_FREE]] = 1'b1;
      end
    end
    for (int i = 0; i < FP_FREE; i++) begin
      if (FP_PTR_W'(i) < fp_held) begin
        fp_owned[fp_list[(int'(fp_arch_head)+i)%FP_FREE]] = 1'b1;
      end
    end
    for (int r = 1; r < ARCH_REGS; r++) if (!int_owned[int_spec[r]]) ok = 1'b0;
    for (int r = 0; r < ARCH_REGS; r++) if (!fp_owned[fp_spec[r]]) ok = 1'b0;
    return ok;
  endfunction

  logic owners_hold;
  logic speculative_hold;
  logic int_held_ok;
  logic fp_held_ok;
  logic complete_held;

  assign owners_hold      = owners_ok(int_entry, fp_entry, int_arch_q, fp_arch_q);
  assign speculative_hold = speculative_ok(int_entry, fp_entry, int_arch_q, fp_arch_q,
                                           int_map_q, fp_map_q, int_head_q, int_arch_head_q,
                                           fp_head_q, fp_arch_head_q);
  assign int_held_ok      = INT_PTR_W'(int_head_q - int_arch_head_q) <= INT_PTR_W'(INT_FREE);
  assign fp_held_ok       = FP_PTR_W'(fp_head_q - fp_arch_head_q) <= FP_PTR_W'(FP_FREE);

  // A completing group frees the registers from the architected head on, in
  // slot order, so each held register belongs to exactly one group.
  always_comb begin
    logic [INT_PTR_W-1:0] int_position;
    logic [FP_PTR_W-1:0]  fp_position;
    complete_held = 1'b1;
    int_position  = int_arch_head_q;
    fp_position   = fp_arch_head_q;
    for (int k = 0; k < SLOTS; k++) begin
      if (complete_i.valid && complete_i.slot[k].live && complete_i.slot[k].dst_valid) begin
        if (complete_i.slot[k].dst.is_fp) begin
          if (PREG_W'(fp_entry[fp_position[FP_PTR_W-2:0]]) != complete_i.slot[k].pdst) begin
            complete_held = 1'b0;
          end
          fp_position = fp_position + 1'b1;
        end else if (complete_i.slot[k].dst.idx != '0) begin
          if (PREG_W'(int_entry[int_position[INT_PTR_W-2:0]]) != complete_i.slot[k].pdst) begin
            complete_held = 1'b0;
          end
          int_position = int_position + 1'b1;
        end
      end
    end
  end

  // Assertions sample the reset synchronously
  /* verilator lint_off SYNCASYNCNET */
  a_owners :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owners_hold)
  else $error("map: a physical register is not owned exactly once");

  // The unified mapper is stale in the cycle after a mispredict, while the
  // snapshot read is in flight.
  a_speculative :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !restore_q |-> speculative_hold)
  else $error("map: a speculative mapping names a free register");

  a_complete_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) complete_held)
  else $error("map: a completing group frees a register it does not hold");

  a_held_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int_held_ok && fp_held_ok)
  else $error("map: head pointer outside the free-list FIFO");

  // ==========================================================================
  // DISPATCH
  // ==========================================================================
  a_int_pops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) PREG_W'(int_pops) <= map_idu_free_int_o)
  else $error("map: dispatch took more integer registers than were free");

  a_fp_pops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) PREG_W'(fp_pops) <= map_idu_free_fp_o)
  else $error("map: dispatch took more FP registers than were free");

  a_no_dispatch_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (flush_valid || redirect_valid) |-> !dispatch_valid)
  else $error("map: dispatch in a flush or mispredict cycle");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enc_map enc_map_chk #(
  .ARCH_REGS (ARCH_REGS),
  .INT_PREGS (INT_PREGS),
  .FP_PREGS  (FP_PREGS)
) u_chk (
  .clk_i              (clk_i),
  .rst_ni             (rst_ni),
  .int_entry          (u_int_free.entry_q),
  .fp_entry           (u_fp_free.entry_q),
  .int_arch_q         (int_arch_q),
  .fp_arch_q          (fp_arch_q),
  .int_map_q          (int_map_q),
  .fp_map_q           (fp_map_q),
  .int_head_q         (u_int_free.head_q),
  .int_arch_head_q    (u_int_free.arch_head_q),
  .fp_head_q          (u_fp_free.head_q),
  .fp_arch_head_q     (u_fp_free.arch_head_q),
  .int_pops           (int_pops),
  .fp_pops            (fp_pops),
  .map_idu_free_int_o (map_idu_free_int_o),
  .map_idu_free_fp_o  (map_idu_free_fp_o),
  .restore_q          (restore_q),
  .complete_i         (gct_complete_i),
  .dispatch_valid     (idu_dispatch_i.valid),
  .flush_valid        (gct_flush_i.valid),
  .redirect_valid     (fxu_redirect_i.valid)
);
