// Prefetch monitor, bound into the core: instruction prefetch requests, their later demand hits and drops.
module enc_tb_prefetch_mon
  import enc_pkg::*;
  import enc_ifu_pkg::*;
(
  input logic                          clk_i,
  input logic                          rst_ni,
  input logic                          prefetch_alloc,
  input logic                          prefetch_alloc_next,
  input prefetch_drop_t                prefetch_drop,
  input logic                          tag_fill,
  input ic_tag_write_t                 fill_tag_write,
  input iline_resp_t                   dcu_ifu_iline,
  input logic [NUM_MISS-1:0]           miss_prefetch,
  input line_t [NUM_MISS-1:0]          miss_line,
  input logic                          walk_active,
  input logic                          deliver,
  input logic                          fault,
  input logic                          f2_hit,
  input line_t                         f2_line
);

  longint unsigned hint_requests;
  longint unsigned next_requests;
  longint unsigned demand_hits;
  longint unsigned dropped_itlb_miss;
  longint unsigned dropped_no_exec;
  longint unsigned dropped_pmp;
  longint unsigned dropped_other;

  // Lines installed by a prefetch and not yet hit by demand fetch
  bit prefetched [line_t];

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // REQUESTS AND DROPS
      if (prefetch_alloc) begin
        if (prefetch_alloc_next) begin
          next_requests++;
        end else begin
          hint_requests++;
        end
      end
      dropped_itlb_miss += longint'(prefetch_drop.itlb_miss);
      dropped_no_exec   += longint'(prefetch_drop.no_exec);
      dropped_pmp       += longint'(prefetch_drop.pmp);
      dropped_other     += longint'($countones(prefetch_drop.other));

      // INSTALLS
      // A fence or reset walk forgets every line, and a demand fill of a
      // line makes it a demand line again
      if (walk_active) begin
        prefetched.delete();
      end else if (tag_fill && fill_tag_write.value.valid) begin
        if (miss_prefetch[dcu_ifu_iline.buf_id]) begin
          prefetched[miss_line[dcu_ifu_iline.buf_id]] = 1'b1;
        end else if (prefetched.exists(miss_line[dcu_ifu_iline.buf_id])) begin
          prefetched.delete(miss_line[dcu_ifu_iline.buf_id]);
        end
      end

      // DEMAND HITS
      if (deliver && !fault && f2_hit && prefetched.exists(f2_line)) begin
        demand_hits++;
        prefetched.delete(f2_line);
      end
    end
  end

  final begin
    $display("PREFETCH hint=%0d next_line=%0d demand_hits=%0d dropped_itlb_miss=%0d dropped_no_exec=%0d dropped_pmp=%0d dropped_other=%0d",
             hint_requests, next_requests, demand_hits, dropped_itlb_miss, dropped_no_exec,
             dropped_pmp, dropped_other);
  end

endmodule
