// Tagged pattern history table: read in B1 with the block history, written at training.
module enc_bpu_pht
  import enc_pkg::*;
  import enc_bpu_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     walk_i,
  input  pht_idx_t                 walk_idx_i,
  input  logic                     read_i,
  input  vaddr_t                   read_pc_i,
  input  logic       [GHIST_W-1:0] read_hist_i,
  output pht_entry_t               entry_o,
  output pht_tag_t                 tag_o,
  /* verilator lint_off UNUSEDSIGNAL */  // only conditional-branch fields are used
  input  bp_train_t                train_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // READ
  // ==========================================================================
  logic [PHT_ROW_W-1:0] read_row;

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      tag_o <= pht_tag_of(read_pc_i, read_hist_i);
    end
  end

  assign entry_o = pht_entry_t'(read_row);

  // ==========================================================================
  // TRAINING
  // ==========================================================================
  logic             train_cond;
  logic             train_hit;
  logic       [1:0] train_ctr;
  logic             write_want;
  pht_write_t       write_new;
  logic             write_valid_q;
  pht_write_t       write_q;

  assign train_cond = train_i.valid && (train_i.kind == BRK_COND);
  assign train_hit  = train_i.meta.pht_hit && (train_i.meta.pht_slot == btb_slot_of(train_i.pc));

  always_comb begin
    train_ctr = train_i.meta.pht_ctr;
    if (train_i.taken && (train_ctr != 2'b11)) begin
      train_ctr = train_ctr + 1'b1;
    end else if (!train_i.taken && (train_ctr != 2'b00)) begin
      train_ctr = train_ctr - 1'b1;
    end
  end

  // A hit moves its counter, a mispredict that missed takes the entry
  always_comb begin
    write_new             = '0;
    write_new.idx         = pht_idx_of(train_i.pc, train_i.meta.ghist);
    write_new.entry.valid = 1'b1;
    write_new.entry.tag   = pht_tag_of(train_i.pc, train_i.meta.ghist);
    write_new.entry.slot  = btb_slot_of(train_i.pc);
    if (train_hit) begin
      write_new.entry.ctr = train_ctr;
      write_want          = train_cond && (train_ctr != train_i.meta.pht_ctr);
    end else begin
      write_new.entry.ctr = train_i.taken ? 2'b10 : 2'b01;
      write_want          = train_cond && train_i.mispredict;
    end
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
  pht_idx_t                 ram_waddr;
  logic     [PHT_ROW_W-1:0] ram_wdata;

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
    .DEPTH(PHT_ENTRIES),
    .WIDTH(PHT_ROW_W)
  ) u_ram (
    .clk_i  (clk_i),
    .re_i   (read_i),
    .raddr_i(pht_idx_of(read_pc_i, read_hist_i)),
    .rdata_o(read_row),
    .we_i   (ram_we),
    .waddr_i(ram_waddr),
    .wdata_i(ram_wdata)
  );

endmodule
