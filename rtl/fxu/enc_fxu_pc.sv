// PC table of the renamed groups and the PCs of the ops in EX.
module enc_fxu_pc
  import enc_pkg::*;
(
  input  logic                              clk_i,

  // PC TABLE
  // Only the tag, valid and start pc of a rename and the head's index are read
  // verilator lint_off UNUSEDSIGNAL
  input  ren_group_t                        rename_i,
  input  gct_tag_t                          head_i,
  // verilator lint_on UNUSEDSIGNAL
  output vaddr_t                            head_pc_o,

  // RF STAGE
  // verilator lint_off UNUSEDSIGNAL
  input  issue_t      [NUM_FX_PIPES-1:0]    issue_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic        [NUM_FX_PIPES-1:0]    live_i,

  // EX STAGE
  input  logic        [NUM_FX_PIPES-1:0][3:0] ex_pc_offset_i,
  output vaddr_t      [NUM_FX_PIPES-1:0]    ex_pc_o,
  output vaddr_t      [NUM_FX_PIPES-1:0]    ex_pc_imm_o,
  output vaddr_t      [NUM_FX_PIPES-1:0]    ex_link_o,
  output vaddr_t      [NUM_FX_PIPES-1:0]    ex_fault_pc_o
);

  vaddr_t pc_table_q[GCT_DEPTH];

  // ==========================================================================
  // PC TABLE
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (rename_i.valid) begin
      pc_table_q[rename_i.gct.idx] <= rename_i.start_pc;
    end
  end

  // The completion table reads its head group's start pc here and keeps no
  // copy; the select is written out so no index past the table is read
  always_comb begin
    head_pc_o = pc_table_q[0];
    for (int e = 1; e < GCT_DEPTH; e++) begin
      if (head_i.idx == GCT_IDX_W'(e)) begin
        head_pc_o = pc_table_q[e];
      end
    end
  end

  // ==========================================================================
  // RF STAGE
  // ==========================================================================
  vaddr_t [NUM_FX_PIPES-1:0] rf_pc_base;
  vaddr_t [NUM_FX_PIPES-1:0] rf_imm_offset;
  logic [NUM_FX_PIPES-1:0][4:0] rf_link_offset;
  logic [NUM_FX_PIPES-1:0][4:0] rf_fault_offset;

  // The PC table is read here, but the group base is added to the op's
  // offsets only in EX, because the issue register arrives late in RF.
  always_comb begin
    for (int p = 0; p < NUM_FX_PIPES; p++) begin
      // verilator lint_off UNUSEDSIGNAL
      automatic uop_t uop = issue_i[p].rop.uop;
      // verilator lint_on UNUSEDSIGNAL
      rf_pc_base[p] = '0;
      if (32'(issue_i[p].rop.gct.idx) < GCT_DEPTH) begin
        rf_pc_base[p] = pc_table_q[issue_i[p].rop.gct.idx];
      end
      rf_imm_offset[p] = {{(XLEN - 32) {uop.imm[31]}}, uop.imm} + vaddr_t'(uop.pc_offset);
      rf_link_offset[p] = 5'(uop.pc_offset) + (uop.rvc ? 5'd2 : 5'd4);
      rf_fault_offset[p] = 5'(uop.pc_offset) + (uop.exc_tval_hi ? 5'd2 : 5'd0);
    end
  end

  // ==========================================================================
  // EX STAGE REGISTERS
  // ==========================================================================
  vaddr_t [NUM_FX_PIPES-1:0] ex_pc_base_q;
  vaddr_t [NUM_FX_PIPES-1:0] ex_imm_offset_q;
  logic [NUM_FX_PIPES-1:0][4:0] ex_link_offset_q;
  logic [NUM_FX_PIPES-1:0][4:0] ex_fault_offset_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_FX_PIPES; p++) begin
      if (live_i[p]) begin
        ex_pc_base_q[p]      <= rf_pc_base[p];
        ex_imm_offset_q[p]   <= rf_imm_offset[p];
        ex_link_offset_q[p]  <= rf_link_offset[p];
        ex_fault_offset_q[p] <= rf_fault_offset[p];
      end
    end
  end

  // ==========================================================================
  // PC SUMS
  // ==========================================================================
  // The op's PC, its link and its fault PC add less than 32 to the group
  // base. They share one prefix increment of the base above bit 5, and
  // each only adds its offset to the low five bits.
  localparam int unsigned PC_LOW_W = 5;

  vaddr_t [NUM_FX_PIPES-1:0] ex_base_stepped;
  logic   [NUM_FX_PIPES-1:0][PC_LOW_W:0] ex_pc_low;
  logic   [NUM_FX_PIPES-1:0][PC_LOW_W:0] ex_link_low;
  logic   [NUM_FX_PIPES-1:0][PC_LOW_W:0] ex_fault_low;

  always_comb begin
    for (int p = 0; p < NUM_FX_PIPES; p++) begin
      ex_base_stepped[p] = prefix_sum(
          {ex_pc_base_q[p][XLEN-1:PC_LOW_W], PC_LOW_W'(0)},
          vaddr_t'(1) << PC_LOW_W,
          1'b0
      );
      ex_pc_low[p]    = {1'b0, ex_pc_base_q[p][PC_LOW_W-1:0]}
                      + (PC_LOW_W + 1)'(ex_pc_offset_i[p]);
      ex_link_low[p]  = {1'b0, ex_pc_base_q[p][PC_LOW_W-1:0]} + {1'b0, ex_link_offset_q[p]};
      ex_fault_low[p] = {1'b0, ex_pc_base_q[p][PC_LOW_W-1:0]} + {1'b0, ex_fault_offset_q[p]};

      ex_pc_o[p] = {ex_pc_low[p][PC_LOW_W] ? ex_base_stepped[p][XLEN-1:PC_LOW_W]
                                           : ex_pc_base_q[p][XLEN-1:PC_LOW_W],
                    ex_pc_low[p][PC_LOW_W-1:0]};
      ex_link_o[p] = {ex_link_low[p][PC_LOW_W] ? ex_base_stepped[p][XLEN-1:PC_LOW_W]
                                               : ex_pc_base_q[p][XLEN-1:PC_LOW_W],
                      ex_link_low[p][PC_LOW_W-1:0]};
      ex_fault_pc_o[p] = {ex_fault_low[p][PC_LOW_W] ? ex_base_stepped[p][XLEN-1:PC_LOW_W]
                                                    : ex_pc_base_q[p][XLEN-1:PC_LOW_W],
                          ex_fault_low[p][PC_LOW_W-1:0]};
      ex_pc_imm_o[p] = prefix_sum(ex_pc_base_q[p], ex_imm_offset_q[p], 1'b0);
    end
  end

endmodule
