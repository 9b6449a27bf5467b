// Counts of the SDT update queue for tb_bpu_sdt, bound into enc_bpu_sdt.
package tb_bpu_sdt_pkg;
  int unsigned full_cycles;     // queue at its depth
  int unsigned dropped;         // update that found the queue full
  int unsigned pushes;
  int unsigned waits;           // an update held while a search reads
  int unsigned behind_waiting;  // an update arriving while one waits
endpackage

module tb_bpu_sdt_probe
  import enc_pkg::*;
  import enc_bpu_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       search_read_i,
    input logic       update_i,
    input logic [1:0] queue_count_q,
    input logic       queue_push
);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (queue_count_q == 2'(SDT_QUEUE_DEPTH)) tb_bpu_sdt_pkg::full_cycles++;
      if (update_i && !queue_push) tb_bpu_sdt_pkg::dropped++;
      if (queue_push) tb_bpu_sdt_pkg::pushes++;
      if ((queue_count_q != '0) && search_read_i) tb_bpu_sdt_pkg::waits++;
      if (queue_push && (queue_count_q != '0)) tb_bpu_sdt_pkg::behind_waiting++;
    end
  end

endmodule

bind enc_bpu_sdt tb_bpu_sdt_probe u_probe (.*);
