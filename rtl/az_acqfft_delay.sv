// Transform delay line

`include "az_assert.svh"

module az_acqfft_delay #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned START = 0,
    localparam int INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               core_clk_i,
    input  logic               core_rst_ni,
    input  logic               step_i,
    input  logic [INDEX_W-1:0] index_i,
    input  logic [  WIDTH-1:0] data_i,
    output logic [  WIDTH-1:0] data_o
);

  if (DEPTH < 8) begin : gen_registers

    logic [WIDTH-1:0] chain_q[DEPTH];

    // Shift one place per step
    always_ff @(posedge core_clk_i) begin
      if (step_i) begin
        chain_q[0] <= data_i;
        for (int i = 1; i < DEPTH; i++) begin
          chain_q[i] <= chain_q[i-1];
        end
      end
    end

    assign data_o = chain_q[DEPTH-1];

    // The ring index is not needed by a register chain
    logic unused_index;
    assign unused_index = ^index_i;

  end else begin : gen_ram

    // The single-port RAM holds pairs of points. An even step writes the pair gathered over the
    // previous two steps, and an odd step reads the pair that is due two steps later, so that
    // both the write data and the read data are registered next to the macro.
    localparam int unsigned WORDS = DEPTH / 2;
    localparam int WORD_ADDR_W = $clog2(WORDS);

    logic odd;
    logic [INDEX_W-1:0] next_index;
    logic [WORD_ADDR_W-1:0] address_q;
    logic write_q;
    logic [WIDTH-1:0] even_q;
    logic [2*WIDTH-1:0] pair_write_q;
    logic [2*WIDTH-1:0] read_data;
    logic [2*WIDTH-1:0] pair_q;
    logic [WIDTH-1:0] data_q;

    // Write the previous pair on even steps, read two pairs ahead on odd steps
    function automatic logic [WORD_ADDR_W-1:0] address_of(logic [INDEX_W-1:0] index);
      return index[0] ? WORD_ADDR_W'(index[INDEX_W-1:1] + 2) : WORD_ADDR_W'(index[INDEX_W-1:1] - 1);
    endfunction

    assign odd = index_i[0];
    assign next_index = index_i + 1'b1;

    // Register the address and write enable of the next step next to the macro
    always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
      if (!core_rst_ni) begin
        address_q <= address_of(INDEX_W'(START));
        write_q   <= !START[0];
      end else if (step_i) begin
        address_q <= address_of(next_index);
        write_q   <= !next_index[0];
      end
    end

    az_ram_1p #(
        .WIDTH(2 * WIDTH),
        .DEPTH(WORDS)
    ) u_ram (
        .clk_i  (core_clk_i),
        .en_i   (step_i),
        .we_i   (write_q),
        .addr_i (address_q),
        .wdata_i(pair_write_q),
        .rdata_o(read_data)
    );

    // Gather the pair to write
    always_ff @(posedge core_clk_i) begin
      if (step_i) begin
        if (odd) begin
          pair_write_q <= {data_i, even_q};
        end else begin
          even_q <= data_i;
        end
      end
    end

    // Capture the pair read on the odd step before, and present one point a step ahead
    always_ff @(posedge core_clk_i) begin
      if (step_i) begin
        data_q <= odd ? pair_q[WIDTH-1:0] : pair_q[2*WIDTH-1:WIDTH];
        if (!odd) begin
          pair_q <= read_data;
        end
      end
    end

    assign data_o = data_q;

    `AZ_ASSERT(address_in_step, core_clk_i, core_rst_ni, address_q == address_of(index_i
               ) && write_q == !odd)

  end

  // Check the shape
  if ((DEPTH & (DEPTH - 1)) != 0) begin : gen_depth_check
    $error("az_acqfft_delay: DEPTH must be a power of two");
  end

  `AZ_ASSERT(step_known, core_clk_i, core_rst_ni, !$isunknown(step_i))

endmodule
