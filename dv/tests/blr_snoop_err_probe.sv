// =============================================================================
// blr_snoop_err_probe.sv : snoop answers dropped in one cycle
// =============================================================================

// Bound into every blr_snoop_collect of the four-slice testbench
module blr_snoop_err_probe
  import blr_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input err_report_t [SNP_ERR_PORTS-1:0] err_i
);

  int slice = -1;

  initial slice = blr_tb_pkg::slice_of_path($sformatf("%m"));

  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && slice >= 0) begin
      logic [SNP_ERR_PORTS-1:0] ports;
      for (int port = 0; port < SNP_ERR_PORTS; port++) ports[port] = err_i[port].valid === 1'b1;
      if ($countones(ports) >= 2) begin
        blr_test_pkg::snp_bad_cycles[slice]++;
        blr_test_pkg::snp_bad_ports[slice] = ports;
      end
    end
  end

endmodule
