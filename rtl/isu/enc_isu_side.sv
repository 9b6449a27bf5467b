// One issue side: entries, source wakeup, request and select for FX, LS and FP.
module enc_isu_side
  import enc_pkg::*;
  import enc_isu_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  flush_i,
  // Shared interface structs: only some of their fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input  redirect_t                             redirect_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  gct_tag_t                              gct_head_i,
  input  logic      [SLOTS-1:0]                 alloc_valid_i,
  input  ren_uop_t  [SLOTS-1:0]                 alloc_rop_i,
  input  logic      [SLOTS-1:0][NUM_SRC-1:0]    alloc_ready_i,
  input  shadow_t   [SLOTS-1:0][NUM_SRC-1:0]    alloc_shadow_i,
  input  wake_bus_t [NUM_BUSES-1:0]             wake_i,
  input  shadow_t                               reject_i,
  input  shadow_t                               confirm_i,
  input  logic      [NUM_LS_PIPES-1:0]          reject_pipe_i,
  input  logic      [NUM_WAKE_CLASSES-1:0]      fx_block_next_i,
  input  logic      [NUM_WAKE_CLASSES-1:0]      fp_block_next_i,
  input  logic                                  ls_block_i,
  input  logic                                  fp_take_i,
  output select_t                               fx_select_o,
  output select_t                               ls_select_o,
  output select_t                               fp_select_o,
  output wake_bus_t [1:0]                       fx_wake_o,      // ALU result of the first and second FX pick
  output logic      [ISU_CNT_W-1:0]             used_early_o,   // entries kept, before select releases
  output logic      [NUM_PORT_CLASSES-1:0]      select_free_o   // a port's pick leaves its entry now
);

  localparam int unsigned DEPTH = ISU_DEPTH;

  // ==========================================================================
  // ENTRY STATE
  // ==========================================================================
  logic     [DEPTH-1:0]                valid_q;
  logic     [DEPTH-1:0]                issued_q;
  logic     [DEPTH-1:0][NUM_SRC-1:0]   ready_q;
  shadow_t  [DEPTH-1:0][NUM_SRC-1:0]   shadow_q;
  port_e    [DEPTH-1:0]                port_q;
  wake_e    [DEPTH-1:0]                wake_q;
  logic     [DEPTH-1:0]                at_head_q;
  logic     [NUM_PORT_CLASSES-1:0][DEPTH-1:0] request_q;
  isu_tag_t [DEPTH-1:0]                tag_q;      // payload lives in the arrays

  logic     [DEPTH-1:0]                valid_d;
  logic     [DEPTH-1:0]                valid_kept;
  logic     [DEPTH-1:0]                issued_d;
  logic     [DEPTH-1:0][NUM_SRC-1:0]   ready_d;
  shadow_t  [DEPTH-1:0][NUM_SRC-1:0]   shadow_d;

  // Ops in RF, still open to a kill
  logic     [NUM_PORT_CLASSES-1:0]     rf_valid_q;
  entry_t   [NUM_PORT_CLASSES-1:0]     rf_entry_q;
  shadow_t  [NUM_PORT_CLASSES-1:0]     rf_shadow_q;

  // ==========================================================================
  // ALLOCATION
  // ==========================================================================
  logic [SLOTS-1:0][DEPTH-1:0] alloc_onehot;

  always_comb begin
    logic [DEPTH-1:0] available;
    available    = ~valid_q;
    alloc_onehot = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (alloc_valid_i[k] && !flush_i) begin
        for (int e = DEPTH - 1; e >= 0; e--) begin
          if (available[e]) begin
            alloc_onehot[k] = '0;
            alloc_onehot[k][e] = 1'b1;
          end
        end
        available = available & ~alloc_onehot[k];
      end
    end
  end

  // ==========================================================================
  // SOURCE READY AND SHADOWS
  // ==========================================================================
  logic    [DEPTH-1:0][NUM_SRC-1:0] src_match;
  shadow_t [DEPTH-1:0][NUM_SRC-1:0] src_wake_shadow;
  logic    [DEPTH-1:0][NUM_SRC-1:0] src_rejected;
  shadow_t [DEPTH-1:0]              entry_shadow;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      preg_t [NUM_SRC-1:0] tag;
      logic  [NUM_SRC-1:0] tag_fp;
      tag[0]    = tag_q[e].psrc1;
      tag[1]    = tag_q[e].psrc2;
      tag[2]    = tag_q[e].psrc3;
      tag_fp    = tag_q[e].src_fp;
      for (int s = 0; s < NUM_SRC; s++) begin
        src_match[e][s]       = 1'b0;
        src_wake_shadow[e][s] = '0;
        for (int b = 0; b < NUM_BUSES; b++) begin
          if (wake_i[b].valid && (wake_i[b].is_fp == tag_fp[s]) && (wake_i[b].preg == tag[s])) begin
            src_match[e][s]       = 1'b1;
            src_wake_shadow[e][s] = src_wake_shadow[e][s] | wake_i[b].shadow;
          end
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      entry_shadow[e] = '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        src_rejected[e][s] = |(shadow_q[e][s] & reject_i);
        entry_shadow[e]    = entry_shadow[e] | shadow_q[e][s];
      end
    end
  end

  // Decided shadow ids per load pipe, from flops only. The reject stays out
  // of the requests and only drops the pick after select (see below).
  logic [DEPTH-1:0][NUM_LS_PIPES-1:0] decided;
  logic [DEPTH-1:0]                   hit_by_reject;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        decided[e][p] = |(entry_shadow[e][p*PHASES+:PHASES] & confirm_i[p*PHASES+:PHASES]);
      end
      hit_by_reject[e] = |(decided[e] & reject_pipe_i);
    end
  end

  // ==========================================================================
  // REQUEST
  // ==========================================================================
  localparam int unsigned PICKS = 2 * NUM_PORT_CLASSES;

  logic [DEPTH-1:0]                        removed;
  logic [NUM_PORT_CLASSES-1:0][DEPTH-1:0]  request_clean;   // no shadow id decided this cycle
  logic [PICKS-1:0][DEPTH-1:0]             grant_all;
  logic [NUM_PORT_CLASSES-1:0][DEPTH-1:0]  grant;
  logic [NUM_PORT_CLASSES-1:0][DEPTH-1:0]  grant_second;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      removed[e] = flush_i || (redirect_i.valid && younger_than(tag_q[e].gct, tag_q[e].slot,
                                                                redirect_i.gct, redirect_i.slot));
    end
    for (int p = 0; p < NUM_PORT_CLASSES; p++) begin
      for (int e = 0; e < DEPTH; e++) begin
        request_clean[p][e] = request_q[p][e] && !(|decided[e]);
      end
    end
  end

  // Every port selects twice from the same matrix: over all requests, and
  // over those that no reject of this cycle can reach
  enc_isu_age #(
    .PORTS(PICKS)
  ) u_age (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .alloc_i   (alloc_onehot),
    .request_i ({request_clean, request_q}),
    .grant_o   (grant_all)
  );

  assign grant        = grant_all[NUM_PORT_CLASSES-1:0];
  assign grant_second = grant_all[PICKS-1:NUM_PORT_CLASSES];

  // A flush or redirect is kept out of the select loop. An entry it removes
  // can still win select in that cycle, but every ready op of its port is
  // then younger still, so nothing live loses the port and the pick is not
  // issued. The load reject is kept out as well. It meets the two picks
  // only after select and chooses the second when the first carries the
  // rejected shadow. The second pick is younger than the first, so a
  // redirect that removes the first also removes the second.

  // ==========================================================================
  // PICK
  // ==========================================================================
  select_t [NUM_PORT_CLASSES-1:0] select_first;
  select_t [NUM_PORT_CLASSES-1:0] select_second;
  logic    [NUM_PORT_CLASSES-1:0] first_hit;
  select_t [NUM_PORT_CLASSES-1:0] select;

  always_comb begin
    for (int p = 0; p < NUM_PORT_CLASSES; p++) begin
      select_first[p]  = '0;
      select_second[p] = '0;
      first_hit[p]     = |(grant[p] & hit_by_reject);
      for (int e = 0; e < DEPTH; e++) begin
        if (grant[p][e]) begin
          select_first[p].valid  = 1'b1;
          select_first[p].live   = !removed[e];
          select_first[p].entry  = ENTRY_W'(e);
          select_first[p].wake   = wake_q[e];
          select_first[p].shadow = entry_shadow[e] & ~confirm_i;
          select_first[p].tag    = tag_q[e];
        end
        if (grant_second[p][e]) begin
          select_second[p].valid    = 1'b1;
          select_second[p].live     = !removed[e];
          select_second[p].replaced = 1'b1;
          select_second[p].entry    = ENTRY_W'(e);
          select_second[p].wake     = wake_q[e];
          select_second[p].shadow   = entry_shadow[e];
          select_second[p].tag      = tag_q[e];
        end
      end
      select[p] = first_hit[p] ? select_second[p] : select_first[p];
    end

    // A recycle takes the whole LS port, so dropping the pick after select
    // equals removing every LS request, and keeps the recycle off the select path
    if (ls_block_i) begin
      select[PORT_LS].valid = 1'b0;
      select[PORT_LS].live  = 1'b0;
    end
  end

  // Single-cycle wakeup of both FX picks on buses of their own, so the
  // reject only gates the two valids and stays off the tag compare
  always_comb begin
    fx_wake_o[0].valid  = select_first[PORT_FX].valid && !first_hit[PORT_FX] &&
                          (select_first[PORT_FX].wake == WAKE_ALU);
    fx_wake_o[0].is_fp  = select_first[PORT_FX].tag.dst_fp;
    fx_wake_o[0].preg   = select_first[PORT_FX].tag.pdst;
    fx_wake_o[0].shadow = select_first[PORT_FX].shadow;
    fx_wake_o[1].valid  = select_second[PORT_FX].valid && first_hit[PORT_FX] &&
                          (select_second[PORT_FX].wake == WAKE_ALU);
    fx_wake_o[1].is_fp  = select_second[PORT_FX].tag.dst_fp;
    fx_wake_o[1].preg   = select_second[PORT_FX].tag.pdst;
    fx_wake_o[1].shadow = select_second[PORT_FX].shadow;
  end

  assign fx_select_o = select[PORT_FX];
  assign ls_select_o = select[PORT_LS];
  assign fp_select_o = select[PORT_FP];

  // ==========================================================================
  // ISSUE, KILL AND RELEASE
  // ==========================================================================
  logic [NUM_PORT_CLASSES-1:0] issued_now;
  logic [NUM_PORT_CLASSES-1:0] port_open;
  logic [DEPTH-1:0]            issue_entry;     // picked, issued and live
  logic [DEPTH-1:0]            keep_entry;      // has a shadow, stays until RF

  assign issued_now[PORT_FX] = select[PORT_FX].live;
  assign issued_now[PORT_LS] = select[PORT_LS].live;
  assign issued_now[PORT_FP] = select[PORT_FP].live && fp_take_i;

  assign port_open[PORT_FX] = 1'b1;
  assign port_open[PORT_LS] = !ls_block_i;
  assign port_open[PORT_FP] = fp_take_i;

  // The entry bits are updated from the one-hot picks and per-entry terms,
  // so the encoded entry index stays off the loop into the next requests
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      logic picked;
      picked = 1'b0;
      for (int p = 0; p < NUM_PORT_CLASSES; p++) begin
        picked = picked | ((first_hit[p] ? grant_second[p][e] : grant[p][e]) && port_open[p]);
      end
      issue_entry[e] = picked && !removed[e];
      keep_entry[e]  = |(entry_shadow[e] & ~confirm_i);
    end
  end

  // Released picks never overlap the other valid changes: a removed pick is
  // not live, an entry in RF cannot be picked and new entries were free.
  always_comb begin
    for (int p = 0; p < NUM_PORT_CLASSES; p++) begin
      select_free_o[p] = issued_now[p] && !(|select[p].shadow);
    end
  end

  always_comb begin
    valid_d  = valid_q;
    issued_d = issued_q;
    ready_d  = ready_q;
    shadow_d = shadow_q;

    // Source wakeup, reject and confirm
    for (int e = 0; e < DEPTH; e++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (src_match[e][s]) begin
          ready_d[e][s]  = 1'b1;
          shadow_d[e][s] = src_wake_shadow[e][s];
        end else if (src_rejected[e][s]) begin
          ready_d[e][s]  = 1'b0;
          shadow_d[e][s] = '0;
        end else begin
          shadow_d[e][s] = shadow_q[e][s] & ~confirm_i;
        end
      end
    end

    // Ops past their kill point leave; killed ops wait to be selected again
    for (int p = 0; p < NUM_PORT_CLASSES; p++) begin
      if (rf_valid_q[p]) begin
        if (|(rf_shadow_q[p] & reject_i)) begin
          issued_d[rf_entry_q[p]] = 1'b0;
        end else begin
          valid_d[rf_entry_q[p]] = 1'b0;
        end
      end
    end

    // An op selected with no shadow can never be cancelled
    for (int e = 0; e < DEPTH; e++) begin
      if (issue_entry[e] && keep_entry[e]) begin
        issued_d[e] = 1'b1;
      end
    end

    for (int e = 0; e < DEPTH; e++) begin
      if (removed[e]) begin
        valid_d[e] = 1'b0;
      end
    end

    valid_kept = valid_d;

    // New entries
    for (int k = 0; k < SLOTS; k++) begin
      for (int e = 0; e < DEPTH; e++) begin
        if (alloc_onehot[k][e]) begin
          valid_d[e]  = 1'b1;
          issued_d[e] = 1'b0;
          ready_d[e]  = alloc_ready_i[k];
          shadow_d[e] = alloc_shadow_i[k];
        end
      end
    end

    // Picks that leave their entry now
    for (int e = 0; e < DEPTH; e++) begin
      if (issue_entry[e] && !keep_entry[e]) begin
        valid_d[e] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      issued_q    <= '0;
      ready_q     <= '0;
      shadow_q    <= '0;
      rf_valid_q  <= '0;
      rf_entry_q  <= '0;
      rf_shadow_q <= '0;
    end else begin
      valid_q  <= valid_d;
      issued_q <= issued_d;
      ready_q  <= ready_d;
      shadow_q <= shadow_d;
      for (int p = 0; p < NUM_PORT_CLASSES; p++) begin
        rf_valid_q[p]  <= issued_now[p] && (|select[p].shadow);
        rf_entry_q[p]  <= select[p].entry;
        rf_shadow_q[p] <= select[p].shadow;
      end
    end
  end

  // ==========================================================================
  // CLASS STATE AND REQUESTS
  // ==========================================================================
  // The request of each entry and port is registered, with the next ready
  // bits folded in, so the wakeup and select loop starts at a flop instead
  // of the ready AND.
  port_e [DEPTH-1:0]                       port_d;
  wake_e [DEPTH-1:0]                       wake_d;
  logic  [DEPTH-1:0]                       at_head_d;
  logic  [DEPTH-1:0]                       head_d;     // group is the head now
  logic  [NUM_PORT_CLASSES-1:0][DEPTH-1:0] candidate_d;
  logic  [NUM_PORT_CLASSES-1:0][DEPTH-1:0] request_d;

  always_comb begin
    port_d    = port_q;
    wake_d    = wake_q;
    at_head_d = at_head_q;
    for (int e = 0; e < DEPTH; e++) begin
      head_d[e] = (tag_q[e].gct == gct_head_i);
    end
    for (int k = 0; k < SLOTS; k++) begin
      for (int e = 0; e < DEPTH; e++) begin
        if (alloc_onehot[k][e]) begin
          port_d[e]    = port_of(alloc_rop_i[k].uop);
          wake_d[e]    = wake_of(alloc_rop_i[k].uop);
          at_head_d[e] = alloc_rop_i[k].uop.at_head || (alloc_rop_i[k].uop.fu == FU_SYS);
          head_d[e]    = (alloc_rop_i[k].gct == gct_head_i);
        end
      end
    end

    for (int e = 0; e < DEPTH; e++) begin
      logic open;
      open = valid_d[e] && !issued_d[e] && (!at_head_d[e] || head_d[e]);
      candidate_d[PORT_FX][e] = open && (port_d[e] == PORT_FX) && !fx_block_next_i[wake_d[e]];
      candidate_d[PORT_LS][e] = open && (port_d[e] == PORT_LS);
      candidate_d[PORT_FP][e] = open && (port_d[e] == PORT_FP) && !fp_block_next_i[wake_d[e]];
      for (int p = 0; p < NUM_PORT_CLASSES; p++) begin
        request_d[p][e] = candidate_d[p][e] && (&ready_d[e]);
      end
    end
  end

  // Class bits are control state and reset; the tags are not
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_q      <= '{default: PORT_FX};
      wake_q      <= '{default: WAKE_NONE};
      at_head_q   <= '0;
      request_q   <= '0;
    end else begin
      port_q      <= port_d;
      wake_q      <= wake_d;
      at_head_q   <= at_head_d;
      request_q   <= request_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < SLOTS; k++) begin
      for (int e = 0; e < DEPTH; e++) begin
        if (alloc_onehot[k][e]) begin
          tag_q[e] <= tag_of(alloc_rop_i[k]);
        end
      end
    end
  end

  // ==========================================================================
  // OCCUPANCY
  // ==========================================================================
  // New entries always find room, so they are counted from the slots instead
  // of the allocation. Select releases are added to the free count later,
  // which keeps the count off the select path.
  always_comb begin
    used_early_o = '0;
    for (int e = 0; e < DEPTH; e++) begin
      used_early_o = used_early_o + ISU_CNT_W'(valid_kept[e]);
    end
    for (int k = 0; k < SLOTS; k++) begin
      used_early_o = used_early_o + ISU_CNT_W'(alloc_valid_i[k] && !flush_i);
    end
  end

endmodule
