// Saturation testbench top

module az_saturate_tb
  import az_pkg::*;
#(
    localparam int unsigned DATA_W = 20,
    localparam int unsigned WORD_W = ACQ_WORD_W,
    localparam int unsigned SCALE_W = WORD_W + DATA_W - 1,
    localparam int unsigned BUTTERFLY_W = DATA_W + 2,
    localparam int unsigned TWIDDLE_W = DATA_W + 3
) (
    input  logic signed [    SCALE_W-1:0] scale_value_i,
    output logic signed [     DATA_W-1:0] scale_value_o,
    output logic                          scale_saturated_o,
    input  logic signed [BUTTERFLY_W-1:0] butterfly_value_i,
    output logic signed [     DATA_W-1:0] butterfly_value_o,
    output logic                          butterfly_saturated_o,
    input  logic signed [  TWIDDLE_W-1:0] twiddle_value_i,
    output logic signed [     DATA_W-1:0] twiddle_value_o,
    output logic                          twiddle_saturated_o,
    input  logic signed [     DATA_W-1:0] word_value_i,
    output logic signed [     WORD_W-1:0] word_value_o,
    output logic                          word_saturated_o
);

  // Raise an input part to the transform's data word
  az_saturate #(
      .IN_W (SCALE_W),
      .OUT_W(DATA_W)
  ) u_scale (
      .value_i    (scale_value_i),
      .value_o    (scale_value_o),
      .saturated_o(scale_saturated_o)
  );

  // Shift a butterfly result back to the data word
  az_saturate #(
      .IN_W (BUTTERFLY_W),
      .OUT_W(DATA_W)
  ) u_butterfly (
      .value_i    (butterfly_value_i),
      .value_o    (butterfly_value_o),
      .saturated_o(butterfly_saturated_o)
  );

  // Round a twiddle product sum to the data word
  az_saturate #(
      .IN_W (TWIDDLE_W),
      .OUT_W(DATA_W)
  ) u_twiddle (
      .value_i    (twiddle_value_i),
      .value_o    (twiddle_value_o),
      .saturated_o(twiddle_saturated_o)
  );

  // Round a last-stage part to the output word
  az_saturate #(
      .IN_W (DATA_W),
      .OUT_W(WORD_W)
  ) u_word (
      .value_i    (word_value_i),
      .value_o    (word_value_o),
      .saturated_o(word_saturated_o)
  );

endmodule
