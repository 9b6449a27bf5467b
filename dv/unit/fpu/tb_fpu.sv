// Testbench of enc_fpu against SoftFloat vectors and directed pipe cases.
module tb_fpu;
  import enc_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned MAX_VECTORS = 32768;
  localparam int unsigned FIRST_PREG = 8;
  localparam int unsigned NUM_FILES = 9;
  localparam int unsigned DIV_TIMEOUT = 100;
  // Issue to dependent issue of a divide or square root on normal operands
  localparam int unsigned DIV_LATENCY_D = 33;
  localparam int unsigned DIV_LATENCY_S = 19;
  localparam int unsigned DIV_LATENCY_SPECIAL = 4;

  typedef struct packed {
    logic [7:0]  marker;
    logic [7:0]  op;
    logic [7:0]  size;
    logic [7:0]  rm;
    logic [7:0]  frm;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [63:0] integer_operand;
    logic [63:0] result;
    logic [7:0]  fflags;
    logic [7:0]  illegal;
  } vector_t;

  // ==========================================================================
  // CLOCK, RESET AND DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  csr_state_t                    gct_csr;
  flush_t                        gct_flush;
  redirect_t                     fxu_redirect;
  issue_t                        isu_fp_issue;
  logic                          isu_fp_kill;
  xlen_t                         fxu_fpu_operand;
  wb_t        [NUM_LS_PIPES-1:0] lsu_wb;
  wb_t                           fpu_fxu_wb;
  std_t                          fpu_lsu_std;
  wakeup_t                       fpu_isu_wakeup;
  finish_t                       fpu_gct_finish;

  enc_fpu u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .gct_csr_i        (gct_csr),
      .gct_flush_i      (gct_flush),
      .fxu_redirect_i   (fxu_redirect),
      .isu_fp_issue_i   (isu_fp_issue),
      .isu_fp_kill_i    (isu_fp_kill),
      .fxu_fpu_operand_i(fxu_fpu_operand),
      .lsu_wb_i         (lsu_wb),
      .fpu_fxu_wb_o     (fpu_fxu_wb),
      .fpu_lsu_std_o    (fpu_lsu_std),
      .fpu_isu_wakeup_o (fpu_isu_wakeup),
      .fpu_gct_finish_o (fpu_gct_finish)
  );

  // ==========================================================================
  // EXPECTED RESULTS
  // ==========================================================================
  typedef struct {
    gct_tag_t          gct;
    logic [SLOT_W-1:0] slot;
    bit                int_dst;
    bit                fp_dst;
    preg_t             pdst;
    xlen_t             result;
    logic [4:0]        fflags;
    bit                divider;
    int                vector;
  } expect_t;

  typedef struct {
    preg_t preg;
    xlen_t data;
    int    vector;
  } fp_check_t;

  // x / x and the square root of x, for x = 2.25, and a root of zero
  typedef struct {
    string     name;
    fp_op_e    op;
    mem_size_e size;
    xlen_t     operand;
    xlen_t     result;
    int        latency;
  } divider_case_t;

  divider_case_t divider_cases[5];

  initial begin
    divider_cases[0] = '{
        "FDIV.D",
        FP_FDIV,
        SIZE_D,
        64'h4002_0000_0000_0000,
        64'h3FF0_0000_0000_0000,
        DIV_LATENCY_D
    };
    divider_cases[1] = '{
        "FSQRT.D",
        FP_FSQRT,
        SIZE_D,
        64'h4002_0000_0000_0000,
        64'h3FF8_0000_0000_0000,
        DIV_LATENCY_D
    };
    divider_cases[2] = '{
        "FDIV.S",
        FP_FDIV,
        SIZE_W,
        64'hFFFF_FFFF_4010_0000,
        64'hFFFF_FFFF_3F80_0000,
        DIV_LATENCY_S
    };
    divider_cases[3] = '{
        "FSQRT.S",
        FP_FSQRT,
        SIZE_W,
        64'hFFFF_FFFF_4010_0000,
        64'hFFFF_FFFF_3FC0_0000,
        DIV_LATENCY_S
    };
    divider_cases[4] = '{"FSQRT.D of zero", FP_FSQRT, SIZE_D, 64'h0, 64'h0, DIV_LATENCY_SPECIAL};
  end

  expect_t                expected                                              [$];
  fp_check_t              fp_checks                                             [$];
  xlen_t                  operand_next;  // integer operand for the op now in RF
  int                     errors;
  int                     checked;
  int                     cycle = 0;
  int                     wakeup_cycle;
  preg_t                  wakeup_preg;
  gct_tag_t               next_gct;
  logic      [SLOT_W-1:0] next_slot;
  preg_t                  next_preg;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  // The integer operand is valid in the op's first execute cycle
  always @(posedge clk) begin
    fxu_fpu_operand <= operand_next;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      while (fp_checks.size() > 0) begin
        fp_check_t check;
        check = fp_checks.pop_front();
        if (u_dut.prf_q[check.preg[5:0]] !== check.data) begin
          fail($sformatf(
               "vector %0d: f%0d holds %h, expected %h",
               check.vector,
               check.preg,
               u_dut.prf_q[check.preg[5:0]],
               check.data
               ));
        end
      end

      if (fpu_isu_wakeup.valid) begin
        wakeup_cycle = cycle;
        wakeup_preg  = fpu_isu_wakeup.preg;
      end

      if (fpu_fxu_wb.valid && !fpu_gct_finish.valid) begin
        fail("integer write without a finish");
      end

      if (fpu_gct_finish.valid) begin
        int found;
        found = -1;
        foreach (expected[i]) begin
          if (found < 0 && expected[i].gct == fpu_gct_finish.gct
              && expected[i].slot == fpu_gct_finish.slot) begin
            found = i;
          end
        end
        if (found < 0) begin
          fail($sformatf(
               "finish of gct %p slot %0d with nothing expected",
               fpu_gct_finish.gct,
               fpu_gct_finish.slot
               ));
        end else begin
          expect_t e;
          e = expected[found];
          expected.delete(found);
          checked++;
          if (e.divider && (cycle - wakeup_cycle != WAKE_AHEAD || wakeup_preg !== e.pdst)) begin
            fail($sformatf(
                 "vector %0d: divider finish %0d cycles after its wakeup of p%0d",
                 e.vector,
                 cycle - wakeup_cycle,
                 wakeup_preg
                 ));
          end
          if (fpu_gct_finish.exc.valid) begin
            fail($sformatf("vector %0d: unexpected exception", e.vector));
          end
          if (fpu_gct_finish.fflags !== e.fflags) begin
            fail($sformatf(
                 "vector %0d: fflags %b, expected %b", e.vector, fpu_gct_finish.fflags, e.fflags
                 ));
          end
          if (e.int_dst && (!fpu_fxu_wb.valid || fpu_fxu_wb.preg !== e.pdst
                            || fpu_fxu_wb.data !== e.result)) begin
            fail($sformatf(
                 "vector %0d: integer result %h to p%0d, expected %h to p%0d",
                 e.vector,
                 fpu_fxu_wb.data,
                 fpu_fxu_wb.preg,
                 e.result,
                 e.pdst
                 ));
          end
          if (!e.int_dst && fpu_fxu_wb.valid) begin
            fail($sformatf("vector %0d: unexpected integer write", e.vector));
          end
          if (e.fp_dst) begin
            fp_checks.push_back('{preg: e.pdst, data: e.result, vector: e.vector});
          end
        end
      end
    end
  end

  int late_finishes = 0;
  int divider_finishes = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && u_dut.late_push) late_finishes++;
    if (rst_n && u_dut.div_finishing) divider_finishes++;
  end

  // ==========================================================================
  // STIMULUS HELPERS
  // ==========================================================================
  task automatic step();
    @(posedge clk);
    #1;
    gct_flush    = '0;
    fxu_redirect = '0;
    isu_fp_issue = '0;
    isu_fp_kill  = '0;
    lsu_wb       = '0;
    operand_next = 'x;
  endtask

  function automatic void alloc_tag(output gct_tag_t gct, output logic [SLOT_W-1:0] slot);
    gct  = next_gct;
    slot = next_slot;
    if (next_slot == SLOT_W'(SLOTS - 1)) begin
      next_slot = '0;
      next_gct  = gct_next(next_gct);
    end else begin
      next_slot++;
    end
  endfunction

  function automatic preg_t alloc_preg();
    preg_t p;
    p = next_preg;
    next_preg = (next_preg == preg_t'(NUM_PREG_FP - 1)) ? preg_t'(FIRST_PREG) : next_preg + 1'b1;
    return p;
  endfunction

  function automatic bit integer_destination(fp_op_e op);
    return op inside {FP_FEQ, FP_FLT, FP_FLE, FP_FCLASS, FP_FMV_X_F, FP_FCVT_W_F, FP_FCVT_WU_F,
                      FP_FCVT_L_F, FP_FCVT_LU_F};
  endfunction

  function automatic bit integer_source(fp_op_e op);
    return op inside {FP_FMV_F_X, FP_FCVT_F_W, FP_FCVT_F_WU, FP_FCVT_F_L, FP_FCVT_F_LU};
  endfunction

  function automatic fu_e unit_of(fp_op_e op);
    if (op inside {FP_FADD, FP_FSUB, FP_FMUL, FP_FMADD, FP_FMSUB, FP_FNMSUB, FP_FNMADD}) begin
      return FU_FMA;
    end
    return (op inside {FP_FDIV, FP_FSQRT}) ? FU_FDIV : FU_FMISC;
  endfunction

  // Wait for the divider's finish before the next op is issued
  task automatic wait_divider();
    int waited;
    waited = 0;
    while (expected.size() != 0 && waited < DIV_TIMEOUT) begin
      step();
      waited++;
    end
    if (expected.size() != 0) begin
      fail($sformatf("divider op %0d never finished", expected[0].vector));
      expected.delete();
    end
  endtask

  // Load both operands through the LS ports, in the op's RF cycle or the one before
  task automatic run_vector(vector_t v, int index, bit same_cycle);
    issue_t  issue;
    preg_t   reg_a;
    preg_t   reg_b;
    fp_op_e  op;
    expect_t e;
    preg_t   reg_c;
    op    = fp_op_e'(v.op);
    reg_a = alloc_preg();
    reg_b = alloc_preg();
    reg_c = alloc_preg();
    if (unit_of(op) == FU_FMA) begin
      lsu_wb[0] = '{valid: 1'b1, is_fp: 1'b1, preg: reg_c, data: v.c};
      step();
    end
    lsu_wb[0] = '{valid: 1'b1, is_fp: 1'b1, preg: reg_a, data: v.a};
    lsu_wb[1] = '{valid: 1'b1, is_fp: 1'b1, preg: reg_b, data: v.b};
    if (!same_cycle) begin
      step();
    end

    issue = '0;
    issue.valid = 1'b1;
    issue.rop.uop.valid = 1'b1;
    issue.rop.uop.fu = unit_of(op);
    issue.rop.uop.op = v.op[OP_W-1:0];
    issue.rop.uop.size = mem_size_e'(v.size[1:0]);
    issue.rop.uop.rm = v.rm[2:0];
    issue.rop.uop.src1_valid = 1'b1;
    issue.rop.uop.src1 = '{is_fp: !integer_source(op), idx: 5'd1};
    issue.rop.uop.src2_valid = 1'b1;
    issue.rop.uop.src2 = '{is_fp: 1'b1, idx: 5'd2};
    issue.rop.uop.dst_valid = 1'b1;
    issue.rop.uop.dst = '{is_fp: !integer_destination(op), idx: 5'd3};
    issue.rop.uop.src3_valid = (unit_of(op) == FU_FMA);
    issue.rop.uop.src3 = '{is_fp: 1'b1, idx: 5'd5};
    issue.rop.psrc1 = reg_a;
    issue.rop.psrc2 = reg_b;
    issue.rop.psrc3 = reg_c;
    issue.rop.pdst = integer_destination(op) ? preg_t'($urandom_range(1, 95)) : alloc_preg();
    alloc_tag(issue.rop.gct, issue.rop.slot);
    isu_fp_issue = issue;
    gct_csr.frm  = v.frm[2:0];
    operand_next = v.integer_operand;

    e.divider    = (unit_of(op) == FU_FDIV);
    e.gct        = issue.rop.gct;
    e.slot       = issue.rop.slot;
    e.int_dst    = integer_destination(op);
    e.fp_dst     = !integer_destination(op);
    e.pdst       = issue.rop.pdst;
    e.result     = v.result;
    e.fflags     = v.fflags[4:0];
    e.vector     = index;
    expected.push_back(e);
    step();
    if (e.divider) begin
      wait_divider();
    end
  endtask

  task automatic run_file(string path);
    vector_t vectors[MAX_VECTORS];
    int      count;
    int      skipped;
    for (int i = 0; i < MAX_VECTORS; i++) vectors[i] = '0;
    $readmemh(path, vectors);
    count = 0;
    while (count < MAX_VECTORS && vectors[count].marker == 8'hA5) count++;
    if (count == 0) begin
      fail($sformatf("no vectors read from %s", path));
    end
    // A reserved frm is trapped at decode, so those vectors never reach the unit
    skipped = 0;
    for (int i = 0; i < count; i++) begin
      if (vectors[i].illegal[0]) begin
        skipped++;
      end else begin
        run_vector(vectors[i], i, 1'($urandom_range(0, 1)));
      end
    end
    repeat (6) step();
    if (expected.size() != 0) begin
      fail($sformatf("%s: %0d ops never finished", path, expected.size()));
      expected.delete();
    end
    $display("%s: %0d vectors, %0d with a reserved frm not issued", path, count, skipped);
  endtask

  // FP store data leaves in the STD's execute cycle, as stored
  task automatic test_store_data(int count);
    for (int n = 0; n < count; n++) begin
      issue_t  issue;
      preg_t   source;
      xlen_t   value;
      expect_t e;
      source = alloc_preg();
      value = {$urandom, $urandom};
      lsu_wb[n%2] = '{valid: 1'b1, is_fp: 1'b1, preg: source, data: value};
      step();
      issue                    = '0;
      issue.valid              = 1'b1;
      issue.rop.uop.valid      = 1'b1;
      issue.rop.uop.fu         = FU_STD;
      issue.rop.uop.size       = ($urandom_range(0, 1) == 1) ? SIZE_D : SIZE_W;
      issue.rop.uop.src2_valid = 1'b1;
      issue.rop.uop.src2       = '{is_fp: 1'b1, idx: 5'd4};
      issue.rop.psrc2          = source;
      issue.rop.sq_id          = lsq_id_t'($urandom);
      alloc_tag(issue.rop.gct, issue.rop.slot);
      isu_fp_issue = issue;
      e = '{gct: issue.rop.gct, slot: issue.rop.slot, vector: -1, divider: 1'b0, default: '0};
      expected.push_back(e);
      step();
      #2;
      if (!fpu_lsu_std.valid || fpu_lsu_std.data !== value || fpu_lsu_std.sq_id !== issue.rop.sq_id) begin
        fail($sformatf("FP store data %p, expected %h", fpu_lsu_std, value));
      end
    end
    repeat (3) step();
  endtask

  // An FMISC result feeds the next op issued LAT_FMISC cycles later
  task automatic test_dependent_chain(int length);
    preg_t last;
    xlen_t value;
    value = 64'h3FF0_0000_0000_0000;
    last = alloc_preg();
    lsu_wb[0] = '{valid: 1'b1, is_fp: 1'b1, preg: last, data: value};
    step();
    for (int n = 0; n < length; n++) begin
      issue_t  issue;
      expect_t e;
      issue                    = '0;
      issue.valid              = 1'b1;
      issue.rop.uop.valid      = 1'b1;
      issue.rop.uop.fu         = FU_FMISC;
      issue.rop.uop.op         = FP_FSGNJN;
      issue.rop.uop.size       = SIZE_D;
      issue.rop.uop.src1_valid = 1'b1;
      issue.rop.uop.src1       = '{is_fp: 1'b1, idx: 5'd1};
      issue.rop.uop.src2_valid = 1'b1;
      issue.rop.uop.src2       = '{is_fp: 1'b1, idx: 5'd1};
      issue.rop.uop.dst_valid  = 1'b1;
      issue.rop.uop.dst        = '{is_fp: 1'b1, idx: 5'd1};
      issue.rop.psrc1          = last;
      issue.rop.psrc2          = last;
      issue.rop.pdst           = alloc_preg();
      alloc_tag(issue.rop.gct, issue.rop.slot);
      isu_fp_issue = issue;
      value = {~value[63], value[62:0]};
      e = '{
          gct: issue.rop.gct,
          slot: issue.rop.slot,
          fp_dst: 1'b1,
          pdst: issue.rop.pdst,
          result: value,
          vector: -2,
          divider: 1'b0,
          default: '0
      };
      expected.push_back(e);
      last = issue.rop.pdst;
      repeat (LAT_FMISC) step();
    end
    repeat (3) step();
  endtask

  // A kill in RF and a flush both remove the op
  task automatic test_kill_and_flush();
    issue_t issue;
    issue               = '0;
    issue.valid         = 1'b1;
    issue.rop.uop.valid = 1'b1;
    issue.rop.uop.fu    = FU_FMISC;
    issue.rop.uop.op    = FP_FCLASS;
    alloc_tag(issue.rop.gct, issue.rop.slot);
    isu_fp_issue = issue;
    isu_fp_kill  = 1'b1;
    step();
    alloc_tag(issue.rop.gct, issue.rop.slot);
    isu_fp_issue = issue;
    step();
    gct_flush.valid = 1'b1;
    step();
    repeat (4) step();
  endtask

  // Reset with ops in flight, then an op in the first cycle after reset
  task automatic test_reset_in_traffic();
    vector_t v;
    v                 = '0;
    v.marker          = 8'hA5;
    v.op              = 8'(FP_FMV_F_X);
    v.size            = 8'd3;
    v.integer_operand = 64'h0123_4567_89AB_CDEF;
    v.result          = v.integer_operand;
    run_vector(v, -3, 1'b1);
    expected.delete();
    rst_n = 1'b0;
    step();
    step();
    rst_n = 1'b1;
    run_vector(v, -4, 1'b1);
    repeat (4) step();
    if (expected.size() != 0) fail("op after reset never finished");
  endtask


  // A chain of x = x * 1 + 1, each op issued LAT_FMA cycles after its producer
  task automatic test_fma_chain(int length);
    preg_t last;
    preg_t one;
    one = preg_t'(1);
    last = alloc_preg();
    lsu_wb[0] = '{valid: 1'b1, is_fp: 1'b1, preg: one, data: 64'h3FF0_0000_0000_0000};
    lsu_wb[1] = '{valid: 1'b1, is_fp: 1'b1, preg: last, data: 64'h0};
    step();
    for (int n = 1; n <= length; n++) begin
      issue_t  issue;
      expect_t e;
      real     value;
      issue                    = '0;
      issue.valid              = 1'b1;
      issue.rop.uop.valid      = 1'b1;
      issue.rop.uop.fu         = FU_FMA;
      issue.rop.uop.op         = FP_FMADD;
      issue.rop.uop.size       = SIZE_D;
      issue.rop.uop.src1_valid = 1'b1;
      issue.rop.uop.src1       = '{is_fp: 1'b1, idx: 5'd1};
      issue.rop.uop.src2_valid = 1'b1;
      issue.rop.uop.src2       = '{is_fp: 1'b1, idx: 5'd2};
      issue.rop.uop.src3_valid = 1'b1;
      issue.rop.uop.src3       = '{is_fp: 1'b1, idx: 5'd2};
      issue.rop.uop.dst_valid  = 1'b1;
      issue.rop.uop.dst        = '{is_fp: 1'b1, idx: 5'd1};
      issue.rop.psrc1          = last;
      issue.rop.psrc2          = one;
      issue.rop.psrc3          = one;
      issue.rop.pdst           = alloc_preg();
      alloc_tag(issue.rop.gct, issue.rop.slot);
      isu_fp_issue = issue;
      value = n;
      e = '{
          gct: issue.rop.gct,
          slot: issue.rop.slot,
          fp_dst: 1'b1,
          pdst: issue.rop.pdst,
          result: $realtobits(value),
          vector: -5,
          divider: 1'b0,
          default: '0
      };
      expected.push_back(e);
      last = issue.rop.pdst;
      repeat (LAT_FMA) step();
    end
    repeat (6) step();
    if (expected.size() != 0) fail("FMA chain did not finish");
  endtask

  // Random FMA, short-pipe, store-data and divide ops under the ISU's rules:
  // reserved write slots never collide, and while the divider is busy no two
  // neighbouring slots are reserved. Store data reserves nothing.
  typedef enum int {
    PICK_NONE,
    PICK_FMA,
    PICK_SHORT,
    PICK_STORE,
    PICK_DIV
  } pick_e;

  task automatic test_mixed_traffic(int cycles);
    bit    claimed[int];
    bit    div_busy;
    int    div_hold;
    int    now;
    preg_t one_half;
    preg_t two;
    preg_t quarter;
    preg_t one;
    one       = preg_t'(1);
    one_half  = preg_t'(2);
    two       = preg_t'(3);
    quarter   = preg_t'(4);
    lsu_wb[0] = '{valid: 1'b1, is_fp: 1'b1, preg: one, data: 64'h3FF0_0000_0000_0000};
    lsu_wb[1] = '{valid: 1'b1, is_fp: 1'b1, preg: one_half, data: 64'h3FF8_0000_0000_0000};
    step();
    lsu_wb[0] = '{valid: 1'b1, is_fp: 1'b1, preg: two, data: 64'h4000_0000_0000_0000};
    lsu_wb[1] = '{valid: 1'b1, is_fp: 1'b1, preg: quarter, data: 64'h3FD0_0000_0000_0000};
    step();
    div_busy = 1'b0;
    div_hold = 0;
    now      = 0;
    for (int n = 0; n < cycles; n++) begin
      pick_e   pick;
      int      write_at;
      issue_t  issue;
      expect_t e;
      bit      neighbours;
      pick = pick_e'($urandom_range(0, 4));
      if (pick == PICK_DIV && (div_busy || div_hold > 0)) pick = PICK_NONE;
      write_at   = now + ((pick == PICK_FMA) ? LAT_FMA + 1 : LAT_FMISC + 1);
      neighbours = claimed.exists(write_at - 1) || claimed.exists(write_at + 1);
      if ((pick == PICK_FMA || pick == PICK_SHORT) && (claimed.exists(
              write_at
          ) || (div_busy && neighbours))) begin
        pick = PICK_NONE;
      end
      if (div_hold > 0) div_hold--;

      issue                    = '0;
      issue.valid              = (pick != PICK_NONE);
      issue.rop.uop.valid      = 1'b1;
      issue.rop.uop.size       = SIZE_D;
      issue.rop.uop.src1_valid = 1'b1;
      issue.rop.uop.src1       = '{is_fp: 1'b1, idx: 5'd1};
      issue.rop.uop.src2_valid = 1'b1;
      issue.rop.uop.src2       = '{is_fp: 1'b1, idx: 5'd2};
      issue.rop.uop.dst_valid  = 1'b1;
      issue.rop.uop.dst        = '{is_fp: 1'b1, idx: 5'd3};
      e                        = '{vector: -6, fp_dst: 1'b1, divider: 1'b0, default: '0};
      unique case (pick)
        PICK_FMA: begin
          issue.rop.uop.fu         = FU_FMA;
          issue.rop.uop.op         = FP_FMADD;
          issue.rop.uop.src3_valid = 1'b1;
          issue.rop.uop.src3       = '{is_fp: 1'b1, idx: 5'd4};
          issue.rop.psrc1          = one_half;
          issue.rop.psrc2          = two;
          issue.rop.psrc3          = quarter;
          e.result                 = 64'h400A_0000_0000_0000;
        end
        PICK_SHORT: begin
          issue.rop.uop.fu = FU_FMISC;
          issue.rop.uop.op = FP_FSGNJN;
          issue.rop.psrc1  = one;
          issue.rop.psrc2  = one;
          e.result         = 64'hBFF0_0000_0000_0000;
        end
        PICK_STORE: begin
          issue.rop.uop.fu         = FU_STD;
          issue.rop.uop.src1_valid = 1'b0;
          issue.rop.uop.dst_valid  = 1'b0;
          issue.rop.psrc2          = two;
          e.fp_dst                 = 1'b0;
        end
        PICK_DIV: begin
          issue.rop.uop.fu = FU_FDIV;
          issue.rop.uop.op = FP_FDIV;
          issue.rop.psrc1  = one;
          issue.rop.psrc2  = two;
          e.result         = 64'h3FE0_0000_0000_0000;
          e.divider        = 1'b1;
          div_busy         = 1'b1;
        end
        default: ;
      endcase
      if (pick != PICK_NONE) begin
        issue.rop.pdst = issue.rop.uop.dst_valid ? alloc_preg() : '0;
        alloc_tag(issue.rop.gct, issue.rop.slot);
        e.gct  = issue.rop.gct;
        e.slot = issue.rop.slot;
        e.pdst = issue.rop.pdst;
        expected.push_back(e);
        if (pick == PICK_FMA || pick == PICK_SHORT) claimed[write_at] = 1'b1;
      end
      isu_fp_issue = issue;

      // The announcement depends on the op now in RF, and blocks the next
      // divide for two more selections
      #1;
      if (fpu_isu_wakeup.valid) begin
        div_busy = 1'b0;
        div_hold = 2;
      end
      step();
      now++;
    end
    repeat (60) step();
    if (expected.size() != 0) begin
      fail($sformatf("mixed traffic: %0d ops never finished", expected.size()));
      expected.delete();
    end
  endtask

  // A flushed FMA in E2 and a flushed divide leave no finish, and the
  // divider takes the next op
  task automatic test_long_flushes();
    issue_t  issue;
    expect_t e;
    issue                   = '0;
    issue.valid             = 1'b1;
    issue.rop.uop.valid     = 1'b1;
    issue.rop.uop.fu        = FU_FMA;
    issue.rop.uop.op        = FP_FMUL;
    issue.rop.uop.size      = SIZE_D;
    issue.rop.uop.dst_valid = 1'b1;
    issue.rop.uop.dst       = '{is_fp: 1'b1, idx: 5'd3};
    issue.rop.pdst          = alloc_preg();
    alloc_tag(issue.rop.gct, issue.rop.slot);
    isu_fp_issue = issue;
    step();
    step();
    step();
    gct_flush.valid = 1'b1;
    step();
    repeat (8) step();

    issue.rop.uop.fu         = FU_FDIV;
    issue.rop.uop.op         = FP_FSQRT;
    issue.rop.uop.src1_valid = 1'b1;
    issue.rop.uop.src1       = '{is_fp: 1'b1, idx: 5'd1};
    issue.rop.psrc1          = preg_t'(1);
    alloc_tag(issue.rop.gct, issue.rop.slot);
    isu_fp_issue = issue;
    repeat (10) step();
    gct_flush.valid = 1'b1;
    step();
    repeat (40) step();
    if (div_busy_seen()) fail("divider still busy after a flush");

    issue.rop.uop.op         = FP_FDIV;
    issue.rop.uop.src1_valid = 1'b0;
    alloc_tag(issue.rop.gct, issue.rop.slot);
    isu_fp_issue = issue;
    e = '{
        gct: issue.rop.gct,
        slot: issue.rop.slot,
        fp_dst: 1'b1,
        pdst: issue.rop.pdst,
        result: 64'h7FF8_0000_0000_0000,
        fflags: 5'b10000,
        vector: -7,
        divider: 1'b1,
        default: '0
    };
    expected.push_back(e);
    step();
    wait_divider();
  endtask

  function automatic bit div_busy_seen();
    return u_dut.div_busy;
  endfunction

  // The divider announces a fixed number of cycles after issue when its
  // write slot is free
  task automatic test_divider_latency();
    foreach (divider_cases[i]) begin
      issue_t  issue;
      expect_t e;
      int      issued_at;
      int      latency;
      preg_t   source;
      source = alloc_preg();
      lsu_wb[0] = '{valid: 1'b1, is_fp: 1'b1, preg: source, data: divider_cases[i].operand};
      step();
      issue                    = '0;
      issue.valid              = 1'b1;
      issue.rop.uop.valid      = 1'b1;
      issue.rop.uop.fu         = FU_FDIV;
      issue.rop.uop.op         = divider_cases[i].op;
      issue.rop.uop.size       = divider_cases[i].size;
      issue.rop.uop.src1_valid = 1'b1;
      issue.rop.uop.src1       = '{is_fp: 1'b1, idx: 5'd1};
      issue.rop.uop.src2_valid = 1'b1;
      issue.rop.uop.src2       = '{is_fp: 1'b1, idx: 5'd2};
      issue.rop.uop.dst_valid  = 1'b1;
      issue.rop.uop.dst        = '{is_fp: 1'b1, idx: 5'd3};
      issue.rop.psrc1          = source;
      issue.rop.psrc2          = source;
      issue.rop.pdst           = alloc_preg();
      alloc_tag(issue.rop.gct, issue.rop.slot);
      isu_fp_issue = issue;
      issued_at = cycle;
      e = '{
          gct: issue.rop.gct,
          slot: issue.rop.slot,
          fp_dst: 1'b1,
          pdst: issue.rop.pdst,
          result: divider_cases[i].result,
          vector: -8,
          divider: 1'b1,
          default: '0
      };
      expected.push_back(e);
      step();
      wait_divider();
      latency = wakeup_cycle - issued_at + 2;
      $display("%s latency: %0d cycles", divider_cases[i].name, latency);
      if (latency != divider_cases[i].latency) begin
        fail(
            $sformatf(
            "%s latency %0d, expected %0d", divider_cases[i].name, latency, divider_cases[i].latency
            ));
      end
    end
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  string files[NUM_FILES] = '{
      "fsgnj",
      "fminmax",
      "fcmp",
      "fclass",
      "fmv",
      "fadd",
      "fma",
      "fdiv",
      "fcvt"
  };

  initial begin
    rst_n        = 1'b0;
    errors       = 0;
    checked      = 0;
    wakeup_cycle = -100;
    next_gct     = '0;
    next_slot    = '0;
    next_preg    = preg_t'(FIRST_PREG);
    gct_csr      = '0;
    step();
    repeat (3) step();
    rst_n = 1'b1;
    step();

    foreach (files[i]) begin
      run_file({"dv/tests/cases/fpu/", files[i], ".hex"});
    end
    test_store_data(40);
    test_dependent_chain(40);
    test_fma_chain(40);
    test_mixed_traffic(3000);
    test_long_flushes();
    test_divider_latency();
    test_kill_and_flush();
    test_reset_in_traffic();

    $display("finishes checked: %0d", checked);
    $display("divider finishes: %0d, delayed store or no-destination finishes: %0d",
             divider_finishes, late_finishes);
    if (late_finishes == 0) fail("no finish was ever delayed");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
