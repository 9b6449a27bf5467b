// AXI memory for the LSU testbench with the real D-cache: in-order bursts, late writes, no snoops.
module lsu_axi_memory
  import enc_pkg::*;
  import lsu_model_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     awvalid_i,
  output logic                     awready_o,
  input  logic [AXI_ID_W-1:0]      awid_i,
  input  logic [AXI_ADDR_W-1:0]    awaddr_i,
  input  logic [7:0]               awlen_i,
  input  logic                     wvalid_i,
  output logic                     wready_o,
  input  logic [AXI_DATA_W-1:0]    wdata_i,
  input  logic [AXI_STRB_W-1:0]    wstrb_i,
  input  logic                     wlast_i,
  output logic                     bvalid_o,
  input  logic                     bready_i,
  output logic [AXI_ID_W-1:0]      bid_o,
  input  logic                     arvalid_i,
  output logic                     arready_o,
  input  logic [AXI_ID_W-1:0]      arid_i,
  input  logic [AXI_ADDR_W-1:0]    araddr_i,
  input  logic [7:0]               arlen_i,
  output logic                     rvalid_o,
  input  logic                     rready_i,
  output logic [AXI_ID_W-1:0]      rid_o,
  output logic [AXI_DATA_W-1:0]    rdata_o,
  output logic                     rlast_o
);

  localparam int unsigned LATENCY = 20;
  // A write lands and answers on B up to this many cycles after its last
  // beat, so a read that does not wait for B sees the old line
  localparam int unsigned WRITE_DELAY_MAX = 40;
  localparam int unsigned BEAT    = AXI_DATA_W / 8;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    longint unsigned       addr;
    int                    beats;
    int                    ready_at;
  } burst_t;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    longint unsigned       addr[$];
    byte unsigned          data[$];
    int                    land_at;
  } landing_t;

  byte unsigned mem[longint unsigned];
  burst_t       reads[$];
  burst_t       writes[$];
  landing_t     landings[$];
  landing_t     filling;
  logic [AXI_ID_W-1:0] responses[$];
  int           now;
  int unsigned  reads_behind_writes = 0;   // reads asked while a write to the line was unanswered
  int unsigned  rereads = 0;               // reads of a line written back before
  bit           written[longint unsigned];
  int           beat;
  int           wbeat;

  function automatic byte unsigned read_byte(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : lsu_model::backing(addr);
  endfunction

  // Outputs are registers set at each edge from the queues, so every
  // simulator sees the same handshakes
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready_o <= 1'b0;
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      rvalid_o  <= 1'b0;
      rid_o     <= '0;
      rdata_o   <= '0;
      rlast_o   <= 1'b0;
      bvalid_o  <= 1'b0;
      bid_o     <= '0;
      reads.delete();
      writes.delete();
      landings.delete();
      filling.addr.delete();
      filling.data.delete();
      responses.delete();
      now   = 0;
      beat  = 0;
      wbeat = 0;
    end else begin
      burst_t req;
      now++;
      if (arvalid_i && arready_o) begin
        req.id       = arid_i;
        req.addr     = {16'h0, araddr_i} & ~longint'(BEAT - 1);
        req.beats    = arlen_i + 1;
        req.ready_at = now + LATENCY;
        reads.push_back(req);
        if (written.exists(req.addr >> LINE_OFF_W)) begin
          rereads++;
        end
        // The D-cache must hold a read behind the write-back of its line
        foreach (writes[w]) begin
          if ((writes[w].addr >> LINE_OFF_W) == (req.addr >> LINE_OFF_W)) begin
            reads_behind_writes++;
            $error("axi: read of %0h while its write-back is unanswered", req.addr);
          end
        end
        foreach (landings[w]) begin
          if ((landings[w].addr.size() > 0) && ((landings[w].addr[0] >> LINE_OFF_W) == (req.addr >> LINE_OFF_W))) begin
            reads_behind_writes++;
            $error("axi: read of %0h while its write-back is unanswered", req.addr);
          end
        end
      end
      if (rvalid_o && rready_i) begin
        if (rlast_o) begin
          void'(reads.pop_front());
          beat = 0;
        end else begin
          beat++;
        end
      end
      if (wvalid_i && wready_o) begin
        for (int b = 0; b < BEAT; b++) begin
          if (wstrb_i[b]) begin
            filling.addr.push_back(writes[0].addr + longint'(wbeat * BEAT) + b);
            filling.data.push_back(wdata_i[b*8 +: 8]);
          end
        end
        if (wlast_i) begin
          filling.id      = writes[0].id;
          filling.land_at = now + int'($urandom % WRITE_DELAY_MAX);
          landings.push_back(filling);
          filling.addr.delete();
          filling.data.delete();
          void'(writes.pop_front());
          wbeat = 0;
        end else begin
          wbeat++;
        end
      end
      if ((landings.size() > 0) && (landings[0].land_at <= now)) begin
        foreach (landings[0].addr[k]) begin
          mem[landings[0].addr[k]] = landings[0].data[k];
        end
        responses.push_back(landings[0].id);
        void'(landings.pop_front());
      end
      if (awvalid_i && awready_o) begin
        req.id       = awid_i;
        req.addr     = {16'h0, awaddr_i} & ~longint'(BEAT - 1);
        req.beats    = awlen_i + 1;
        req.ready_at = now;
        writes.push_back(req);
        written[req.addr >> LINE_OFF_W] = 1'b1;
      end
      if (bvalid_o && bready_i) begin
        void'(responses.pop_front());
      end

      // Next cycle's outputs
      arready_o <= (reads.size() < 8);
      awready_o <= (writes.size() < 8);
      wready_o  <= (writes.size() > 0);
      rvalid_o  <= 1'b0;
      rlast_o   <= 1'b0;
      if ((reads.size() > 0) && (reads[0].ready_at <= now)) begin
        logic [AXI_DATA_W-1:0] data;
        for (int b = 0; b < BEAT; b++) begin
          data[b*8 +: 8] = read_byte(reads[0].addr + longint'(beat * BEAT) + b);
        end
        rvalid_o <= 1'b1;
        rid_o    <= reads[0].id;
        rlast_o  <= (beat == reads[0].beats - 1);
        rdata_o  <= data;
      end
      bvalid_o <= (responses.size() > 0);
      bid_o    <= (responses.size() > 0) ? responses[0] : '0;
    end
  end

endmodule
