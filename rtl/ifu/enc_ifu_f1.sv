// F1 of the fetch pipe: tag compare, way select and the PMP port.
module enc_ifu_f1
  import enc_pkg::*;
  import enc_ifu_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      restart_i,
  input  logic                      resteer_i,
  input  logic                      fault_deliver_i,
  input  logic                      issue_i,
  input  chunk_t                    issue_chunk_i,
  input  logic                      translate_i,
  input  logic        [PPN_W-1:0]   ppn_i,
  input  logic                      page_fault_i,
  input  exc_cause_e                page_cause_i,
  input  logic                      miss_done_i,
  input  logic                      f2_valid_i,
  input  logic                      f2_consume_i,
  input  ic_tag_t     [IC_WAYS-1:0] tag_i,
  input  chunk_data_t [IC_WAYS-1:0] data_i,
  input  pmp_req_t                  prefetch_pmp_i,
  output pmp_req_t                  pmp_o,
  output logic                      valid_o,
  output logic                      move_o,
  output logic                      filled_o,
  output chunk_t                    chunk_o,
  output logic        [PPN_W-1:0]   ppn_o,
  output line_t                     line_o,
  output logic        [IC_WAYS-1:0] way_hit_o,
  output logic        [IC_WAYS-1:0] way_valid_o,
  output chunk_data_t               data_o,
  output logic                      fault_o,
  output exc_cause_e                cause_o
);

  logic                      f1_valid_q;
  logic                      f1_filled_q;
  chunk_t                    f1_chunk_q;
  logic        [  PPN_W-1:0] f1_ppn_q;
  logic                      f1_translate_q;
  logic                      f1_page_fault_q;
  exc_cause_e                f1_page_cause_q;
  logic                      f1_move;
  paddr_t                    f1_paddr;
  logic        [IC_WAYS-1:0] f1_way_hit;
  logic        [IC_WAYS-1:0] f1_way_valid;
  chunk_data_t               f1_data;
  logic                      f1_fault;
  exc_cause_e                f1_cause;

  assign f1_move = f1_valid_q && (!f2_valid_i || f2_consume_i);
  assign f1_paddr = {f1_ppn_q, f1_chunk_q[11-CHUNK_OFF_W:0], CHUNK_OFF_W'(0)};

  assign pmp_o.valid = f1_valid_q || prefetch_pmp_i.valid;
  assign pmp_o.paddr = prefetch_pmp_i.valid ? prefetch_pmp_i.paddr : f1_paddr;

  // ==========================================================================
  // TAG COMPARE AND WAY SELECT
  // ==========================================================================
  always_comb begin
    f1_data = '0;
    for (int way = 0; way < IC_WAYS; way++) begin
      f1_way_valid[way] = tag_i[way].valid;
      f1_way_hit[way] = tag_i[way].valid &&
          (tag_i[way].tag == ic_tag_of(f1_paddr[PADDR_W-1:LINE_OFF_W]));
      if (f1_way_hit[way]) begin
        f1_data = f1_data | data_i[way];
      end
    end
  end

  // Without translation, bits above the physical address fault. A page
  // fault comes before the access faults of I/O space and PMP, and PMP is
  // judged per granule in F2.
  assign f1_fault = (!f1_translate_q && (f1_chunk_q[CHUNK_W-1:PADDR_W-CHUNK_OFF_W] != '0))
                    || f1_page_fault_q || (f1_paddr < IO_LIMIT);
  assign f1_cause = f1_page_fault_q ? f1_page_cause_q : EXC_INSTR_ACCESS;

  // ==========================================================================
  // STAGE REGISTERS
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q  <= 1'b0;
      f1_filled_q <= 1'b0;
    end else begin
      if (fault_deliver_i && !restart_i) begin
        f1_valid_q <= 1'b0;
      end else if (restart_i || resteer_i) begin
        f1_valid_q <= issue_i;
      end else if (issue_i) begin
        f1_valid_q <= 1'b1;
      end else if (f1_move) begin
        f1_valid_q <= 1'b0;
      end
      if (issue_i) begin
        f1_filled_q <= 1'b0;
      end else if (miss_done_i) begin
        f1_filled_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      f1_chunk_q      <= issue_chunk_i;
      f1_translate_q  <= translate_i;
      f1_ppn_q        <= ppn_i;
      f1_page_fault_q <= page_fault_i;
      f1_page_cause_q <= page_cause_i;
    end
  end

  assign valid_o     = f1_valid_q;
  assign move_o      = f1_move;
  assign filled_o    = f1_filled_q;
  assign chunk_o     = f1_chunk_q;
  assign ppn_o       = f1_ppn_q;
  assign line_o      = f1_paddr[PADDR_W-1:LINE_OFF_W];
  assign way_hit_o   = f1_way_hit;
  assign way_valid_o = f1_way_valid;
  assign data_o      = f1_data;
  assign fault_o     = f1_fault;
  assign cause_o     = f1_cause;

endmodule
