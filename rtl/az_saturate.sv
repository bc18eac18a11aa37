// Signed saturation

module az_saturate #(
    parameter int unsigned IN_W  = 22,
    parameter int unsigned OUT_W = 20
) (
    input  logic signed [ IN_W-1:0] value_i,
    output logic signed [OUT_W-1:0] value_o,
    output logic                    saturated_o
);

  localparam logic signed [OUT_W-1:0] MAXIMUM = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam logic signed [OUT_W-1:0] MINIMUM = {1'b1, {(OUT_W - 1) {1'b0}}};

  // Test the bits above the result against its sign
  logic [IN_W-OUT_W:0] high;

  assign high = value_i[IN_W-1:OUT_W-1];
  assign saturated_o = high != '0 && high != '1;

  // Clip toward the input's sign
  assign value_o = !saturated_o ? value_i[OUT_W-1:0] : value_i[IN_W-1] ? MINIMUM : MAXIMUM;

  // Check the shape
  if (OUT_W >= IN_W) begin : gen_width_check
    $error("az_saturate: OUT_W must be below IN_W");
  end

endmodule
