// Surprise-direction table: one bit per halfword, read a block at a time in B1.
module enc_bpu_sdt
  import enc_pkg::*;
  import enc_bpu_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         walk_i,
  input  sdt_row_idx_t                 walk_row_i,
  input  logic                         search_read_i,
  /* verilator lint_off UNUSEDSIGNAL */  // the row is pc[13:5]
  input  vaddr_t                       search_pc_i,
  input  vaddr_t                       update_pc_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic         [SDT_ROW_W-1:0] row_o,
  input  logic                         update_i,
  input  logic                         update_taken_i
);

  // ==========================================================================
  // UPDATE QUEUE
  // ==========================================================================
  sdt_update_t       queue_q        [SDT_QUEUE_DEPTH];
  logic              queue_head_q;
  logic              queue_tail_q;
  logic        [1:0] queue_count_q;
  logic              queue_push;
  logic              queue_pop;
  logic              modify_valid_q;
  sdt_update_t       modify_q;
  sdt_update_t       arriving;

  // A full queue drops the update, which only costs a surprise guess
  assign queue_push = update_i && (queue_count_q != 2'(SDT_QUEUE_DEPTH));

  always_comb begin
    arriving        = '0;
    arriving.row    = sdt_row_of(update_pc_i);
    arriving.column = btb_slot_of(update_pc_i);
    arriving.taken  = update_taken_i;
  end

  // The row is read in a cycle without a search and written in the next.
  // No read goes out while a write is pending, so a second update of the
  // same row sees the first.
  assign queue_pop = (queue_count_q != '0) && !search_read_i && !modify_valid_q && !walk_i;

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_q[queue_tail_q] <= arriving;
    end
    if (queue_pop) begin
      modify_q <= queue_q[queue_head_q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q   <= 1'b0;
      queue_tail_q   <= 1'b0;
      queue_count_q  <= '0;
      modify_valid_q <= 1'b0;
    end else begin
      if (queue_push) begin
        queue_tail_q <= !queue_tail_q;
      end
      if (queue_pop) begin
        queue_head_q <= !queue_head_q;
      end
      queue_count_q  <= queue_count_q + 2'(queue_push) - 2'(queue_pop);
      modify_valid_q <= queue_pop;
    end
  end

  // ==========================================================================
  // ARRAY
  // ==========================================================================
  logic                         ram_re;
  sdt_row_idx_t                 ram_raddr;
  logic                         ram_we;
  sdt_row_idx_t                 ram_waddr;
  logic         [SDT_ROW_W-1:0] ram_wdata;

  always_comb begin
    ram_re    = search_read_i || queue_pop;
    ram_raddr = queue_pop ? queue_q[queue_head_q].row : sdt_row_of(search_pc_i);
    ram_we    = modify_valid_q;
    ram_waddr = modify_q.row;
    ram_wdata = row_o;
    ram_wdata[modify_q.column] = modify_q.taken;
    if (walk_i) begin
      ram_we    = 1'b1;
      ram_waddr = walk_row_i;
      ram_wdata = '0;
    end
  end

  enc_ram_1r1w #(
    .DEPTH(SDT_ROWS),
    .WIDTH(SDT_ROW_W)
  ) u_ram (
    .clk_i  (clk_i),
    .re_i   (ram_re),
    .raddr_i(ram_raddr),
    .rdata_o(row_o),
    .we_i   (ram_we),
    .waddr_i(ram_waddr),
    .wdata_i(ram_wdata)
  );

endmodule
