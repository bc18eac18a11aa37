// Window refill proof harness

module az_corr_refill_fv (
    input logic clk_i
);

  az_corr_fv_env #(
      .NUM_SLICES        (2),
      .CONTEXTS_PER_SLICE(2),
      .REQUEST_WAIT      (4),
      .RESPONSE_LATENCY  (8)
  ) u_env (
      .clk_i(clk_i)
  );

endmodule
