// Shared widths, micro-op formats and unit-to-unit interface structs.
package enc_pkg;

  // ==========================================================================
  // BASIC WIDTHS
  // ==========================================================================
  localparam int unsigned XLEN = 64;
  localparam int unsigned ILEN = 32;
  localparam int unsigned VADDR_W = 64;  // interface PCs and addresses
  localparam int unsigned PADDR_W = 48;
  localparam int unsigned PPN_W = PADDR_W - 12;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned SATP_PPN_W = 44;
  localparam int unsigned VMID_W = 14;

  typedef logic [XLEN-1:0] xlen_t;
  typedef logic [VADDR_W-1:0] vaddr_t;
  typedef logic [PADDR_W-1:0] paddr_t;

  // Memory map: everything below IO_LIMIT is I/O
  localparam logic [PADDR_W-1:0] IO_LIMIT = 48'h0000_8000_0000;

  // ==========================================================================
  // CORE SIZES
  // ==========================================================================
  localparam int unsigned SLOTS = 3;  // micro-ops per group
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned GCT_DEPTH = 24;
  localparam int unsigned GCT_IDX_W = 5;
  localparam int unsigned NUM_PREG_INT = 96;
  localparam int unsigned NUM_PREG_FP = 64;
  localparam int unsigned PREG_W = 7;
  localparam int unsigned NUM_LREG = 64;  // x0..x31, f0..f31
  localparam int unsigned LREG_W = 6;
  localparam int unsigned ISU_SIDES = 2;
  localparam int unsigned ISU_DEPTH = 20;  // entries per side
  localparam int unsigned ISU_CNT_W = 5;
  localparam int unsigned BQ_DEPTH = 6;  // branch-queue entries per side
  localparam int unsigned BQ_IDX_W = 3;
  localparam int unsigned LQ_DEPTH = 16;
  localparam int unsigned SQ_DEPTH = 16;
  localparam int unsigned LSQ_IDX_W = 4;
  localparam int unsigned FTQ_DEPTH = 16;
  localparam int unsigned FTQ_IDX_W = 4;
  localparam int unsigned FETCH_BYTES = 16;
  localparam int unsigned NUM_LS_PIPES = 2;
  localparam int unsigned NUM_FX_PIPES = 2;

  // Fixed latencies seen by wakeup (issue to dependent issue)
  localparam int unsigned LAT_ALU = 1;
  localparam int unsigned LAT_MUL = 3;
  localparam int unsigned LAT_LOAD = 4;
  localparam int unsigned LAT_FMA = 4;
  localparam int unsigned LAT_FMISC = 2;

  // ==========================================================================
  // D-CACHE AND BUS GEOMETRY
  // ==========================================================================
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFF_W = 6;
  localparam int unsigned DC_SETS = 64;
  localparam int unsigned DC_SET_W = 6;
  localparam int unsigned DC_WAYS = 8;
  localparam int unsigned DC_WAY_W = 3;
  localparam int unsigned DC_BANKS = 8;  // one bank per doubleword of a line
  localparam int unsigned DC_BANK_W = 3;
  localparam int unsigned DC_TAG_W = PADDR_W - 12;
  localparam int unsigned SETPRED_HASH_W = 8;
  localparam int unsigned NUM_MSHR = 6;
  localparam int unsigned MSHR_ID_W = 3;
  localparam int unsigned NUM_EVB = 8;

  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_ADDR_W = 48;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned LINE_BEATS = LINE_BYTES / (AXI_DATA_W / 8);

  // AXI read IDs 0..5 MSHRs, 6..7 I-cache miss buffers, 8 I/O
  localparam logic [AXI_ID_W-1:0] AXI_ID_ICACHE0 = 4'd6;
  localparam logic [AXI_ID_W-1:0] AXI_ID_ICACHE1 = 4'd7;
  localparam logic [AXI_ID_W-1:0] AXI_ID_IO = 4'd8;

  // ==========================================================================
  // IDENTIFIERS
  // ==========================================================================
  // Circular-queue tags carry a wrap bit above the index, so two live tags
  // compare by age without the head pointer.
  typedef struct packed {
    logic                 wrap;
    logic [GCT_IDX_W-1:0] idx;
  } gct_tag_t;

  typedef struct packed {
    logic                 wrap;
    logic [LSQ_IDX_W-1:0] idx;
  } lsq_id_t;

  typedef struct packed {
    logic                side;
    logic [BQ_IDX_W-1:0] idx;
  } bq_id_t;

  typedef logic [PREG_W-1:0] preg_t;

  // Logical register: {is_fp, index}
  typedef struct packed {
    logic       is_fp;
    logic [4:0] idx;
  } lreg_t;

  // ==========================================================================
  // PRIVILEGE, EXCEPTIONS, INTERRUPTS
  // ==========================================================================
  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } priv_e;

  typedef enum logic [4:0] {
    EXC_INSTR_MISALIGNED = 5'd0,
    EXC_INSTR_ACCESS     = 5'd1,
    EXC_ILLEGAL          = 5'd2,
    EXC_BREAKPOINT       = 5'd3,
    EXC_LOAD_MISALIGNED  = 5'd4,
    EXC_LOAD_ACCESS      = 5'd5,
    EXC_STORE_MISALIGNED = 5'd6,
    EXC_STORE_ACCESS     = 5'd7,
    EXC_ECALL_U          = 5'd8,
    EXC_ECALL_S          = 5'd9,
    EXC_ECALL_VS         = 5'd10,
    EXC_ECALL_M          = 5'd11,
    EXC_INSTR_PAGE       = 5'd12,
    EXC_LOAD_PAGE        = 5'd13,
    EXC_STORE_PAGE       = 5'd15,
    EXC_INSTR_GUEST_PAGE = 5'd20,
    EXC_LOAD_GUEST_PAGE  = 5'd21,
    EXC_VIRTUAL_INSTR    = 5'd22,
    EXC_STORE_GUEST_PAGE = 5'd23,
    // Internal causes, never written to mcause or scause
    EXC_FLUSH_ORDER      = 5'd24,  // ordering violation: refetch from group start
    EXC_FLUSH_SCALAR     = 5'd25   // replay the group one instruction at a time
  } exc_cause_e;

  localparam int unsigned IRQ_SSI = 1;
  localparam int unsigned IRQ_VSSI = 2;
  localparam int unsigned IRQ_MSI = 3;
  localparam int unsigned IRQ_STI = 5;
  localparam int unsigned IRQ_VSTI = 6;
  localparam int unsigned IRQ_MTI = 7;
  localparam int unsigned IRQ_SEI = 9;
  localparam int unsigned IRQ_VSEI = 10;
  localparam int unsigned IRQ_MEI = 11;
  localparam int unsigned IRQ_SGEI = 12;  // never pending, GEILEN is 0

  typedef struct packed {
    logic       valid;
    exc_cause_e cause;
  } exc_t;

  // ==========================================================================
  // CSR ADDRESSES
  // ==========================================================================
  localparam logic [11:0] CSR_FFLAGS = 12'h001;
  localparam logic [11:0] CSR_FRM = 12'h002;
  localparam logic [11:0] CSR_FCSR = 12'h003;
  localparam logic [11:0] CSR_CYCLE = 12'hC00;
  localparam logic [11:0] CSR_TIME = 12'hC01;
  localparam logic [11:0] CSR_INSTRET = 12'hC02;
  localparam logic [11:0] CSR_SSTATUS = 12'h100;
  localparam logic [11:0] CSR_SIE = 12'h104;
  localparam logic [11:0] CSR_STVEC = 12'h105;
  localparam logic [11:0] CSR_SCOUNTEREN = 12'h106;
  localparam logic [11:0] CSR_SENVCFG = 12'h10A;
  localparam logic [11:0] CSR_SSCRATCH = 12'h140;
  localparam logic [11:0] CSR_SEPC = 12'h141;
  localparam logic [11:0] CSR_SCAUSE = 12'h142;
  localparam logic [11:0] CSR_STVAL = 12'h143;
  localparam logic [11:0] CSR_SIP = 12'h144;
  localparam logic [11:0] CSR_SATP = 12'h180;
  localparam logic [11:0] CSR_VSSTATUS = 12'h200;
  localparam logic [11:0] CSR_VSIE = 12'h204;
  localparam logic [11:0] CSR_VSTVEC = 12'h205;
  localparam logic [11:0] CSR_VSSCRATCH = 12'h240;
  localparam logic [11:0] CSR_VSEPC = 12'h241;
  localparam logic [11:0] CSR_VSCAUSE = 12'h242;
  localparam logic [11:0] CSR_VSTVAL = 12'h243;
  localparam logic [11:0] CSR_VSIP = 12'h244;
  localparam logic [11:0] CSR_VSATP = 12'h280;
  localparam logic [11:0] CSR_HSTATUS = 12'h600;
  localparam logic [11:0] CSR_HEDELEG = 12'h602;
  localparam logic [11:0] CSR_HIDELEG = 12'h603;
  localparam logic [11:0] CSR_HIE = 12'h604;
  localparam logic [11:0] CSR_HTIMEDELTA = 12'h605;
  localparam logic [11:0] CSR_HCOUNTEREN = 12'h606;
  localparam logic [11:0] CSR_HGEIE = 12'h607;
  localparam logic [11:0] CSR_HENVCFG = 12'h60A;
  localparam logic [11:0] CSR_HTVAL = 12'h643;
  localparam logic [11:0] CSR_HIP = 12'h644;
  localparam logic [11:0] CSR_HVIP = 12'h645;
  localparam logic [11:0] CSR_HTINST = 12'h64A;
  localparam logic [11:0] CSR_HGATP = 12'h680;
  localparam logic [11:0] CSR_HGEIP = 12'hE12;
  localparam logic [11:0] CSR_MVENDORID = 12'hF11;
  localparam logic [11:0] CSR_MARCHID = 12'hF12;
  localparam logic [11:0] CSR_MIMPID = 12'hF13;
  localparam logic [11:0] CSR_MHARTID = 12'hF14;
  localparam logic [11:0] CSR_MCONFIGPTR = 12'hF15;
  localparam logic [11:0] CSR_MSTATUS = 12'h300;
  localparam logic [11:0] CSR_MISA = 12'h301;
  localparam logic [11:0] CSR_MEDELEG = 12'h302;
  localparam logic [11:0] CSR_MIDELEG = 12'h303;
  localparam logic [11:0] CSR_MIE = 12'h304;
  localparam logic [11:0] CSR_MTVEC = 12'h305;
  localparam logic [11:0] CSR_MCOUNTEREN = 12'h306;
  localparam logic [11:0] CSR_MENVCFG = 12'h30A;
  localparam logic [11:0] CSR_MCOUNTINHIBIT = 12'h320;
  localparam logic [11:0] CSR_MSCRATCH = 12'h340;
  localparam logic [11:0] CSR_MEPC = 12'h341;
  localparam logic [11:0] CSR_MCAUSE = 12'h342;
  localparam logic [11:0] CSR_MTVAL = 12'h343;
  localparam logic [11:0] CSR_MIP = 12'h344;
  localparam logic [11:0] CSR_MTINST = 12'h34A;
  localparam logic [11:0] CSR_MTVAL2 = 12'h34B;
  localparam logic [11:0] CSR_PMPCFG0 = 12'h3A0;  // pmpcfg0, pmpcfg2 (even only)
  localparam logic [11:0] CSR_PMPCFG2 = 12'h3A2;
  localparam logic [11:0] CSR_PMPADDR0 = 12'h3B0;  // pmpaddr0..15
  localparam logic [11:0] CSR_MCYCLE = 12'hB00;
  localparam logic [11:0] CSR_MINSTRET = 12'hB02;
  localparam logic [11:0] CSR_MDISPCTL = 12'h7C0;  // dispatch-mode control
  localparam logic [11:0] CSR_MBUSERR = 12'h7C1;  // bus error record

  localparam int unsigned MDISPCTL_SCALAR_BIT = 0;

  localparam logic [3:0] SATP_MODE_BARE = 4'd0;
  localparam logic [3:0] SATP_MODE_SV39 = 4'd8;
  localparam logic [3:0] SATP_MODE_SV48 = 4'd9;
  localparam logic [3:0] HGATP_MODE_SV39X4 = 4'd8;
  localparam logic [3:0] HGATP_MODE_SV48X4 = 4'd9;

  // htinst and mtinst of a guest-page fault met on a VS-stage PTE read
  localparam logic [31:0] TINST_PTE_READ = 32'h0000_3000;

  localparam int unsigned NUM_PMP = 16;

  // CSR state other units need, driven by the GCT from its registers. It
  // changes only at a refetch, so every op in flight sees one value.
  typedef struct packed {
    priv_e                 priv;        // current privilege
    logic                  virt;        // virtualization mode V
    priv_e                 ls_priv;     // effective privilege of loads and stores (MPRV)
    logic                  ls_virt;     // effective V of loads and stores (MPRV with MPV)
    logic [3:0]            satp_mode;
    logic [ASID_W-1:0]     satp_asid;
    logic [SATP_PPN_W-1:0] satp_ppn;
    logic                  sum;
    logic                  mxr;
    logic [1:0]            fs;          // mstatus.FS
    logic                  tvm;
    logic                  tw;
    logic                  tsr;
    logic [2:0]            frm;
    logic                  scalar_mode; // mdispctl.SCALAR
    // VS stage
    logic [3:0]            vsatp_mode;
    logic [ASID_W-1:0]     vsatp_asid;
    logic [SATP_PPN_W-1:0] vsatp_ppn;
    logic                  vs_sum;      // vsstatus.SUM
    logic                  vs_mxr;      // vsstatus.MXR
    logic [1:0]            vs_fs;       // vsstatus.FS
    // G stage
    logic [3:0]            hgatp_mode;
    logic [VMID_W-1:0]     hgatp_vmid;
    logic [SATP_PPN_W-1:0] hgatp_ppn;
    // hstatus
    logic                  spvp;
    logic                  hu;
    logic                  vtvm;
    logic                  vtw;
    logic                  vtsr;
  } csr_state_t;

  // Translation context of one load or store, chosen in the LSU
  typedef struct packed {
    logic  virt;  // two-stage translation through vsatp and hgatp
    priv_e priv;  // privilege the access is checked at
    logic  hlvx;  // HLVX: execute permission in place of read, in both stages
  } acc_ctx_t;

  // Trap values beside tval for a fault of a guest access
  typedef struct packed {
    logic  gva;        // tval holds a guest virtual address
    logic  pte_read;   // guest-page fault met on a VS-stage PTE read
    xlen_t gpa_shift;  // guest physical address shifted right by two
  } hyp_trap_t;

  // ==========================================================================
  // MICRO-OP CLASSES AND OPERATIONS
  // ==========================================================================
  typedef enum logic [3:0] {
    FU_NONE = 4'd0,   // no execution (decode exception, NOP-like)
    FU_ALU  = 4'd1,   // FX0 or FX1
    FU_BR   = 4'd2,   // FX0 or FX1, needs a branch-queue entry unless JAL
    FU_MUL  = 4'd3,   // FX0
    FU_DIV  = 4'd4,   // FX0
    FU_SYS  = 4'd5,   // FX0 at the GCT head: CSR access and every serializer
    FU_LD   = 4'd6,   // LS0 or LS1
    FU_STA  = 4'd7,   // LS0 or LS1: store, SC and AMO address op
    FU_STD  = 4'd8,   // FX port for integer data, FP port for FP data
    FU_FMA  = 4'd9,   // FP port, 4 cycles
    FU_FMISC = 4'd10, // FP port, 2 cycles: moves, compares, sign injection, class, min/max, conversions
    FU_FDIV = 4'd11   // FP port, iterative divide and square root
  } fu_e;

  localparam int unsigned OP_W = 6;
  typedef logic [OP_W-1:0] op_t;

  typedef enum logic [OP_W-1:0] {
    ALU_ADD,
    ALU_SUB,
    ALU_SLL,
    ALU_SLT,
    ALU_SLTU,
    ALU_XOR,
    ALU_SRL,
    ALU_SRA,
    ALU_OR,
    ALU_AND,
    ALU_LUI,
    ALU_AUIPC,
    ALU_ADDW,
    ALU_SUBW,
    ALU_SLLW,
    ALU_SRLW,
    ALU_SRAW
  } alu_op_e;

  typedef enum logic [OP_W-1:0] {
    BR_BEQ,
    BR_BNE,
    BR_BLT,
    BR_BGE,
    BR_BLTU,
    BR_BGEU,
    BR_JAL,
    BR_JALR
  } br_op_e;

  typedef enum logic [OP_W-1:0] {
    MUL_MUL,
    MUL_MULH,
    MUL_MULHSU,
    MUL_MULHU,
    MUL_MULW
  } mul_op_e;

  typedef enum logic [OP_W-1:0] {
    DIV_DIV,
    DIV_DIVU,
    DIV_REM,
    DIV_REMU,
    DIV_DIVW,
    DIV_DIVUW,
    DIV_REMW,
    DIV_REMUW
  } div_op_e;

  // Loads and store-address ops; the size and sign sit in uop.size and uop.sign
  typedef enum logic [OP_W-1:0] {
    MEM_LOAD,
    MEM_STORE,
    MEM_LR,
    MEM_SC,
    MEM_AMOSWAP,
    MEM_AMOADD,
    MEM_AMOXOR,
    MEM_AMOAND,
    MEM_AMOOR,
    MEM_AMOMIN,
    MEM_AMOMAX,
    MEM_AMOMINU,
    MEM_AMOMAXU
  } mem_op_e;

  // Loads and STAs carry the hypervisor access marks in uop.rm
  localparam int unsigned RM_HYP = 0;  // HLV, HLVX or HSV: V=1 at hstatus.SPVP
  localparam int unsigned RM_HLVX = 1;  // HLVX: execute permission in place of read

  typedef enum logic [OP_W-1:0] {
    SYS_CSRRW,
    SYS_CSRRS,
    SYS_CSRRC,
    SYS_CSRRWI,
    SYS_CSRRSI,
    SYS_CSRRCI,
    SYS_ECALL,
    SYS_EBREAK,
    SYS_MRET,
    SYS_SRET,
    SYS_WFI,
    SYS_FENCE,
    SYS_FENCE_I,
    SYS_SFENCE_VMA,
    SYS_HFENCE_VVMA,
    SYS_HFENCE_GVMA
  } sys_op_e;

  typedef enum logic [OP_W-1:0] {
    FP_FADD,
    FP_FSUB,
    FP_FMUL,
    FP_FMADD,
    FP_FMSUB,
    FP_FNMSUB,
    FP_FNMADD,
    FP_FDIV,
    FP_FSQRT,
    FP_FSGNJ,
    FP_FSGNJN,
    FP_FSGNJX,
    FP_FMIN,
    FP_FMAX,
    FP_FEQ,
    FP_FLT,
    FP_FLE,
    FP_FCLASS,
    FP_FMV_X_F,
    FP_FMV_F_X,
    FP_FCVT_F_F,                      // between S and D
    FP_FCVT_W_F,
    FP_FCVT_WU_F,
    FP_FCVT_L_F,
    FP_FCVT_LU_F,
    FP_FCVT_F_W,
    FP_FCVT_F_WU,
    FP_FCVT_F_L,
    FP_FCVT_F_LU
  } fp_op_e;

  // Memory access size in uop.size
  typedef enum logic [1:0] {
    SIZE_B = 2'd0,
    SIZE_H = 2'd1,
    SIZE_W = 2'd2,
    SIZE_D = 2'd3
  } mem_size_e;

  // Branch kinds for prediction and training
  typedef enum logic [2:0] {
    BRK_NONE,
    BRK_COND,
    BRK_JAL,
    BRK_CALL,     // JAL or JALR writing x1 or x5
    BRK_RET,      // JALR x0, 0(x1 or x5)
    BRK_JALR
  } br_kind_e;

  // ==========================================================================
  // BRANCH PREDICTION METADATA
  // ==========================================================================
  localparam int unsigned GHIST_W = 16;
  localparam int unsigned RAS_DEPTH = 16;
  localparam int unsigned RAS_PTR_W = 4;
  localparam int unsigned BTB_WAY_W = 2;

  // Travels with each fetch packet and branch to repair and train the BPU
  typedef struct packed {
    logic [GHIST_W-1:0]   ghist;      // global history before the branch
    logic [RAS_PTR_W-1:0] ras_ptr;
    vaddr_t               ras_top;
    logic                 btb_hit;
    logic [BTB_WAY_W-1:0] btb_way;
    logic [1:0]           btb_ctr;
    logic                 pht_hit;
    logic [1:0]           pht_ctr;
    logic                 ctb_hit;
    logic                 sdt_taken;  // surprise-direction table guess
    logic [3:0]           pht_slot;   // halfword named by the PHT entry read
    logic                 cond_first; // a not-taken conditional branch came first
    logic [3:0]           cond_first_slot;
    logic [RAS_PTR_W-1:0] ras_alloc;
  } bp_meta_t;

  // ==========================================================================
  // FRONT END
  // ==========================================================================
  // Fetch target queue entry, BPU to IFU. Covers [start_pc, end_pc).
  typedef struct packed {
    vaddr_t                start_pc;
    vaddr_t                end_pc;      // exclusive; taken branch end or 32-byte block end
    logic                  taken;       // block ends at a predicted-taken branch
    vaddr_t                br_pc;       // pc of that branch
    br_kind_e              br_kind;
    vaddr_t                target;
    bp_meta_t              meta;
    logic [FTQ_IDX_W-1:0]  ftq_idx;
    logic [15:0]           sdt_taken;   // halfwords the BTB did not report and the SDT calls taken
  } ftq_entry_t;

  // Fetch packet, IFU to IDU, at most 16 bytes of one aligned 16-byte chunk
  typedef struct packed {
    vaddr_t                     pc;        // address of byte 0 of data (16-byte aligned)
    logic [FETCH_BYTES*8-1:0]   data;
    logic [3:0]                 first;     // first valid byte
    logic [4:0]                 last;      // one past the last valid byte (1..16)
    exc_t                       exc;       // fetch fault on this chunk
    logic                       pred_taken;
    logic [3:0]                 pred_offset; // byte offset of the predicted-taken branch
    br_kind_e                   pred_kind;
    vaddr_t                     pred_target;
    bp_meta_t                   meta;
    logic [7:0]                 sdt_taken;   // the chunk's halfwords of ftq_entry_t.sdt_taken
    logic                       pmp_cut;     // ends before a granule that PMP refuses
  } fetch_packet_t;

  // Redirect of the front end from the IDU (decode redirect)
  typedef struct packed {
    logic      valid;
    vaddr_t    pc;          // restart address
    logic      stop;        // hold fetch until the next redirect (JALR not in the BTB)
    vaddr_t    br_pc;       // branch that caused it, for BTB install
    br_kind_e  br_kind;
    logic      taken;
    bp_meta_t  meta;
    logic      rvc;         // the branch is a 2-byte instruction
  } idu_redirect_t;

  // Prefetch hint, BPU to IFU
  typedef struct packed {
    logic   valid;
    vaddr_t addr;
  } prefetch_t;

  // ==========================================================================
  // DECODED MICRO-OP AND DISPATCH GROUP
  // ==========================================================================
  typedef struct packed {
    logic        valid;
    fu_e         fu;
    op_t         op;
    mem_size_e   size;       // memory size; for FP ops, 2 = S and 3 = D
    logic        sign;       // signed load
    logic [2:0]  rm;         // FP rounding mode field of the instruction
    logic        src1_valid;
    lreg_t       src1;
    logic        src2_valid;
    lreg_t       src2;
    logic        src3_valid;
    lreg_t       src3;
    logic        dst_valid;  // never set for x0
    lreg_t       dst;
    logic [31:0] imm;        // sign-extended immediate; CSR ops: csr address in [11:0],
                             // zimm in [16:12]; decode exceptions: tval bits
    logic [3:0]  pc_offset;  // byte offset of the instruction from the group start
    logic        rvc;        // 2-byte instruction
    logic        first;      // first micro-op of its instruction
    logic        at_head;    // executes only at the GCT head (serializers, LR, SC, AMO)
    exc_t        exc;        // fetch or decode exception carried from the front end
    logic        exc_tval_hi; // fetch fault on the second half of a straddling instruction
    logic        side;       // issue-queue side chosen at G1
  } uop_t;

  // Branch of a group that owns a branch-queue entry (at most one a group)
  typedef struct packed {
    logic        valid;
    logic [SLOT_W-1:0] slot;
    br_kind_e    kind;
    logic        pred_taken;
    vaddr_t      pred_target;
    bp_meta_t    meta;
    logic        rvc;
  } group_branch_t;

  // G2 dispatch group, IDU to MAP, GCT, ISU and LSU. valid means dispatched.
  typedef struct packed {
    logic          valid;
    vaddr_t        start_pc;
    logic [3:0]    length;     // bytes covered by the group
    logic          ends_taken; // ends with a predicted-taken branch or JAL
    logic          serial;     // holds a serializer
    group_branch_t br;
    uop_t [SLOTS-1:0] uop;
  } disp_group_t;

  // Renamed micro-op with every identifier it needs downstream
  typedef struct packed {
    uop_t        uop;
    gct_tag_t    gct;
    logic [SLOT_W-1:0] slot;
    preg_t       psrc1;
    preg_t       psrc2;
    preg_t       psrc3;
    preg_t       pdst;
    lsq_id_t     lq_id;       // own LQ entry for a load, else the next LQ allocation
    lsq_id_t     sq_id;       // own SQ entry for a store op, else the next SQ allocation
    bq_id_t      bq_id;       // own branch-queue entry for a branch
  } ren_uop_t;

  // Renamed group, MAP to ISU, GCT, LSU and FXU, one cycle after G2 (D3)
  typedef struct packed {
    logic          valid;
    gct_tag_t      gct;
    vaddr_t        start_pc;
    logic [3:0]    length;
    logic          ends_taken;
    logic          serial;
    group_branch_t br;
    ren_uop_t [SLOTS-1:0] uop;
  } ren_group_t;

  // ==========================================================================
  // ISSUE AND EXECUTION
  // ==========================================================================
  // Issue payload, ISU to the execution units, valid in the RF stage
  typedef struct packed {
    logic        valid;
    ren_uop_t    rop;
    logic        pred_taken;   // branches: from the branch queue
    vaddr_t      pred_target;
    bp_meta_t    meta;
  } issue_t;

  // Result written to a register file and its bypass
  typedef struct packed {
    logic        valid;
    logic        is_fp;
    preg_t       preg;
    xlen_t       data;
  } wb_t;

  // Early wakeup announced by a variable-latency unit, a fixed number of
  // cycles before its result is written (WAKE_AHEAD)
  localparam int unsigned WAKE_AHEAD = 2;
  typedef struct packed {
    logic   valid;
    logic   is_fp;
    preg_t  preg;
  } wakeup_t;

  // Micro-op finished, to the GCT
  typedef struct packed {
    logic               valid;
    gct_tag_t           gct;
    logic [SLOT_W-1:0]  slot;
    exc_t               exc;
    xlen_t              tval;
    logic               taken;      // branch or jump taken
    vaddr_t             next_pc;    // taken target
    logic [4:0]         fflags;
    hyp_trap_t          htrap;      // loads and stores only
  } finish_t;

  // Branch mispredict, FXU to everyone, one cycle after EX
  typedef struct packed {
    logic              valid;
    gct_tag_t          gct;
    logic [SLOT_W-1:0] slot;
    bq_id_t            bq_id;     // snapshot to restore
    lsq_id_t           lq_id;     // LQ tail after the branch
    lsq_id_t           sq_id;     // SQ tail after the branch
    vaddr_t            target;    // correct next pc
    vaddr_t            br_pc;
    br_kind_e          br_kind;
    logic              taken;
    bp_meta_t          meta;
    logic              rvc;
  } redirect_t;

  // Branch outcome written into its branch-queue entry at EX
  typedef struct packed {
    logic    valid;
    bq_id_t  bq_id;
    logic    taken;
    vaddr_t  target;
    logic    mispredict;
  } bq_resolve_t;

  // Training at completion, ISU to BPU
  typedef struct packed {
    logic      valid;
    vaddr_t    pc;
    br_kind_e  kind;
    logic      taken;
    vaddr_t    target;
    logic      mispredict;
    bp_meta_t  meta;
    logic      rvc;
  } bp_train_t;

  // Store data, FXU or FPU to the SQ
  typedef struct packed {
    logic    valid;
    lsq_id_t sq_id;
    xlen_t   data;
  } std_t;

  // ==========================================================================
  // COMPLETION AND FLUSH
  // ==========================================================================
  typedef struct packed {
    logic        live;        // slot completes (not empty, not trimmed)
    logic        first;
    logic [3:0]  pc_offset;
    logic        rvc;
    logic        dst_valid;
    lreg_t       dst;
    preg_t       pdst;
    logic        is_load;
    logic        is_store;    // STA of a store, SC or AMO
  } complete_slot_t;

  // One group completes a cycle, GCT to MAP, ISU, LSU and the commit monitor
  typedef struct packed {
    logic          valid;
    gct_tag_t      gct;
    vaddr_t        start_pc;
    logic [1:0]    n_loads;
    logic [1:0]    n_stores;
    logic          has_branch;   // owns a branch-queue entry
    bq_id_t        bq_id;
    complete_slot_t [SLOTS-1:0] slot;
  } complete_t;

  typedef enum logic [2:0] {
    FLUSH_TRAP,        // exception or interrupt: restart at the trap vector
    FLUSH_XRET,        // MRET or SRET
    FLUSH_REFETCH,     // serializer done: restart at the next pc
    FLUSH_SCALAR,      // group replay one instruction at a time
    FLUSH_ORDER        // ordering violation: restart at the load's group
  } flush_kind_e;

  // GCT flush of everything in flight
  typedef struct packed {
    logic         valid;
    flush_kind_e  kind;
    vaddr_t       pc;          // restart address
    logic         scalar;      // dispatch the next three instructions one a group
  } flush_t;

  // ==========================================================================
  // SYSTEM OPS AND CSR BUS
  // ==========================================================================
  // FX0 to GCT in EX for FU_SYS ops, answered combinationally
  typedef struct packed {
    logic               valid;
    gct_tag_t           gct;
    logic [SLOT_W-1:0]  slot;
    sys_op_e            op;
    logic [11:0]        csr;
    xlen_t              operand;   // rs1 value or zimm
    xlen_t              operand2;  // rs2 value (SFENCE.VMA asid)
    logic               rs1_zero;  // rs1 field is x0 (no CSR write for CSRRS/C)
    logic               rs2_zero;
  } sys_req_t;

  typedef struct packed {
    xlen_t  rdata;
    logic   illegal;
    logic   virt_instr;  // with illegal: virtual-instruction exception in place of illegal
  } sys_resp_t;

  // CSR bus, GCT to MMU (PMP registers)
  typedef struct packed {
    logic         we;
    logic [11:0]  addr;
    xlen_t        wdata;
  } csr_bus_t;

  // Address-translation fences. SFENCE.VMA in V=1 is a guest fence, and a
  // write of vsatp or hgatp that turns translation on or off is sent as a
  // G-stage fence of every VMID.
  typedef enum logic [1:0] {
    SFENCE_HOST,    // SFENCE.VMA in HS or M: host entries
    SFENCE_GUEST,   // SFENCE.VMA in VS, HFENCE.VVMA: guest entries of vmid
    SFENCE_GSTAGE   // HFENCE.GVMA: guest and G-stage entries of vmid, or of all
  } sfence_kind_e;

  typedef struct packed {
    logic               valid;
    sfence_kind_e       kind;
    logic               has_addr;
    logic               has_asid;
    logic               has_vmid;  // G-stage fence of one VMID; guest fences always have one
    vaddr_t             vaddr;
    logic [ASID_W-1:0]  asid;
    logic [VMID_W-1:0]  vmid;
  } sfence_t;

  // ==========================================================================
  // MMU
  // ==========================================================================
  // Load pipe translation request in A0, answered in A2
  typedef struct packed {
    logic    valid;
    vaddr_t  vaddr;
    logic    store;     // store, SC or AMO
    logic    exec;      // walker-free check only, unused by the load pipes
    mem_size_e size;    // granules the PMP checks
    acc_ctx_t ctx;
  } tlb_req_t;

  typedef struct packed {
    logic      valid;
    logic      miss;       // DTLB miss, walk requested
    paddr_t    paddr;
    exc_t      exc;        // page, guest-page or access fault
    hyp_trap_t htrap;      // with exc
    logic      io;         // address below IO_LIMIT
  } tlb_resp_t;

  // ITLB miss, IFU to MMU
  typedef struct packed {
    logic    valid;
    vaddr_t  vaddr;
  } itlb_req_t;

  typedef enum logic [1:0] {
    PAGE_4K,
    PAGE_2M,
    PAGE_1G,
    PAGE_512G
  } page_size_e;

  typedef struct packed {
    logic              valid;
    vaddr_t            vaddr;
    logic [PPN_W-1:0]  ppn;
    page_size_e        size;
    logic              r;
    logic              w;
    logic              x;
    logic              u;
    logic              g;
    exc_t              exc;   // page, guest-page or access fault found by the walk
    hyp_trap_t         htrap; // with exc
    logic [ASID_W-1:0] asid;  // ASID the walk used
    logic              virt;  // guest entry
    logic [VMID_W-1:0] vmid;  // VMID the walk used, guest entries
    logic              piece; // piece of a larger leaf
  } itlb_fill_t;

  // Fetch PMP check, IFU to MMU, combinational; answered per 4-byte granule
  typedef struct packed {
    logic    valid;
    paddr_t  paddr;
  } pmp_req_t;

  localparam int unsigned FETCH_GRANULES = FETCH_BYTES / 4;

  // Walker PTE read through LS1
  typedef struct packed {
    logic    valid;
    paddr_t  paddr;
    logic    id;        // walker
  } walk_req_t;

  typedef struct packed {
    logic    valid;
    xlen_t   data;
    logic    err;
    logic    id;
  } walk_resp_t;

  // ==========================================================================
  // LSU AND D-CACHE
  // ==========================================================================
  typedef enum logic [1:0] {
    MESI_I = 2'd0,
    MESI_S = 2'd1,
    MESI_E = 2'd2,
    MESI_M = 2'd3
  } mesi_e;

  // A0: index and way-predictor hash go straight to the arrays
  typedef struct packed {
    logic                         valid;
    logic                         sta;       // store address: tag lookup only
    logic [DC_SET_W-1:0]          set;
    logic [DC_BANK_W-1:0]         bank;
    logic [SETPRED_HASH_W-1:0]    hash;      // from base and displacement bits, no carry
    logic                         way_valid; // way known from an earlier set mispredict
    logic [DC_WAY_W-1:0]          way;
  } dc_req_a0_t;

  // A2: translated tag for the compare
  typedef struct packed {
    logic                   valid;
    logic [DC_TAG_W-1:0]    tag;
  } dc_tag_a2_t;

  typedef struct packed {
    logic                   hit;
    logic [DC_WAY_W-1:0]    way;
    mesi_e                  state;
    logic                   set_mispredict;  // hit in a way other than predicted
    logic                   bank_conflict;
    xlen_t                  data;            // doubleword of the predicted way
  } dc_resp_a2_t;

  // A3: miss or ownership request
  typedef struct packed {
    logic                   valid;
    paddr_t                 paddr;
    logic                   own;             // store: ReadUnique or CleanUnique
  } dc_miss_req_t;

  typedef struct packed {
    logic                   ack;             // accepted, possibly joining an MSHR
    logic [MSHR_ID_W-1:0]   mshr;
  } dc_miss_resp_t;

  // Line event broadcast: refill, invalidation or downgrade
  typedef enum logic [1:0] {
    LINE_FILL,
    LINE_INVAL,
    LINE_DOWNGRADE
  } line_event_e;

  typedef struct packed {
    logic                   valid;
    line_event_e            kind;
    logic [DC_SET_W-1:0]    set;
    logic [DC_WAY_W-1:0]    way;
    logic [PADDR_W-1:LINE_OFF_W] line;
    mesi_e                  state;           // new state
    logic                   mshr_valid;      // fill completing this MSHR
    logic [MSHR_ID_W-1:0]   mshr;
    logic                   err;             // MSHR ended with a bus error, nothing installed
  } line_event_t;

  // Store drain, one doubleword a cycle
  typedef struct packed {
    logic                   valid;
    logic                   urgent;          // SQ full or the head was refused too often
    paddr_t                 paddr;           // doubleword address
    logic [DC_WAY_W-1:0]    way;
    logic [7:0]             mask;
    xlen_t                  data;
  } drain_t;

  // Ownership request of the store at the SQ head
  typedef struct packed {
    logic                   valid;
    paddr_t                 paddr;
  } own_req_t;

  // Uncached access, one at a time
  typedef struct packed {
    logic                   valid;
    logic                   write;
    paddr_t                 paddr;
    mem_size_e              size;
    xlen_t                  data;
  } io_req_t;

  typedef struct packed {
    logic                   valid;
    xlen_t                  data;
    logic                   err;
  } io_resp_t;

  // LR, SC and AMO at the head
  typedef enum logic [2:0] {
    ATOM_LR,        // read line unique, set reservation
    ATOM_SC,        // write if the reservation holds
    ATOM_LOCK,      // AMO read: take the line in M and hold snoops
    ATOM_WRITE,     // AMO write and release
    ATOM_CLEAR      // drop the reservation
  } atomic_e;

  typedef struct packed {
    logic          valid;
    atomic_e       op;
    paddr_t        paddr;
    mem_size_e     size;
    xlen_t         data;
  } atomic_req_t;

  typedef struct packed {
    logic          valid;
    xlen_t         data;
    logic          sc_fail;
    logic          err;
  } atomic_resp_t;

  // Load pipe slot taken by the LSU for a recycled load or a walker read
  typedef struct packed {
    logic    valid;
    logic    dst_valid;
    logic    is_fp;
    preg_t   pdst;
  } recycle_t;

  // Ordering violation, LSU to GCT
  typedef struct packed {
    logic              valid;
    gct_tag_t          gct;       // group of the load
    logic              scalar;    // store shares the load's group
  } order_flush_t;

  // ==========================================================================
  // I-CACHE LINE REQUESTS THROUGH THE DCU
  // ==========================================================================
  typedef struct packed {
    logic                        valid;
    logic                        buf_id;
    logic [PADDR_W-1:LINE_OFF_W] line;
  } iline_req_t;

  typedef struct packed {
    logic                        valid;
    logic                        buf_id;
    logic [1:0]                  beat;
    logic [AXI_DATA_W-1:0]       data;
    logic                        last;
    logic                        err;
  } iline_resp_t;

  // ==========================================================================
  // BUS ERROR RECORD
  // ==========================================================================
  // A completed store or a WriteBack that met an error response, DCU to GCT
  localparam int unsigned IRQ_BUS_ERR = 16;  // local interrupt, mip/mie bit

  typedef struct packed {
    logic                        valid;
    logic                        writeback;  // 0: completed store discarded
    paddr_t                      paddr;
  } bus_err_t;

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  function automatic logic gct_older(gct_tag_t a, gct_tag_t b);
    return (a.wrap == b.wrap) ? (a.idx < b.idx) : (a.idx > b.idx);
  endfunction

  // Exact only for ids less than a queue depth apart; a full queue compares
  // against its head instead.
  function automatic logic lsq_older(lsq_id_t a, lsq_id_t b);
    return (a.wrap == b.wrap) ? (a.idx < b.idx) : (a.idx > b.idx);
  endfunction

  function automatic gct_tag_t gct_next(gct_tag_t t);
    gct_tag_t n;
    if (t.idx == GCT_IDX_W'(GCT_DEPTH - 1)) begin
      n.idx  = '0;
      n.wrap = ~t.wrap;
    end else begin
      n.idx  = t.idx + 1'b1;
      n.wrap = t.wrap;
    end
    return n;
  endfunction

  // Sklansky prefix sum of two words. Sums on critical paths use it, so
  // their carry path stays logarithmic whatever adder synthesis would pick.
  localparam int unsigned SUM_LEVELS = $clog2(XLEN);

  function automatic xlen_t prefix_sum(xlen_t a, xlen_t b, logic carry_in);
    xlen_t propagate;
    xlen_t generate_group;
    xlen_t propagate_group;
    propagate         = a ^ b;
    generate_group    = a & b;
    propagate_group   = propagate;
    generate_group[0] = generate_group[0] || (propagate[0] && carry_in);
    for (int level = 0; level < SUM_LEVELS; level++) begin
      for (int i = 0; i < XLEN; i++) begin
        if (((i >> level) & 1) == 1) begin
          logic [SUM_LEVELS-1:0] j;
          j                  = SUM_LEVELS'(((i >> level) << level) - 1);
          generate_group[i]  = generate_group[i] || (propagate_group[i] && generate_group[j]);
          propagate_group[i] = propagate_group[i] && propagate_group[j];
        end
      end
    end
    return propagate ^ {generate_group[XLEN-2:0], carry_in};
  endfunction

endpackage
