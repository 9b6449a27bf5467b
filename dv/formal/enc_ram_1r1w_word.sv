// Stand-in for the 1R1W RAM wrapper in the L2 TLB proof: the set the harness tracks is stored, every other read is free.
module enc_ram_1r1w #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [WIDTH-1:0]  rdata_o,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [WIDTH-1:0]  wdata_i
);

  logic [WIDTH-1:0] word_q;
  logic [WIDTH-1:0] rdata_q;
  logic             tracked_q;

  // A read of the address written in the same cycle returns the old data
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      tracked_q <= (raddr_i == ADDR_W'(enc_mmu_l2tlb_formal.track_q));
      rdata_q   <= word_q;
    end
    if (we_i && (waddr_i == ADDR_W'(enc_mmu_l2tlb_formal.track_q))) begin
      word_q <= wdata_i;
    end
  end

  assign rdata_o = tracked_q ? rdata_q : WIDTH'(enc_mmu_l2tlb_formal.free_row_i);

endmodule
