// Group formation at G1 and the G2 dispatch register with its resource check.
module enc_idu_group
  import enc_pkg::*;
  import enc_idu_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  input  logic                                 scalar_mode_i,
  input  logic                                 gct_flush_valid_i,
  input  logic                                 gct_flush_scalar_i,
  input  logic                                 fxu_redirect_valid_i,

  input  logic [DECODE_WIDTH-1:0]              head_valid_i,
  input  decoded_inst_t [DECODE_WIDTH-1:0]     head_inst_i,
  output logic [1:0]                           pop_o,

  input  logic [GCT_IDX_W-1:0]                 gct_free_i,
  input  logic                                 gct_empty_i,
  input  logic [PREG_W-1:0]                    free_int_i,
  input  logic [PREG_W-1:0]                    free_fp_i,
  input  logic [ISU_SIDES-1:0][ISU_CNT_W-1:0]  isu_free_i,
  input  logic [ISU_SIDES-1:0][BQ_IDX_W-1:0]   bq_free_i,
  input  logic [LSQ_IDX_W:0]                   lq_free_i,
  input  logic [LSQ_IDX_W:0]                   sq_free_i,

  output disp_group_t                          dispatch_o,
  output logic                                 scalar_active_o,
  output logic [1:0]                           group_insts_o     // instructions in G2, minus one
);

  // ==========================================================================
  // GROUP RULES
  // ==========================================================================
  logic                          flush_any;
  logic [1:0]                    scalar_count_q;
  logic                          scalar_active;
  logic [DECODE_WIDTH-1:0]       take;
  logic [1:0][1:0]               uop_count;
  logic [1:0]                    ends;

  assign flush_any       = gct_flush_valid_i || fxu_redirect_valid_i;
  assign scalar_active   = scalar_mode_i || (scalar_count_q != '0);
  assign scalar_active_o = scalar_active;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      uop_count[k] = head_inst_i[k].cracked ? 2'd2 : 2'd1;
      ends[k]      = head_inst_i[k].pred_taken || head_inst_i[k].alone || scalar_active;
    end
    take[0] = head_valid_i[0];
    take[1] = take[0] && head_valid_i[1] && !ends[0] && !head_inst_i[1].alone
              && !(head_inst_i[0].branch && head_inst_i[1].branch)
              && ({1'b0, uop_count[0]} + {1'b0, uop_count[1]} <= 3'd3);
    take[2] = take[1] && head_valid_i[2] && !ends[1] && !head_inst_i[2].alone
              && !((head_inst_i[0].branch || head_inst_i[1].branch) && head_inst_i[2].branch)
              && !head_inst_i[0].cracked && !head_inst_i[1].cracked && !head_inst_i[2].cracked;
  end

  // ==========================================================================
  // SLOT PACKING
  // ==========================================================================
  disp_group_t group;
  logic [1:0]  last_taken;

  always_comb begin
    logic [3:0]        offset;
    logic [SLOT_W-1:0] slot;

    group          = '0;
    group.valid    = take[0];
    group.start_pc = head_inst_i[0].pc;
    offset         = '0;
    slot           = '0;
    last_taken     = '0;
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      if (take[k]) begin
        last_taken = 2'(k);
        for (int u = 0; u < 2; u++) begin
          if (u == 0 || head_inst_i[k].cracked) begin
            group.uop[slot]           = head_inst_i[k].uop[u];
            group.uop[slot].pc_offset = offset;
            if (u == 0 && head_inst_i[k].branch) begin
              group.br.valid       = 1'b1;
              group.br.slot        = slot;
              group.br.kind        = head_inst_i[k].kind;
              group.br.pred_taken  = head_inst_i[k].pred_taken;
              group.br.pred_target = head_inst_i[k].pred_target;
              group.br.meta        = head_inst_i[k].meta;
              group.br.rvc         = head_inst_i[k].rvc;
            end
            slot = slot + 1'b1;
          end
        end
        offset           = offset + (head_inst_i[k].rvc ? 4'd2 : 4'd4);
        group.ends_taken = head_inst_i[k].pred_taken;
        group.serial     = group.serial || head_inst_i[k].serial;
      end
    end
    group.length = offset;
  end

  // ==========================================================================
  // SIDE STEERING
  // ==========================================================================
  logic        branch_side;
  group_need_t need;
  disp_group_t steered;

  assign branch_side = (bq_free_i[1] > bq_free_i[0]);

  always_comb begin
    logic [ISU_CNT_W:0] score0;
    logic [ISU_CNT_W:0] score1;
    logic               side;
    logic [1:0][1:0]    mem_side;

    mem_side         = '0;
    steered          = group;
    need             = '0;
    need.branch      = group.br.valid;
    need.branch_side = branch_side;
    for (int s = 0; s < SLOTS; s++) begin
      score0 = {1'b0, isu_free_i[0]} + (ISU_CNT_W + 1)'(need.side[1]);
      score1 = {1'b0, isu_free_i[1]} + (ISU_CNT_W + 1)'(need.side[0]);
      unique case (group.uop[s].fu)
        FU_MUL, FU_DIV, FU_SYS: side = 1'b0;
        FU_LD, FU_STA: begin
          // Spread the group's memory ops over both load-store ports
          if (mem_side[0] != mem_side[1]) begin
            side = (mem_side[0] > mem_side[1]);
          end else begin
            side = (score1 > score0);
          end
        end
        default:                side = (score1 > score0);
      endcase
      if (group.uop[s].valid && (group.uop[s].fu == FU_LD || group.uop[s].fu == FU_STA)) begin
        mem_side[side] = mem_side[side] + 2'd1;
      end
      if (group.br.valid && group.br.slot == SLOT_W'(s)) begin
        side = branch_side;
      end
      steered.uop[s].side = side;
      if (group.uop[s].valid) begin
        need.side[side] = need.side[side] + 1'b1;
        if (group.uop[s].dst_valid && !group.uop[s].dst.is_fp) begin
          need.int_dst = need.int_dst + 1'b1;
        end
        if (group.uop[s].dst_valid && group.uop[s].dst.is_fp) begin
          need.fp_dst = need.fp_dst + 1'b1;
        end
        if (group.uop[s].fu == FU_LD) begin
          need.loads = need.loads + 1'b1;
        end
        if (group.uop[s].fu == FU_STA) begin
          need.stores = need.stores + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // G2 REGISTER AND RESOURCE CHECK
  // ==========================================================================
  disp_group_t g2_group_q;
  group_need_t g2_need_q;
  logic [1:0]  g2_insts_q;
  logic        g2_valid_q;
  logic        serial_wait_q;
  logic        resources_ok;
  logic        serial_block;
  logic        fire;
  logic        load;

  assign resources_ok = (gct_free_i != '0)
                        && (free_int_i >= PREG_W'(g2_need_q.int_dst))
                        && (free_fp_i >= PREG_W'(g2_need_q.fp_dst))
                        && (isu_free_i[0] >= ISU_CNT_W'(g2_need_q.side[0]))
                        && (isu_free_i[1] >= ISU_CNT_W'(g2_need_q.side[1]))
                        && (!g2_need_q.branch || bq_free_i[g2_need_q.branch_side] != '0)
                        && (lq_free_i >= (LSQ_IDX_W + 1)'(g2_need_q.loads))
                        && (sq_free_i >= (LSQ_IDX_W + 1)'(g2_need_q.stores));
  assign serial_block = serial_wait_q && !gct_empty_i;
  assign fire         = g2_valid_q && resources_ok && !serial_block && !flush_any;
  assign load         = take[0] && (!g2_valid_q || fire) && !flush_any;
  assign pop_o        = load ? (last_taken + 2'd1) : 2'd0;

  always_comb begin
    dispatch_o       = g2_group_q;
    dispatch_o.valid = fire;
  end
  assign group_insts_o = g2_insts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g2_valid_q     <= 1'b0;
      serial_wait_q  <= 1'b0;
      scalar_count_q <= '0;
    end else begin
      if (flush_any) begin
        g2_valid_q <= 1'b0;
      end else if (load) begin
        g2_valid_q <= 1'b1;
      end else if (fire) begin
        g2_valid_q <= 1'b0;
      end

      if (flush_any) begin
        serial_wait_q <= 1'b0;
      end else if (fire && g2_group_q.serial) begin
        serial_wait_q <= 1'b1;
      end else if (gct_empty_i) begin
        serial_wait_q <= 1'b0;
      end

      // Decode redirects leave the scalar count alone
      if (gct_flush_valid_i) begin
        scalar_count_q <= gct_flush_scalar_i ? 2'd3 : 2'd0;
      end else if (fxu_redirect_valid_i) begin
        scalar_count_q <= '0;
      end else if (load && scalar_count_q != '0) begin
        scalar_count_q <= scalar_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      g2_group_q <= steered;
      g2_need_q  <= need;
      g2_insts_q <= last_taken;
    end
  end

endmodule
