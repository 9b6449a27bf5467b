// Formal harness of the MSHRs: lines are held once, and each miss sends one read and offers one fill.
module enc_dcu_mshr_formal
  import enc_pkg::*;
  import enc_dcu_pkg::*;
#(
  parameter int unsigned LINE_ID_W = 3
) (
  input logic                     clk_i,
  input logic                     walk_done_i,
  input logic                     alloc_valid_i,
  input logic [LINE_ID_W-1:0]     alloc_line_i,   // low bits of the line, the rest zero
  input miss_kind_e               alloc_kind_i,
  input logic                     fill_take_i,
  input logic                     fill_done_i,
  input logic                     fill_reissue_i,
  input logic [MSHR_ID_W-1:0]     fill_done_id_i,
  input logic [NUM_EVB-1:0]       evb_valid_i,
  input logic                     iline_miss_i,
  input logic                     iline_miss_buf_i,
  input logic                     r_open_i,
  input logic                     io_read_i,
  input paddr_t                   io_addr_i,
  input logic [2:0]               io_size_i,
  input logic                     axi_arready_i,
  input logic                     axi_rvalid_i,
  input logic [AXI_ID_W-1:0]      axi_rid_i,
  input logic [3:0]               axi_rresp_i,
  input logic                     axi_rlast_i,
  input logic                     watch_i       // follow the miss allocated in this cycle
);

  logic                          rst_n;
  logic                          started_q = 1'b0;
  logic                          alloc_free;
  logic [MSHR_ID_W-1:0]          alloc_id;
  logic [NUM_MSHR-1:0]           entry_valid;
  logic [NUM_MSHR-1:0]           entry_arrived;
  line_addr_t [NUM_MSHR-1:0]     entry_line;
  logic                          fill_req;
  logic [MSHR_ID_W-1:0]          fill_id;
  line_addr_t                    fill_line;
  logic                          arvalid;
  logic [AXI_ID_W-1:0]           arid;
  logic                          rready;
  line_addr_t                    alloc_line;
  line_addr_t [NUM_EVB-1:0]      evb_line;

  // RESET
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end
  assign rst_n = started_q;

  // LINES
  // The MSHRs only store and compare lines, so lines that differ in their
  // low bits alone stand for any set of lines. Eight of them cover six
  // MSHRs. Eviction buffer entry e holds line e, so any hold pattern is
  // reached through the buffer's valid bits.
  assign alloc_line = line_addr_t'(alloc_line_i);

  always_comb begin
    for (int e = 0; e < NUM_EVB; e++) begin
      evb_line[e] = line_addr_t'(e);
    end
  end

  // Read data is only carried, so the data bus is idle
  enc_dcu_mshr u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .walk_done_i       (walk_done_i),
    .alloc_valid_i     (alloc_valid_i),
    .alloc_line_i      (alloc_line),
    .alloc_kind_i      (alloc_kind_i),
    .alloc_free_o      (alloc_free),
    .alloc_id_o        (alloc_id),
    .entry_valid_o     (entry_valid),
    .entry_arrived_o   (entry_arrived),
    .entry_line_o      (entry_line),
    .fill_req_o        (fill_req),
    .fill_id_o         (fill_id),
    .fill_line_o       (fill_line),
    .fill_kind_o       (),
    .fill_err_o        (),
    .fill_shared_o     (),
    .fill_dirty_o      (),
    .fill_take_i       (fill_take_i),
    .fill_read_id_i    ('0),
    .fill_read_data_o  (),
    .fill_done_i       (fill_done_i),
    .fill_reissue_i    (fill_reissue_i),
    .fill_done_id_i    (fill_done_id_i),
    .evb_valid_i       (evb_valid_i),
    .evb_line_i        (evb_line),
    .iline_miss_i      (iline_miss_i),
    .iline_miss_buf_i  (iline_miss_buf_i),
    .iline_miss_line_i ('0),
    .iline_busy_o      (),
    .r_open_i          (r_open_i),
    .iline_resp_o      (),
    .io_read_i         (io_read_i),
    .io_addr_i         (io_addr_i),
    .io_size_i         (io_size_i),
    .io_r_valid_o      (),
    .io_r_err_o        (),
    .axi_arvalid_o     (arvalid),
    .axi_arready_i     (axi_arready_i),
    .axi_arid_o        (arid),
    .axi_araddr_o      (),
    .axi_arsnoop_o     (),
    .axi_arlen_o       (),
    .axi_arsize_o      (),
    .axi_arcache_o     (),
    .axi_ardomain_o    (),
    .axi_rvalid_i      (axi_rvalid_i),
    .axi_rready_o      (rready),
    .axi_rid_i         (axi_rid_i),
    .axi_rdata_i       ('0),
    .axi_rresp_i       (axi_rresp_i),
    .axi_rlast_i       (axi_rlast_i),
    .axi_rack_o        ()
  );

  // BUS AND LINE PIPE STATE
  // Per MSHR, whether its read was accepted on AR and whether the line pipe
  // took its fill
  logic [NUM_MSHR-1:0] accepted_q = '0;
  logic [NUM_MSHR-1:0] in_pipe_q = '0;
  logic                ar_fire;
  logic                r_fire;

  assign ar_fire = arvalid && axi_arready_i;
  assign r_fire  = axi_rvalid_i && rready;

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      for (int i = 0; i < NUM_MSHR; i++) begin
        if (ar_fire && arid == AXI_ID_W'(i)) begin
          accepted_q[i] <= 1'b1;
        end
        if (r_fire && axi_rlast_i && axi_rid_i == AXI_ID_W'(i)) begin
          accepted_q[i] <= 1'b0;
        end
        if (fill_take_i && fill_id == MSHR_ID_W'(i)) begin
          in_pipe_q[i] <= 1'b1;
        end
        if ((fill_done_i || fill_reissue_i) && fill_done_id_i == MSHR_ID_W'(i)) begin
          in_pipe_q[i] <= 1'b0;
        end
      end
    end
  end

  // INPUTS
  // A miss joins an MSHR of its line, so a new one is allocated only for a
  // line no valid MSHR holds, and only while one is free. R beats of an MSHR
  // ID come only after its read was accepted and until its last beat. The
  // line pipe takes only the offered fill, and ends or reissues only an MSHR
  // whose fill it took, one a cycle.
  always_comb begin
    if (!rst_n) begin
      assume (!alloc_valid_i && !axi_rvalid_i && !fill_take_i && !fill_done_i && !fill_reissue_i);
    end
    if (alloc_valid_i) begin
      assume (alloc_free);
      for (int i = 0; i < NUM_MSHR; i++) begin
        assume (!entry_valid[i] || entry_line[i] != alloc_line);
      end
    end
    if (axi_rvalid_i && axi_rid_i < AXI_ID_W'(NUM_MSHR)) begin
      assume (accepted_q[axi_rid_i[MSHR_ID_W-1:0]]);
    end
    if (fill_take_i) begin
      assume (fill_req);
    end
    if (fill_done_i || fill_reissue_i) begin
      assume (!(fill_done_i && fill_reissue_i));
      assume (fill_done_id_i < MSHR_ID_W'(NUM_MSHR) && in_pipe_q[fill_done_id_i]);
    end
  end

  // WATCHED MISS
  logic                 armed_q = 1'b0;
  logic [MSHR_ID_W-1:0] watch_q;
  logic [1:0]           line_q;
  logic                 sent_q;
  logic                 arrived_q;
  logic                 taken_q;

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      if (armed_q) begin
        if (ar_fire && arid == AXI_ID_W'(watch_q)) begin
          sent_q <= 1'b1;
        end
        if (r_fire && axi_rlast_i && axi_rid_i == AXI_ID_W'(watch_q)) begin
          arrived_q <= 1'b1;
        end
        if (fill_take_i && fill_id == watch_q) begin
          taken_q <= 1'b1;
        end
        if (fill_reissue_i && fill_done_id_i == watch_q) begin
          sent_q    <= 1'b0;
          arrived_q <= 1'b0;
          taken_q   <= 1'b0;
        end
        if (fill_done_i && fill_done_id_i == watch_q) begin
          armed_q <= 1'b0;
        end
      end else if (alloc_valid_i && watch_i) begin
        armed_q   <= 1'b1;
        watch_q   <= alloc_id;
        line_q    <= alloc_line_i[1:0];
        sent_q    <= 1'b0;
        arrived_q <= 1'b0;
        taken_q   <= 1'b0;
      end
    end
  end

  // CHECKS
  always_comb begin
    if (rst_n) begin
      // No two MSHRs hold one line
      for (int i = 0; i < NUM_MSHR; i++) begin
        for (int j = i + 1; j < NUM_MSHR; j++) begin
          assert (!(entry_valid[i] && entry_valid[j] && entry_line[i] == entry_line[j]));
        end
      end

      // The watched miss holds its MSHR, sends its read once, and offers
      // its fill once, after its last beat, with its line
      if (armed_q) begin
        assert (entry_valid[watch_q]);
        assert (entry_line[watch_q][1:0] == line_q);
        if (ar_fire && arid == AXI_ID_W'(watch_q)) begin
          assert (!sent_q);
        end
        if (fill_req && fill_id == watch_q) begin
          assert (arrived_q && !taken_q);
          assert (fill_line[1:0] == line_q);
        end
      end
    end
  end

endmodule
