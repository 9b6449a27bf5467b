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

  // older_q[i][j] is set when entry i is older than entry j
  logic [DEPTH-1:0][DEPTH-1:0] older_q;
  logic [DEPTH-1:0][DEPTH-1:0] older_d;
  logic [DEPTH-1:0]            new_entry;
  logic [DEPTH-1:0][SLOT_W-1:0] new_slot;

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
  // of its own group, so only its own row and column change.
  always_comb begin
    older_d = older_q;
    for (int n = 0; n < DEPTH; n++) begin
      if (new_entry[n]) begin
        for (int j = 0; j < DEPTH; j++) begin
          if (j != n) begin
            older_d[n][j] = new_entry[j] && (new_slot[j] > new_slot[n]);
            older_d[j][n] = !(new_entry[j] && (new_slot[j] > new_slot[n]));
          end else begin
            older_d[n][j] = 1'b0;
          end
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
          blocked = blocked | (request_i[p][j] & older_q[j][i]);
        end
        grant_o[p][i] = request_i[p][i] & !blocked;
      end
    end
  end

endmodule
