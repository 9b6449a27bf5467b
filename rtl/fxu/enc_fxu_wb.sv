// Write-back registers of both FX pipes, the finish queue and the finish ports to the GCT.
module enc_fxu_wb
  import enc_pkg::*;
  import enc_fxu_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  fxu_result_t [NUM_FX_PIPES-1:0] wb_i,
  input  fxu_result_t                    late_finish_i,
  input  logic                           flush_i,
  input  redirect_t                      redirect_i,
  output fxu_result_t [NUM_FX_PIPES-1:0] wb_o,
  output xlen_t       [NUM_FX_PIPES-1:0] write_data_o,
  output logic                           queue_full_o,
  output finish_t     [NUM_FX_PIPES-1:0] finish_o
);

  // ==========================================================================
  // WB REGISTERS
  // ==========================================================================
  // Only the valid bits are reset. The other fields are read only with
  // their valid bit, and they are written every cycle.
  logic        [NUM_FX_PIPES-1:0] wb_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // The valid bit of the payload copy is not read
  fxu_result_t [NUM_FX_PIPES-1:0] wb_payload_q;
  // verilator lint_on UNUSEDSIGNAL
  // The register file takes its write data from a copy of the WB data,
  // zeroed without a write so that synthesis keeps it apart. The WB data
  // itself then drives only the operand bypass.
  xlen_t       [NUM_FX_PIPES-1:0] wb_write_data_q;
  fxu_result_t [NUM_FX_PIPES-1:0] wb_q;
  logic        [NUM_FX_PIPES-1:0] wb_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= '0;
    end else begin
      for (int p = 0; p < NUM_FX_PIPES; p++) begin
        wb_valid_q[p] <= wb_i[p].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    wb_payload_q <= wb_i;
    for (int p = 0; p < NUM_FX_PIPES; p++) begin
      wb_write_data_q[p] <= wb_i[p].write ? wb_i[p].data : '0;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_FX_PIPES; p++) begin
      wb_q[p]       = wb_payload_q[p];
      wb_q[p].valid = wb_valid_q[p];
    end
  end

  // Finishes a flush or an older mispredict has not removed
  always_comb begin
    for (int p = 0; p < NUM_FX_PIPES; p++) begin
      wb_live[p] = wb_q[p].valid && !flush_i && !uop_younger(wb_q[p].gct, wb_q[p].slot, redirect_i);
    end
  end

  // ==========================================================================
  // FINISH PORTS
  // ==========================================================================
  fxu_result_t [NUM_FX_PIPES-1:0] queued_finish;

  enc_fxu_finish_queue u_finish_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (late_finish_i),
    .flush_i    (flush_i),
    .redirect_i (redirect_i),
    .port_free_i(~wb_live),
    .pop_o      (queued_finish),
    .full_o     (queue_full_o)
  );

  always_comb begin
    for (int p = 0; p < NUM_FX_PIPES; p++) begin
      // verilator lint_off UNUSEDSIGNAL
      // The write fields of a result do not go to the GCT
      automatic fxu_result_t finish = wb_live[p] ? wb_q[p] : queued_finish[p];
      // verilator lint_on UNUSEDSIGNAL
      finish_o[p]         = '0;
      finish_o[p].valid   = wb_live[p] || queued_finish[p].valid;
      finish_o[p].gct     = finish.gct;
      finish_o[p].slot    = finish.slot;
      finish_o[p].exc     = finish.exc;
      finish_o[p].tval    = finish.tval;
      finish_o[p].taken   = finish.taken;
      finish_o[p].next_pc = finish.next_pc;
    end
  end

  assign wb_o         = wb_q;
  assign write_data_o = wb_write_data_q;

endmodule
