// Changing-target buffer: targets of indirect branches, read in B1 with the block history.
module enc_bpu_ctb
  import enc_pkg::*;
  import enc_bpu_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     walk_i,
  input  ctb_idx_t                 walk_idx_i,
  input  logic                     read_i,
  input  vaddr_t                   read_pc_i,
  input  logic       [GHIST_W-1:0] read_hist_i,
  output ctb_entry_t               entry_o,
  output ctb_tag_t                 tag_o,
  /* verilator lint_off UNUSEDSIGNAL */  // only indirect-branch fields are used
  input  bp_train_t                train_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // READ
  // ==========================================================================
  logic [CTB_ROW_W-1:0] read_row;

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      tag_o <= ctb_tag_of(read_pc_i, read_hist_i);
    end
  end

  assign entry_o = ctb_entry_t'(read_row);

  // ==========================================================================
  // TRAINING
  // ==========================================================================
  // An indirect branch that the BTB knew but whose target was wrong has a
  // target that changes, so it takes the entry at its history
  logic       write_want;
  ctb_write_t write_new;
  logic       write_valid_q;
  ctb_write_t write_q;

  assign write_want = train_i.valid && (train_i.kind inside {BRK_JALR, BRK_CALL})
                      && train_i.mispredict && train_i.taken && train_i.meta.btb_hit;

  always_comb begin
    write_new              = '0;
    write_new.idx          = ctb_idx_of(train_i.pc, train_i.meta.ghist);
    write_new.entry.valid  = 1'b1;
    write_new.entry.tag    = ctb_tag_of(train_i.pc, train_i.meta.ghist);
    write_new.entry.slot   = btb_slot_of(train_i.pc);
    write_new.entry.target = train_i.target[BTB_TARGET_W:1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= write_want && !walk_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_want) begin
      write_q <= write_new;
    end
  end

  // ==========================================================================
  // ARRAY
  // ==========================================================================
  logic                     ram_we;
  ctb_idx_t                 ram_waddr;
  logic     [CTB_ROW_W-1:0] ram_wdata;

  always_comb begin
    ram_we    = write_valid_q;
    ram_waddr = write_q.idx;
    ram_wdata = write_q.entry;
    if (walk_i) begin
      ram_we    = 1'b1;
      ram_waddr = walk_idx_i;
      ram_wdata = '0;
    end
  end

  enc_ram_1r1w #(
    .DEPTH(CTB_ENTRIES),
    .WIDTH(CTB_ROW_W)
  ) u_ram (
    .clk_i  (clk_i),
    .re_i   (read_i),
    .raddr_i(ctb_idx_of(read_pc_i, read_hist_i)),
    .rdata_o(read_row),
    .we_i   (ram_we),
    .waddr_i(ram_waddr),
    .wdata_i(ram_wdata)
  );

endmodule
