// Walker and its M39 copy side by side on the same inputs, every output compared in every cycle.
module enc_m39_miter
  import enc_pkg::*;
  import enc_mmu_pkg::*;
(
  input logic                                   clk_i,
  input walk_start_t                            start_i,
  input logic                                   kill_i,
  input logic                                   lookup_grant_i,
  input glookup_resp_t                          lookup_resp_i,
  input logic          [1:0]                    pmp_allow_i,  // verdict of the cut-free PMP check
  input logic                                   pmp_split_i,
  input logic                                   read_ready_i,
  input logic                                   resp_valid_i,
  input xlen_t                                  resp_data_i,
  input logic                                   resp_err_i,
  input logic                                   take_i
);

  // RESET
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end
  assign rst_n = started_q;

  // OUTPUTS OF BOTH
  typedef struct packed {
    logic          idle;
    logic          joinable;
    walk_key_t     key;
    glookup_req_t  lookup;
    logic          read_valid;
    paddr_t        read_paddr;
    ptec_write_t   ptec_write;
    logic          gfill_valid;
    leaf_t         gfill_leaf;
    logic          done;
    result_e       result;
    leaf_t         leaf;
    gfault_t       gfault;
  } walker_out_t;

  walker_out_t original;
  walker_out_t mutant;

  enc_mmu_walker u_original (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .start_i       (start_i),
    .kill_i        (kill_i),
    .idle_o        (original.idle),
    .joinable_o    (original.joinable),
    .key_o         (original.key),
    .lookup_o      (original.lookup),
    .lookup_grant_i(lookup_grant_i),
    .lookup_resp_i (lookup_resp_i),
    .pmp_cfg_i     ('0),
    .pmp_addr_i    ('0),
    .pmp_ignore_i  ('0),
    .read_valid_o  (original.read_valid),
    .read_paddr_o  (original.read_paddr),
    .read_ready_i  (read_ready_i),
    .resp_valid_i  (resp_valid_i),
    .resp_data_i   (resp_data_i),
    .resp_err_i    (resp_err_i),
    .ptec_write_o  (original.ptec_write),
    .gfill_valid_o (original.gfill_valid),
    .gfill_leaf_o  (original.gfill_leaf),
    .done_o        (original.done),
    .result_o      (original.result),
    .leaf_o        (original.leaf),
    .gfault_o      (original.gfault),
    .take_i        (take_i)
  );

  enc_mmu_walker_m39 u_mutant (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .start_i       (start_i),
    .kill_i        (kill_i),
    .idle_o        (mutant.idle),
    .joinable_o    (mutant.joinable),
    .key_o         (mutant.key),
    .lookup_o      (mutant.lookup),
    .lookup_grant_i(lookup_grant_i),
    .lookup_resp_i (lookup_resp_i),
    .pmp_cfg_i     ('0),
    .pmp_addr_i    ('0),
    .pmp_ignore_i  ('0),
    .read_valid_o  (mutant.read_valid),
    .read_paddr_o  (mutant.read_paddr),
    .read_ready_i  (read_ready_i),
    .resp_valid_i  (resp_valid_i),
    .resp_data_i   (resp_data_i),
    .resp_err_i    (resp_err_i),
    .ptec_write_o  (mutant.ptec_write),
    .gfill_valid_o (mutant.gfill_valid),
    .gfill_leaf_o  (mutant.gfill_leaf),
    .done_o        (mutant.done),
    .result_o      (mutant.result),
    .leaf_o        (mutant.leaf),
    .gfault_o      (mutant.gfault),
    .take_i        (take_i)
  );

  // SAME OUTPUTS
  always_comb begin
    if (rst_n) begin
      assert (original == mutant);
    end
  end

endmodule
