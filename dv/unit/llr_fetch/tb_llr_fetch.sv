// LLR fetch unit testbench

module tb_llr_fetch;

  // Build both read latencies into one binary; +latency picks the bench that runs
  tb_llr_fetch_bench #(
    .LLR_READ_LATENCY(2)
  ) u_latency2 ();

  tb_llr_fetch_bench #(
    .LLR_READ_LATENCY(3)
  ) u_latency3 ();

  initial begin
    int latency;
    if (!$value$plusargs("latency=%d", latency) || !(latency inside {2, 3})) begin
      $fatal(1, "tb_llr_fetch: +latency=2 or +latency=3 is required");
    end
  end

endmodule
