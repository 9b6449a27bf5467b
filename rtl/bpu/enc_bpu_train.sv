// BTB training: read, modify and write one set per update around the searches.
module enc_bpu_train
  import enc_pkg::*;
  import enc_bpu_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  /* verilator lint_off UNUSEDSIGNAL */  // mispredict and redirect metadata do not change the BTB
  input  bp_train_t                    train_i,
  input  idu_redirect_t                idu_redirect_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                         read_req_o,
  output btb_set_t                     read_set_o,
  input  logic                         read_grant_i,
  input  btb_entry_t    [BTB_WAYS-1:0] read_data_i,
  output logic                         write_req_o,
  output btb_write_t                   write_o,
  input  logic                         write_grant_i,
  output logic                         sdt_update_o,
  output vaddr_t                       sdt_update_pc_o,
  output logic                         sdt_update_taken_o
);

  // ==========================================================================
  // UPDATE QUEUE
  // ==========================================================================
  btb_update_t                    queue_q        [UPDATE_DEPTH];
  logic        [UPDATE_PTR_W-1:0] queue_head_q;
  logic        [UPDATE_PTR_W-1:0] queue_tail_q;
  logic        [  UPDATE_PTR_W:0] queue_count_q;
  logic                           train_push;
  logic                           train_surprise;
  logic                           install_push;
  logic                           install_room;
  btb_update_t                    train_update;
  btb_update_t                    install_update;
  logic                           queue_pop;

  // Not-taken branches the BTB missed are left out, so they cost no slot,
  // unless the surprise table sent them the wrong way.
  // A correct prediction that would leave the entry as it is costs none
  // either, because every update takes a search slot of the BTB.
  assign train_surprise = (train_i.kind == BRK_COND) && !train_i.taken && train_i.mispredict
                          && train_i.meta.sdt_taken;
  assign train_push = train_i.valid && (train_i.kind != BRK_NONE)
                      && (train_i.taken || train_i.meta.btb_hit || train_surprise)
                      && !(train_i.meta.btb_hit && !train_i.mispredict
                           && ((train_i.kind != BRK_COND)
                               || (train_i.taken && train_i.meta.btb_ctr == 2'b11)
                               || (!train_i.taken && train_i.meta.btb_ctr == 2'b00)))
                      && (queue_count_q != (UPDATE_PTR_W + 1)'(UPDATE_DEPTH));

  // A JAL found at decode is installed at once, because it never trains
  assign install_room = (queue_count_q + (UPDATE_PTR_W + 1)'(train_push))
                        < (UPDATE_PTR_W + 1)'(UPDATE_DEPTH);
  assign install_push = idu_redirect_i.valid && idu_redirect_i.taken && !idu_redirect_i.stop
                        && (idu_redirect_i.br_kind inside {BRK_JAL, BRK_CALL})
                        && install_room;

  always_comb begin
    train_update          = '0;
    train_update.pc       = train_i.pc;
    train_update.kind     = train_i.kind;
    train_update.rvc      = train_i.rvc;
    train_update.taken    = train_i.taken;
    train_update.surprise = train_surprise;
    train_update.target   = train_i.target;

    install_update        = '0;
    install_update.pc     = idu_redirect_i.br_pc;
    install_update.kind   = idu_redirect_i.br_kind;
    install_update.rvc    = idu_redirect_i.rvc;
    install_update.taken  = 1'b1;
    install_update.target = idu_redirect_i.pc;
  end

  always_ff @(posedge clk_i) begin
    if (train_push) begin
      queue_q[queue_tail_q] <= train_update;
    end
    if (install_push) begin
      queue_q[queue_tail_q+UPDATE_PTR_W'(train_push)] <= install_update;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      queue_tail_q <= queue_tail_q + UPDATE_PTR_W'(train_push) + UPDATE_PTR_W'(install_push);
      queue_head_q <= queue_head_q + UPDATE_PTR_W'(queue_pop);
      queue_count_q <= queue_count_q + (UPDATE_PTR_W + 1)'(train_push)
                       + (UPDATE_PTR_W + 1)'(install_push) - (UPDATE_PTR_W + 1)'(queue_pop);
    end
  end

  // ==========================================================================
  // READ (U0)
  // ==========================================================================
  logic        [1:0] write_count_q;
  logic              modify_valid_q;
  btb_update_t       modify_q;

  // Issue only when the write buffer can take the result
  assign read_req_o = (queue_count_q != '0)
                      && ((write_count_q + 2'(modify_valid_q)) < 2'(WRITE_DEPTH));
  assign read_set_o = btb_set_of(queue_q[queue_head_q].pc);
  assign queue_pop = read_req_o && read_grant_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      modify_valid_q <= 1'b0;
    end else begin
      modify_valid_q <= queue_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      modify_q <= queue_q[queue_head_q];
    end
  end

  // ==========================================================================
  // MODIFY (U1)
  // ==========================================================================
  btb_write_t                write_q      [WRITE_DEPTH];
  logic                      write_head_q;
  logic                      write_tail_q;
  logic       [         1:0] victim_q;
  btb_entry_t [BTB_WAYS-1:0] view;
  btb_set_t                  modify_set;
  logic       [BTB_WAYS-1:0] match;
  logic       [BTB_WAYS-1:0] empty_way;
  logic                      write_push;
  btb_write_t                write_new;

  assign modify_set = btb_set_of(modify_q.pc);

  // Writes still waiting in the buffer are newer than the array
  always_comb begin
    view = read_data_i;
    for (int slot = 0; slot < WRITE_DEPTH; slot++) begin
      if ((write_count_q > 2'(slot)) && (write_q[write_head_q^slot[0]].set == modify_set)) begin
        for (int way = 0; way < BTB_WAYS; way++) begin
          if (write_q[write_head_q^slot[0]].way[way]) begin
            view[way] = write_q[write_head_q^slot[0]].entry;
          end
        end
      end
    end
  end

  always_comb begin
    for (int way = 0; way < BTB_WAYS; way++) begin
      match[way] = view[way].valid && (view[way].tag == btb_tag_of(modify_q.pc)) &&
          (view[way].slot == btb_slot_of(modify_q.pc));
      empty_way[way] = !view[way].valid;
    end
  end

  always_comb begin
    btb_entry_t entry;
    logic [1:0] counter;

    write_push    = 1'b0;
    write_new     = '0;
    write_new.set = modify_set;
    entry         = '0;
    counter       = '0;

    if (match != '0) begin
      // Update the branch in place
      for (int way = BTB_WAYS - 1; way >= 0; way--) begin
        if (match[way]) begin
          entry         = view[way];
          write_new.way = BTB_WAYS'(1) << way;
        end
      end
      counter = entry.ctr;
      if (modify_q.kind == BRK_COND) begin
        if (modify_q.taken && (counter != 2'b11)) begin
          counter = counter + 1'b1;
        end else if (!modify_q.taken && (counter != 2'b00)) begin
          counter = counter - 1'b1;
        end
      end else begin
        counter = 2'b11;
      end
      write_push = (counter != entry.ctr) || (modify_q.kind != entry.kind)
                   || (modify_q.rvc != entry.rvc)
                   || (modify_q.taken && (entry.target != modify_q.target[BTB_TARGET_W:1]));
      entry.ctr = counter;
      entry.kind = modify_q.kind;
      entry.rvc = modify_q.rvc;
      if (modify_q.taken) begin
        entry.target = modify_q.target[BTB_TARGET_W:1];
      end
    end else if (modify_q.taken || modify_q.surprise) begin
      // Install into an empty way, else the round-robin victim
      write_new.way = BTB_WAYS'(1) << victim_q;
      for (int way = BTB_WAYS - 1; way >= 0; way--) begin
        if (empty_way[way]) begin
          write_new.way = BTB_WAYS'(1) << way;
        end
      end
      entry.valid  = 1'b1;
      entry.tag    = btb_tag_of(modify_q.pc);
      entry.slot   = btb_slot_of(modify_q.pc);
      entry.kind   = modify_q.kind;
      entry.rvc    = modify_q.rvc;
      entry.ctr    = (modify_q.kind != BRK_COND) ? 2'b11 : (modify_q.taken ? 2'b10 : 2'b01);
      entry.target = modify_q.target[BTB_TARGET_W:1];
      write_push   = 1'b1;
    end

    write_new.entry = entry;
    write_push      = write_push && modify_valid_q;
  end

  // The surprise table follows the high bit of each conditional counter,
  // and an install sets it
  always_comb begin
    logic old_high;

    old_high = 1'b0;
    for (int way = 0; way < BTB_WAYS; way++) begin
      if (match[way]) begin
        old_high = view[way].ctr[1];
      end
    end
    sdt_update_pc_o = modify_q.pc;
    sdt_update_taken_o = write_new.entry.ctr[1];
    sdt_update_o       = write_push && (modify_q.kind == BRK_COND)
                         && ((match == '0) || (write_new.entry.ctr[1] != old_high));
  end

  // ==========================================================================
  // WRITE BUFFER
  // ==========================================================================
  logic write_pop;

  assign write_req_o = (write_count_q != '0);
  assign write_o     = write_q[write_head_q];
  assign write_pop   = write_req_o && write_grant_i;

  always_ff @(posedge clk_i) begin
    if (write_push) begin
      write_q[write_tail_q] <= write_new;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_head_q  <= 1'b0;
      write_tail_q  <= 1'b0;
      write_count_q <= '0;
      victim_q      <= '0;
    end else begin
      if (write_push) begin
        write_tail_q <= !write_tail_q;
      end
      if (write_pop) begin
        write_head_q <= !write_head_q;
      end
      write_count_q <= write_count_q + 2'(write_push) - 2'(write_pop);
      if (write_push && (match == '0)) begin
        victim_q <= victim_q + 1'b1;
      end
    end
  end

endmodule
