// Tail update of the load queue with the original and the M03 count cast.
module enc_m03_cast
  import enc_pkg::*;
  import enc_lsu_pkg::*;
(
  input  lsq_id_t    tail_i,
  input  logic [1:0] alloc_count_i,
  output lsq_id_t    original_o,
  output lsq_id_t    mutant_o,
  output logic       same_o
);

  assign original_o = lsq_add(tail_i, (LSQ_IDX_W + 1)'(alloc_count_i));
  assign mutant_o   = lsq_add(tail_i, (LSQ_IDX_W - 1)'(alloc_count_i));
  assign same_o     = (original_o == mutant_o);

endmodule
