// LR, SC and AMO accesses of the data cache, done in LP1 of the line pipe.
module enc_dcu_atomic
  import enc_pkg::*;
  import enc_dcu_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,

  // Request, held by the LSU until ready
  input  atomic_req_t                        req_i,
  output logic                               ready_o,
  output atomic_resp_t                       resp_o,

  // LP1 lookup of the request's line
  input  logic                               lp1_atomic_i,
  input  logic                               hit_i,
  input  logic [DC_WAY_W-1:0]                hit_way_i,
  input  mesi_e                              hit_state_i,
  output logic                               need_line_o,

  // Bank access on the LP1 edge
  output logic                               bank_read_o,
  output logic                               bank_write_o,
  output logic [ROW_W-1:0]                   bank_row_o,
  output logic [DC_BANK_W-1:0]               bank_o,
  output logic [DW_BYTES-1:0]                bank_mask_o,
  output logic [XLEN-1:0]                    bank_wdata_o,
  input  logic [DC_BANKS-1:0][XLEN-1:0]      bank_rdata_i,

  // Line held between the AMO read and its write, and the reservation
  output logic                               lock_valid_o,
  output logic [DC_SET_W-1:0]                lock_set_o,
  output logic [DC_WAY_W-1:0]                lock_way_o,
  output line_addr_t                         lock_line_o,
  output logic                               reserved_o,
  output line_addr_t                         reserved_line_o,

  // Snoop that leaves a line in S or I
  input  logic                               snoop_take_i,
  input  line_addr_t                         snoop_line_i,

  // Fill events that end an ownership request of this unit
  input  logic                               evict_i,
  input  line_addr_t                         evict_line_i,
  input  logic                               fill_err_i,
  input  line_addr_t                         fill_err_line_i
);

  // ==========================================================================
  // REQUEST DECODE
  // ==========================================================================
  line_addr_t            line;
  logic [DC_SET_W-1:0]   set;
  logic [DC_BANK_W-1:0]  bank;
  logic [2:0]            offset;
  logic [DW_BYTES-1:0]   size_mask;
  logic                  owned;
  logic                  reads_line;

  assign line   = req_i.paddr[PADDR_W-1:LINE_OFF_W];
  assign set    = line[DC_SET_W-1:0];
  assign bank   = req_i.paddr[3 +: DC_BANK_W];
  assign offset = req_i.paddr[2:0];
  assign owned  = hit_i && (hit_state_i inside {MESI_E, MESI_M});

  assign reads_line = (req_i.op == ATOM_LR) || (req_i.op == ATOM_LOCK);

  always_comb begin
    unique case (req_i.size)
      SIZE_B:  size_mask = 8'h01;
      SIZE_H:  size_mask = 8'h03;
      SIZE_W:  size_mask = 8'h0f;
      default: size_mask = 8'hff;
    endcase
  end

  // ==========================================================================
  // RESERVATION, LOCK AND ERRORS
  // ==========================================================================
  logic                  reserved_q;
  line_addr_t            reserved_line_q;
  logic                  lock_q;
  line_addr_t            lock_line_q;
  logic [DC_SET_W-1:0]   lock_set_q;
  logic [DC_WAY_W-1:0]   lock_way_q;
  logic                  error_q;
  logic                  sc_success;
  logic                  write_ok;
  logic                  answer;

  assign sc_success = (req_i.op == ATOM_SC) && reserved_q && (reserved_line_q == line) && owned;
  assign write_ok   = (req_i.op == ATOM_WRITE) && lock_q && owned
                      && lock_set_q == set && lock_way_q == hit_way_i;

  // A line op that finds the line absent or shared asks for ownership and
  // is taken again once the fill has landed. A failed fill ends it.
  assign need_line_o = lp1_atomic_i && reads_line && !owned && !error_q;
  assign answer      = lp1_atomic_i && (!reads_line || owned || error_q);
  assign ready_o     = answer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q      <= 1'b0;
      reserved_line_q <= '0;
      lock_q          <= 1'b0;
      lock_line_q     <= '0;
      lock_set_q      <= '0;
      lock_way_q      <= '0;
      error_q         <= 1'b0;
    end else begin
      if (evict_i && reserved_q && evict_line_i == reserved_line_q) begin
        reserved_q <= 1'b0;
      end
      if (snoop_take_i && reserved_q && snoop_line_i == reserved_line_q) begin
        reserved_q <= 1'b0;
      end
      if (fill_err_i && req_i.valid && reads_line && fill_err_line_i == line) begin
        error_q <= 1'b1;
      end
      if (answer) begin
        error_q <= 1'b0;
        unique case (req_i.op)
          ATOM_LR: begin
            reserved_q      <= owned;
            reserved_line_q <= line;
          end
          ATOM_LOCK: begin
            lock_q      <= owned;
            lock_line_q <= line;
            lock_set_q  <= set;
            lock_way_q <= hit_way_i;
          end
          ATOM_WRITE: begin
            lock_q <= 1'b0;
          end
          ATOM_CLEAR: begin
            reserved_q <= 1'b0;
            lock_q     <= 1'b0;
          end
          default: begin
            reserved_q <= 1'b0;
          end
        endcase
      end
    end
  end

  assign lock_valid_o = lock_q;
  assign lock_set_o   = lock_set_q;
  assign lock_way_o   = lock_way_q;
  assign lock_line_o  = lock_line_q;
  assign reserved_o      = reserved_q;
  assign reserved_line_o = reserved_line_q;

  // ==========================================================================
  // BANK ACCESS
  // ==========================================================================
  assign bank_read_o  = answer && reads_line && owned;
  assign bank_write_o = answer && (sc_success || write_ok);
  assign bank_row_o   = {set, hit_way_i};
  assign bank_o       = bank;
  assign bank_mask_o  = size_mask << offset;
  assign bank_wdata_o = req_i.data << {offset, 3'b000};

  // ==========================================================================
  // RESPONSE
  // ==========================================================================
  // Read data comes out of the bank in the cycle after LP1
  logic                  resp_valid_q;
  logic                  resp_read_q;
  logic                  resp_fail_q;
  logic                  resp_err_q;
  logic [DC_BANK_W-1:0]  resp_bank_q;
  logic [2:0]            resp_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q  <= 1'b0;
      resp_read_q   <= 1'b0;
      resp_fail_q   <= 1'b0;
      resp_err_q    <= 1'b0;
      resp_bank_q   <= '0;
      resp_offset_q <= '0;
    end else begin
      resp_valid_q  <= answer;
      resp_read_q   <= bank_read_o;
      resp_fail_q   <= (req_i.op == ATOM_SC) && !sc_success;
      resp_err_q    <= error_q || ((req_i.op == ATOM_WRITE) && !write_ok);
      resp_bank_q   <= bank;
      resp_offset_q <= offset;
    end
  end

  always_comb begin
    resp_o         = '0;
    resp_o.valid   = resp_valid_q;
    resp_o.sc_fail = resp_fail_q;
    resp_o.err     = resp_err_q;
    if (resp_read_q) begin
      resp_o.data = bank_rdata_i[resp_bank_q] >> {resp_offset_q, 3'b000};
    end
  end

endmodule
