// Checker of the core's outputs: every control output known, and data known where it is presented.
module enc_gate_known
  import enc_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    check_i,    // sample this cycle

  input  logic                    axi_awvalid_i,
  input  logic [AXI_ID_W-1:0]     axi_awid_i,
  input  logic [AXI_ADDR_W-1:0]   axi_awaddr_i,
  input  logic [7:0]              axi_awlen_i,
  input  logic [2:0]              axi_awsize_i,
  input  logic [1:0]              axi_awburst_i,
  input  logic                    axi_awlock_i,
  input  logic [3:0]              axi_awcache_i,
  input  logic [2:0]              axi_awprot_i,
  input  logic [2:0]              axi_awsnoop_i,
  input  logic [1:0]              axi_awdomain_i,
  input  logic [1:0]              axi_awbar_i,
  input  logic                    axi_wvalid_i,
  input  logic [AXI_STRB_W-1:0]   axi_wstrb_i,
  input  logic                    axi_wlast_i,
  input  logic                    axi_bready_i,
  input  logic                    axi_wack_i,
  input  logic                    axi_arvalid_i,
  input  logic [AXI_ID_W-1:0]     axi_arid_i,
  input  logic [AXI_ADDR_W-1:0]   axi_araddr_i,
  input  logic [7:0]              axi_arlen_i,
  input  logic [2:0]              axi_arsize_i,
  input  logic [1:0]              axi_arburst_i,
  input  logic                    axi_arlock_i,
  input  logic [3:0]              axi_arcache_i,
  input  logic [2:0]              axi_arprot_i,
  input  logic [3:0]              axi_arsnoop_i,
  input  logic [1:0]              axi_ardomain_i,
  input  logic [1:0]              axi_arbar_i,
  input  logic                    axi_rready_i,
  input  logic                    axi_rack_i,
  input  logic                    ace_acready_i,
  input  logic                    ace_crvalid_i,
  input  logic [4:0]              ace_crresp_i,
  input  logic                    ace_cdvalid_i,
  input  logic                    ace_cdlast_i,
  input  logic [AXI_DATA_W-1:0]   axi_wdata_i,
  input  logic [AXI_DATA_W-1:0]   ace_cddata_i,

  output int unsigned             errors_o,
  output longint unsigned         samples_o
);

  localparam int unsigned REPORT_LIMIT = 20;

  int unsigned     errors;
  longint unsigned samples;

  assign errors_o  = errors;
  assign samples_o = samples;

  function automatic void flag(string name, logic [AXI_DATA_W-1:0] value);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("X CHECK cycle %0d after reset: %s is %h", samples, name, value);
    end
  endfunction

  // Sampled on the falling edge, half a cycle after the outputs change. The
  // first sample is the cycle in which reset ends.
  always @(negedge clk_i) begin
    if (check_i) begin
      samples++;

      // CONTROL OUTPUTS
      if ($isunknown(axi_awvalid_i)) begin
        flag("axi_awvalid_o", AXI_DATA_W'(axi_awvalid_i));
      end
      if ($isunknown(axi_awid_i)) begin
        flag("axi_awid_o", AXI_DATA_W'(axi_awid_i));
      end
      if ($isunknown(axi_awaddr_i)) begin
        flag("axi_awaddr_o", AXI_DATA_W'(axi_awaddr_i));
      end
      if ($isunknown(axi_awlen_i)) begin
        flag("axi_awlen_o", AXI_DATA_W'(axi_awlen_i));
      end
      if ($isunknown(axi_awsize_i)) begin
        flag("axi_awsize_o", AXI_DATA_W'(axi_awsize_i));
      end
      if ($isunknown(axi_awburst_i)) begin
        flag("axi_awburst_o", AXI_DATA_W'(axi_awburst_i));
      end
      if ($isunknown(axi_awlock_i)) begin
        flag("axi_awlock_o", AXI_DATA_W'(axi_awlock_i));
      end
      if ($isunknown(axi_awcache_i)) begin
        flag("axi_awcache_o", AXI_DATA_W'(axi_awcache_i));
      end
      if ($isunknown(axi_awprot_i)) begin
        flag("axi_awprot_o", AXI_DATA_W'(axi_awprot_i));
      end
      if ($isunknown(axi_awsnoop_i)) begin
        flag("axi_awsnoop_o", AXI_DATA_W'(axi_awsnoop_i));
      end
      if ($isunknown(axi_awdomain_i)) begin
        flag("axi_awdomain_o", AXI_DATA_W'(axi_awdomain_i));
      end
      if ($isunknown(axi_awbar_i)) begin
        flag("axi_awbar_o", AXI_DATA_W'(axi_awbar_i));
      end
      if ($isunknown(axi_wvalid_i)) begin
        flag("axi_wvalid_o", AXI_DATA_W'(axi_wvalid_i));
      end
      if ($isunknown(axi_wstrb_i)) begin
        flag("axi_wstrb_o", AXI_DATA_W'(axi_wstrb_i));
      end
      if ($isunknown(axi_wlast_i)) begin
        flag("axi_wlast_o", AXI_DATA_W'(axi_wlast_i));
      end
      if ($isunknown(axi_bready_i)) begin
        flag("axi_bready_o", AXI_DATA_W'(axi_bready_i));
      end
      if ($isunknown(axi_wack_i)) begin
        flag("axi_wack_o", AXI_DATA_W'(axi_wack_i));
      end
      if ($isunknown(axi_arvalid_i)) begin
        flag("axi_arvalid_o", AXI_DATA_W'(axi_arvalid_i));
      end
      if ($isunknown(axi_arid_i)) begin
        flag("axi_arid_o", AXI_DATA_W'(axi_arid_i));
      end
      if ($isunknown(axi_araddr_i)) begin
        flag("axi_araddr_o", AXI_DATA_W'(axi_araddr_i));
      end
      if ($isunknown(axi_arlen_i)) begin
        flag("axi_arlen_o", AXI_DATA_W'(axi_arlen_i));
      end
      if ($isunknown(axi_arsize_i)) begin
        flag("axi_arsize_o", AXI_DATA_W'(axi_arsize_i));
      end
      if ($isunknown(axi_arburst_i)) begin
        flag("axi_arburst_o", AXI_DATA_W'(axi_arburst_i));
      end
      if ($isunknown(axi_arlock_i)) begin
        flag("axi_arlock_o", AXI_DATA_W'(axi_arlock_i));
      end
      if ($isunknown(axi_arcache_i)) begin
        flag("axi_arcache_o", AXI_DATA_W'(axi_arcache_i));
      end
      if ($isunknown(axi_arprot_i)) begin
        flag("axi_arprot_o", AXI_DATA_W'(axi_arprot_i));
      end
      if ($isunknown(axi_arsnoop_i)) begin
        flag("axi_arsnoop_o", AXI_DATA_W'(axi_arsnoop_i));
      end
      if ($isunknown(axi_ardomain_i)) begin
        flag("axi_ardomain_o", AXI_DATA_W'(axi_ardomain_i));
      end
      if ($isunknown(axi_arbar_i)) begin
        flag("axi_arbar_o", AXI_DATA_W'(axi_arbar_i));
      end
      if ($isunknown(axi_rready_i)) begin
        flag("axi_rready_o", AXI_DATA_W'(axi_rready_i));
      end
      if ($isunknown(axi_rack_i)) begin
        flag("axi_rack_o", AXI_DATA_W'(axi_rack_i));
      end
      if ($isunknown(ace_acready_i)) begin
        flag("ace_acready_o", AXI_DATA_W'(ace_acready_i));
      end
      if ($isunknown(ace_crvalid_i)) begin
        flag("ace_crvalid_o", AXI_DATA_W'(ace_crvalid_i));
      end
      if ($isunknown(ace_crresp_i)) begin
        flag("ace_crresp_o", AXI_DATA_W'(ace_crresp_i));
      end
      if ($isunknown(ace_cdvalid_i)) begin
        flag("ace_cdvalid_o", AXI_DATA_W'(ace_cdvalid_i));
      end
      if ($isunknown(ace_cdlast_i)) begin
        flag("ace_cdlast_o", AXI_DATA_W'(ace_cdlast_i));
      end

      // DATA UNDER ITS VALID
      // Write data counts only in the bytes its strobes enable.
      if (axi_wvalid_i === 1'b1) begin
        for (int b = 0; b < AXI_STRB_W; b++) begin
          if (axi_wstrb_i[b] === 1'b1 && $isunknown(axi_wdata_i[8*b+:8])) begin
            flag("axi_wdata_o", axi_wdata_i);
            break;
          end
        end
      end
      if (ace_cdvalid_i === 1'b1 && $isunknown(ace_cddata_i)) begin
        flag("ace_cddata_o", ace_cddata_i);
      end
    end
  end

endmodule
