// Assertions on the fetch target queue order, bound into enc_bpu_ftq.
module enc_bpu_ftq_chk
  import enc_pkg::*;
  import enc_bpu_pkg::*;
(
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic                 flush_i,
  input logic                 push_i,
  input ftq_entry_t           push_entry_i,
  input logic [FTQ_IDX_W:0]   count_o,
  input logic                 valid_o,
  input ftq_entry_t           entry_o,
  input logic                 ready_i
);

  default clocking cb @(posedge clk_i);
  endclocking
  // Assertions sample the reset synchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // REFERENCE QUEUE
  // Start and target of every entry in push order
  logic [VADDR_W-1:1] start_q  [$];
  logic [VADDR_W-1:1] target_q [$];
  logic               pop;
  logic               head_known;
  logic [VADDR_W-1:1] head_start;
  logic [VADDR_W-1:1] head_target;

  assign pop = valid_o && ready_i;

  always_comb begin
    head_known  = start_q.size() != 0;
    head_start  = head_known ? start_q[0]  : push_entry_i.start_pc[VADDR_W-1:1];
    head_target = head_known ? target_q[0] : push_entry_i.target[VADDR_W-1:1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || flush_i) begin
      start_q.delete();
      target_q.delete();
    end else begin
      if (push_i) begin
        start_q.push_back(push_entry_i.start_pc[VADDR_W-1:1]);
        target_q.push_back(push_entry_i.target[VADDR_W-1:1]);
      end
      if (pop && (start_q.size() != 0 || push_i)) begin
        void'(start_q.pop_front());
        void'(target_q.pop_front());
      end
    end
  end

  // ORDER AND COUNT
  a_count :
  assert property (count_o == ($bits(count_o))'(start_q.size()))
  else $error("queue count %0d, %0d entries pushed and not taken", count_o, start_q.size());
  a_valid :
  assert property (!flush_i |-> valid_o == (start_q.size() != 0 || push_i))
  else $error("valid does not match the entries held");
  a_order :
  assert property (valid_o |->
                            entry_o.start_pc[VADDR_W-1:1] == head_start &&
                            entry_o.target[VADDR_W-1:1] == head_target)
  else $error("head entry is not the oldest one pushed");
  a_room :
  assert property (push_i |-> count_o < ($bits(count_o))'(FTQ_DEPTH))
  else $error("push into a full queue");

endmodule

bind enc_bpu_ftq enc_bpu_ftq_chk u_ftq_chk (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .flush_i      (flush_i),
  .push_i       (push_i),
  .push_entry_i (push_entry_i),
  .count_o      (count_o),
  .valid_o      (valid_o),
  .entry_o      (entry_o),
  .ready_i      (ready_i)
);
