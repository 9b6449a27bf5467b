// Records of the issue unit's transaction-level model.
package tb_isu_pkg;

  import enc_pkg::*;

  typedef enum int {
    CLASS_NONE,
    CLASS_ALU,
    CLASS_MUL,
    CLASS_LOAD,
    CLASS_FMA,
    CLASS_FMISC,
    CLASS_DIV,
    CLASS_FDIV
  } wake_class_e;

  typedef enum int {
    TB_PORT_FX,
    TB_PORT_LS,
    TB_PORT_FP
  } tb_port_e;

  // One micro-op as the model sees it
  class op_rec;
    int          id;
    int          seq;             // program order
    int          slot;
    bit          side;
    fu_e         fu;
    op_t         opcode;
    bit          entered;
    bit          at_head;
    bit          exc;
    bit          dst_valid;
    bit          dst_fp;
    int          pdst;
    bit          src_valid [3];
    bit          src_fp    [3];
    int          psrc      [3];
    op_rec       producer  [3];
    gct_tag_t    gct;

    int          d3_cycle = -1;
    bit          removed;
    int          removed_at = -1;
    int          sel_ok = -1;      // last selection that was not killed
    int          sel_last = -1;
    bit          rf_pending;       // selected, kill not yet known
    bit          held;
    int          free_at = -1;     // cycle at whose end the entry is released
    int          kills;
    int          killed_at = -1;
    int          issues;

    // Load data events: issue or recycle
    int          event_time [$];
    bit          event_reject [$];
    bit          event_decided [$];
    int          force_rejects;

    int          announce = -1;
    bit          finished;
    bit          recycle_queued;

    // Branch
    bit          has_bq;
    bq_id_t      bq_id;
    bit          pred_taken;
    vaddr_t      pred_target;
    bp_meta_t    meta;
    vaddr_t      pc;
    br_kind_e    kind;
    bit          resolved;
    bit          taken;
    vaddr_t      target;
    bit          mispredict;

    function wake_class_e wake_class();
      unique case (fu)
        FU_ALU, FU_BR, FU_SYS: return dst_valid ? CLASS_ALU : CLASS_NONE;
        FU_MUL: return dst_valid ? CLASS_MUL : CLASS_NONE;
        FU_LD: return dst_valid ? CLASS_LOAD : CLASS_NONE;
        FU_FMA: return dst_valid ? CLASS_FMA : CLASS_NONE;
        FU_FMISC: return dst_valid ? CLASS_FMISC : CLASS_NONE;
        FU_DIV: return CLASS_DIV;
        FU_FDIV: return CLASS_FDIV;
        default: return CLASS_NONE;
      endcase
    endfunction

    function tb_port_e port();
      unique case (fu)
        FU_LD, FU_STA: return TB_PORT_LS;
        FU_FMA, FU_FMISC, FU_FDIV: return TB_PORT_FP;
        FU_STD: return ((src_valid[0] && src_fp[0]) || (src_valid[1] && src_fp[1])) ?
                       TB_PORT_FP : TB_PORT_FX;
        default: return TB_PORT_FX;
      endcase
    endfunction

    function int latency();
      unique case (wake_class())
        CLASS_ALU: return LAT_ALU;
        CLASS_MUL: return LAT_MUL;
        CLASS_LOAD: return LAT_LOAD;
        CLASS_FMA: return LAT_FMA;
        CLASS_FMISC: return LAT_FMISC;
        default: return 0;
      endcase
    endfunction

    // Data event that feeds a consumer selected in cycle t
    function int enabling_event(int t);
      int found;
      found = -1;
      foreach (event_time[i]) begin
        if (event_time[i] + LAT_LOAD <= t) begin
          found = i;
        end
      end
      return found;
    endfunction

    // Producer's value can be woken for a consumer selected in cycle t; a
    // reject counts once it is known (its A3 at or before t)
    function bit value_ready(int t);
      int e;
      unique case (wake_class())
        CLASS_LOAD: begin
          e = enabling_event(t);
          if (e < 0) return 1'b0;
          if (event_decided[e] && event_reject[e]) return 1'b0;
          return 1'b1;
        end
        CLASS_DIV, CLASS_FDIV: return (announce >= 0) && (announce + 1 <= t);
        CLASS_NONE: return 1'b1;
        default: return (sel_ok >= 0) && (sel_ok + latency() <= t);
      endcase
    endfunction

    function bit older_than(op_rec other);
      return seq < other.seq;
    endfunction
  endclass

  // One dispatch group
  class grp_rec;
    gct_tag_t gct;
    vaddr_t   start_pc;
    op_rec    ops [$];
    bit       has_bq;
    int       br_slot;
    bit       in_d3;
  endclass

endpackage
