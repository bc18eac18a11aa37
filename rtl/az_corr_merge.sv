// Round-robin merge of valid-ready streams

`include "az_assert.svh"

module az_corr_merge #(
    parameter int unsigned COUNT = 4,
    parameter int unsigned WIDTH = 32,
    localparam int INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1,
    localparam int unsigned ENTRIES = 2 ** INDEX_W
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [COUNT-1:0]            in_valid_i,
    output logic [COUNT-1:0]            in_ready_o,
    input  logic [COUNT-1:0][WIDTH-1:0] in_data_i,
    output logic                        out_valid_o,
    input  logic                        out_ready_i,
    output logic [WIDTH-1:0]            out_data_o
);

  logic               out_valid_q;
  logic [  WIDTH-1:0] out_data_q;
  logic               load;
  logic               any;
  logic [INDEX_W-1:0] pick;

  assign load = !out_valid_q || out_ready_i;

  az_corr_rr #(
      .COUNT(COUNT)
  ) u_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(in_valid_i),
      .take_i   (load),
      .any_o    (any),
      .index_o  (pick)
  );

  // Accept the granted input
  always_comb begin
    in_ready_o = '0;
    if (load && any) begin
      in_ready_o[pick] = 1'b1;
    end
  end

  // Pad the inputs with zeros, so that an index past the last input reads a known value instead of
  // one that synthesis may choose freely
  logic [ENTRIES-1:0][WIDTH-1:0] in_data_padded;

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      in_data_padded[i] = (i < COUNT) ? in_data_i[i] : '0;
    end
  end

  // Register the output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load && any) begin
      out_data_q <= in_data_padded[pick];
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  `AZ_ASSERT(output_held, clk_i, rst_ni, out_valid_o && !out_ready_i |=> out_valid_o && $stable
                                         (out_data_o))

  `AZ_ASSERT(one_accept, clk_i, rst_ni, $onehot0(in_ready_o))

endmodule
