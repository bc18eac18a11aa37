// Known-value check cycle count

module az_known_count #(
    parameter string       UNIT       = "unit",
    parameter int unsigned MIN_CYCLES = 10
) (
    input logic clk_i,
    input logic checked_i
);

  // Count the checked cycles
  longint unsigned checked_cycles;
  logic in_reset_q;

  initial begin
    checked_cycles = 0;
    in_reset_q = 1'b1;
  end

  always @(posedge clk_i) begin
    if (checked_i === 1'b1) begin
      if (in_reset_q) begin
        $display("known check: core reset released, %s outputs checked from time %0t", UNIT,
                 $time);
      end
      checked_cycles <= checked_cycles + 1;
    end
    in_reset_q <= checked_i !== 1'b1;
  end

  // Fail a run that ended before the check saw enough cycles
  final begin
    $display("known check: %0d core cycles checked out of reset", checked_cycles);
    if (checked_cycles < MIN_CYCLES) begin
      $error("known check saw only %0d core cycles out of reset, fewer than %0d", checked_cycles,
             MIN_CYCLES);
    end
  end

endmodule
