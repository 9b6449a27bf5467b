// Transaction-level model of the register mapper, written from the renaming rules.
package map_model_pkg;

  import enc_pkg::*;

  // ==========================================================================
  // GROUP RECORD
  // ==========================================================================
  class map_group;
    disp_group_t grp;
    gct_tag_t    tag;
    int          born;
    bit [2:0]    live;
    int          pdst [3];
    bit          resolved;
    bq_id_t      bq;
    int          snap_int [32];
    int          snap_fp [32];
  endclass

  // ==========================================================================
  // MODEL
  // ==========================================================================
  class map_model;
    int       spec_int [32];
    int       spec_fp [32];
    int       arch_int [32];
    int       arch_fp [32];
    int       free_int [$];
    int       free_fp [$];
    map_group inflight [$];

    function new();
      reset();
    endfunction

    // Reset mapping xN -> N, fN -> N, the rest free in ascending order
    function void reset();
      free_int.delete();
      free_fp.delete();
      inflight.delete();
      for (int r = 0; r < 32; r++) begin
        spec_int[r] = r;
        arch_int[r] = r;
        spec_fp[r]  = r;
        arch_fp[r]  = r;
      end
      for (int p = 32; p < NUM_PREG_INT; p++) free_int.push_back(p);
      for (int p = 32; p < NUM_PREG_FP; p++) free_fp.push_back(p);
    endfunction

    function int lookup(lreg_t r, int map_int [32], int map_fp [32]);
      if (r.is_fp) return map_fp[r.idx];
      if (r.idx == 0) return 0;
      return map_int[r.idx];
    endfunction

    // Rename one group; fills psrc and pdst of the returned expectation.
    // Every micro-op reads its sources as they were before its instruction.
    function map_group dispatch(disp_group_t g, gct_tag_t tag, int cycle, bq_id_t bq,
                                output int psrc [3][3]);
      map_group m;
      lreg_t    src;
      int       inst_int [32];
      int       inst_fp [32];
      m        = new();
      m.grp    = g;
      m.tag    = tag;
      m.born   = cycle;
      m.bq     = bq;
      m.live   = '0;
      for (int k = 0; k < 3; k++) begin
        m.pdst[k] = 0;
        for (int s = 0; s < 3; s++) psrc[k][s] = 0;
        if (!g.uop[k].valid) continue;
        m.live[k] = 1'b1;
        if (g.uop[k].first) begin
          inst_int = spec_int;
          inst_fp  = spec_fp;
        end
        for (int s = 0; s < 3; s++) begin
          src = (s == 0) ? g.uop[k].src1 : (s == 1) ? g.uop[k].src2 : g.uop[k].src3;
          psrc[k][s] = lookup(src, inst_int, inst_fp);
        end
        if (g.uop[k].dst_valid) begin
          if (g.uop[k].dst.is_fp) begin
            m.pdst[k] = free_fp.pop_front();
            spec_fp[g.uop[k].dst.idx] = m.pdst[k];
          end else if (g.uop[k].dst.idx != 0) begin
            m.pdst[k] = free_int.pop_front();
            spec_int[g.uop[k].dst.idx] = m.pdst[k];
          end
        end
        if (g.br.valid && g.br.slot == k) begin
          m.snap_int = spec_int;
          m.snap_fp  = spec_fp;
        end
      end
      inflight.push_back(m);
      return m;
    endfunction

    // Registers given out by slot k of group m, in allocation order
    function void returned(map_group m, int k, ref int ints [$], ref int fps [$]);
      if (!m.live[k] || !m.grp.uop[k].dst_valid) return;
      if (m.grp.uop[k].dst.is_fp) fps.push_back(m.pdst[k]);
      else if (m.grp.uop[k].dst.idx != 0) ints.push_back(m.pdst[k]);
    endfunction

    // Mispredict of the branch of inflight[pos]
    function void mispredict(int pos);
      map_group m;
      int       ints [$];
      int       fps [$];
      m = inflight[pos];
      for (int k = m.grp.br.slot + 1; k < 3; k++) begin
        returned(m, k, ints, fps);
        m.live[k] = 1'b0;
      end
      for (int i = pos + 1; i < inflight.size(); i++) begin
        for (int k = 0; k < 3; k++) returned(inflight[i], k, ints, fps);
      end
      while (inflight.size() > pos + 1) void'(inflight.pop_back());
      spec_int   = m.snap_int;
      spec_fp    = m.snap_fp;
      m.resolved = 1'b1;
      free_int   = {ints, free_int};
      free_fp    = {fps, free_fp};
    endfunction

    // Any other flush: everything in flight returns, the committed map rules
    function void flush();
      int ints [$];
      int fps [$];
      foreach (inflight[i]) begin
        for (int k = 0; k < 3; k++) returned(inflight[i], k, ints, fps);
      end
      inflight.delete();
      spec_int = arch_int;
      spec_fp  = arch_fp;
      free_int = {ints, free_int};
      free_fp  = {fps, free_fp};
    endfunction

    // Oldest group completes; replaced registers go to the free-list tail
    function map_group complete();
      map_group m;
      m = inflight.pop_front();
      for (int k = 0; k < 3; k++) begin
        if (!m.live[k] || !m.grp.uop[k].dst_valid) continue;
        if (m.grp.uop[k].dst.is_fp) begin
          free_fp.push_back(arch_fp[m.grp.uop[k].dst.idx]);
          arch_fp[m.grp.uop[k].dst.idx] = m.pdst[k];
        end else if (m.grp.uop[k].dst.idx != 0) begin
          free_int.push_back(arch_int[m.grp.uop[k].dst.idx]);
          arch_int[m.grp.uop[k].dst.idx] = m.pdst[k];
        end
      end
      return m;
    endfunction

    // Every register free, architected or held, exactly once
    function bit owners_ok();
      int int_seen [NUM_PREG_INT];
      int fp_seen [NUM_PREG_FP];
      int ints [$];
      int fps [$];
      foreach (int_seen[p]) int_seen[p] = 0;
      foreach (fp_seen[p]) fp_seen[p] = 0;
      foreach (free_int[i]) int_seen[free_int[i]]++;
      foreach (free_fp[i]) fp_seen[free_fp[i]]++;
      for (int r = 1; r < 32; r++) int_seen[arch_int[r]]++;
      for (int r = 0; r < 32; r++) fp_seen[arch_fp[r]]++;
      foreach (inflight[i]) begin
        for (int k = 0; k < 3; k++) returned(inflight[i], k, ints, fps);
      end
      foreach (ints[i]) int_seen[ints[i]]++;
      foreach (fps[i]) fp_seen[fps[i]]++;
      if (int_seen[0] != 0) return 0;
      for (int p = 1; p < NUM_PREG_INT; p++) if (int_seen[p] != 1) return 0;
      for (int p = 0; p < NUM_PREG_FP; p++) if (fp_seen[p] != 1) return 0;
      return 1;
    endfunction

  endclass

endpackage
