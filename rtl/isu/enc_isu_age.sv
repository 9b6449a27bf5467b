// Age matrix of one issue side and oldest-ready select for each of its ports.
module enc_isu_age
  import enc_pkg::*;
  import enc_isu_pkg::*;
#(
  parameter int unsigned DEPTH = ISU_DEPTH,
  parameter int unsigned PORTS = NUM_PORT_CLASSES
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic [SLOTS-1:0][DEPTH-1:0] alloc_i,     // one-hot entry written per dispatch slot
  input  logic [PORTS-1:0][DEPTH-1:0] request_i,
  output logic [PORTS-1:0][DEPTH-1:0] grant_o
);

  localparam int unsigned PAIRS = DEPTH * (DEPTH - 1) / 2;

  // Bit of the pair (i, j), i < j, in the upper triangle
  function automatic int unsigned pair(int unsigned i, int unsigned j);
    return i * DEPTH - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  // older_q holds "i is older than j" for i < j only; the lower half is its
  // complement, which halves the flops
  logic [PAIRS-1:0]             older_q;
  logic [PAIRS-1:0]             older_d;
  logic [DEPTH-1:0][DEPTH-1:0]  older;
  logic [DEPTH-1:0]             new_entry;
  logic [DEPTH-1:0][SLOT_W-1:0] new_slot;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = 0; j < DEPTH; j++) begin
        if (i < j) begin
          older[i][j] = older_q[pair(i, j)];
        end else if (i > j) begin
          older[i][j] = !older_q[pair(j, i)];
        end else begin
          older[i][j] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // ALLOCATION ORDER
  // ==========================================================================
  always_comb begin
    new_entry = '0;
    new_slot  = '0;
    for (int k = 0; k < SLOTS; k++) begin
      for (int e = 0; e < DEPTH; e++) begin
        if (alloc_i[k][e]) begin
          new_entry[e] = 1'b1;
          new_slot[e]  = SLOT_W'(k);
        end
      end
    end
  end

  // A new entry is younger than everything present and than the earlier slots
  // of its own group, so only the pairs it belongs to change
  always_comb begin
    older_d = older_q;
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = i + 1; j < DEPTH; j++) begin
        if (new_entry[i] && new_entry[j]) begin
          older_d[pair(i, j)] = new_slot[i] < new_slot[j];
        end else if (new_entry[i]) begin
          older_d[pair(i, j)] = 1'b0;
        end else if (new_entry[j]) begin
          older_d[pair(i, j)] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (|new_entry) begin
      older_q <= older_d;
    end
  end

  // ==========================================================================
  // SELECT
  // ==========================================================================
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < DEPTH; i++) begin
        logic blocked;
        blocked = 1'b0;
        for (int j = 0; j < DEPTH; j++) begin
          blocked = blocked | (request_i[p][j] & older[j][i]);
        end
        grant_o[p][i] = request_i[p][i] & !blocked;
      end
    end
  end

endmodule
