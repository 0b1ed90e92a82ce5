// Report writer unit testbench

module tb_report_wr;

  // Build three outstanding limits into one binary; +outstanding picks the bench that runs.
  // The bench at 2 has one decoder core, the others have two.
  tb_report_wr_bench #(
    .AXI_MAX_OUTSTANDING(2),
    .DEC_CORES          (1)
  ) u_outstanding2 ();

  tb_report_wr_bench #(
    .AXI_MAX_OUTSTANDING(4),
    .DEC_CORES          (2)
  ) u_outstanding4 ();

  tb_report_wr_bench #(
    .AXI_MAX_OUTSTANDING(8),
    .DEC_CORES          (2)
  ) u_outstanding8 ();

  initial begin
    int unsigned outstanding;
    if (!$value$plusargs("outstanding=%d", outstanding) || !(outstanding inside {2, 4, 8})) begin
      $fatal(1, "tb_report_wr: +outstanding=2, 4 or 8 is required");
    end
  end

endmodule
