// Formal harness of the SDT update queue under the BTB slot order of the BPU note.
module enc_bpu_sdt_formal
  import enc_pkg::*;
  import enc_bpu_pkg::*;
(
  input logic         clk_i,
  input logic         walk_end_i,      // the reset walk finishes
  input logic         redirect_i,      // a search at a redirect
  input logic         update_wait_i,   // an update waits at the head of the update queue
  input logic         room_i,          // the FTQ has room for a running search
  input logic         search_kill_i,   // the search in B1 is flushed and may skip its read
  input logic         sdt_write_i,     // the update in U1 changes its SDT bit
  input logic         row_change_i,    // the update in U1 changes its BTB row
  input logic         row_merge_i,     // the update in U1 merges into a buffered row
  input sdt_row_idx_t walk_row_i,
  input vaddr_t       search_pc_i,
  input vaddr_t       update_pc_i,
  input logic         update_taken_i
);

  logic                 rst_n;
  logic                 started_q = 1'b0;
  logic [SDT_ROW_W-1:0] row;

  // RESET
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end
  assign rst_n = started_q;

  // BTB SLOT
  // One access a cycle: the reset walk, a search at a redirect, a buffered
  // write, an update read, and then the running search.
  logic       walk_q = 1'b1;
  logic       b1_search_q = 1'b0;
  logic       u1_valid_q = 1'b0;
  logic [1:0] buffered_q = '0;
  logic       slot_redirect;
  logic       slot_write;
  logic       slot_update;
  logic       slot_search;
  logic       u1_sdt;
  logic       u1_row;

  assign slot_redirect = !walk_q && redirect_i;
  assign slot_write    = !walk_q && !redirect_i && (buffered_q != '0);
  assign slot_update   = !walk_q && !redirect_i && (buffered_q == '0) && update_wait_i;
  assign slot_search   = slot_redirect
                         || (!walk_q && !redirect_i && (buffered_q == '0) && !update_wait_i && room_i);

  // A changed SDT bit comes from a changed counter, so its row is written
  assign u1_sdt = u1_valid_q && sdt_write_i;
  // A row can only take another update while it stays in the buffer
  assign u1_row = u1_valid_q && (sdt_write_i || row_change_i)
                  && !(row_merge_i && (buffered_q > 2'(slot_write)));

  always_ff @(posedge clk_i) begin
    if (walk_end_i) begin
      walk_q <= 1'b0;
    end
    b1_search_q <= slot_search;
    u1_valid_q  <= slot_update;
    buffered_q  <= buffered_q + 2'(u1_row) - 2'(slot_write);
  end

  enc_bpu_sdt u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .walk_i         (walk_q),
    .walk_row_i     (walk_row_i),
    .search_read_i  (b1_search_q && !search_kill_i),
    .search_pc_i    (search_pc_i),
    .update_pc_i    (update_pc_i),
    .row_o          (row),
    .update_i       (u1_sdt),
    .update_taken_i (update_taken_i)
  );

  // CHECKS
  always_comb begin
    if (rst_n) begin
      assert (buffered_q <= 2'(WRITE_DEPTH));
      assert (u_dut.queue_count_q != 2'(SDT_QUEUE_DEPTH));
    end
  end

endmodule
