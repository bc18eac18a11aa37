// Single-port RAM wrapper

`include "az_assert.svh"

module az_ram_1p
  import az_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk_i,
    input  logic                  en_i,
    input  logic                  we_i,
    input  logic [ADDR_WIDTH-1:0] addr_i,
    input  logic [     WIDTH-1:0] wdata_i,
    output logic [     WIDTH-1:0] rdata_o
);

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : gen_flops

    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] read_words[2**ADDR_WIDTH];
    logic [WIDTH-1:0] rdata_q;

    // Read zero past the end rather than an undefined word
    for (genvar a = 0; a < 2 ** ADDR_WIDTH; a++) begin : gen_read_word
      if (a < DEPTH) begin : gen_stored
        assign read_words[a] = memory_q[a];
      end else begin : gen_past_end
        assign read_words[a] = '0;
      end
    end

    // Write and read old data
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          memory_q[addr_i] <= wdata_i;
        end
        rdata_q <= read_words[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros

    localparam int unsigned MACRO = best_macro(RAM_KIND_1P, WIDTH, DEPTH);
    localparam int unsigned TILE_DEPTH = macro_depth(RAM_KIND_1P, MACRO);
    localparam int unsigned TILE_WIDTH = macro_width(RAM_KIND_1P, MACRO);
    localparam int TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_WIDTH = COLUMNS * TILE_WIDTH;

    logic [TILE_ADDR_WIDTH-1:0] tile_addr;
    logic [ROW_WIDTH-1:0] row;
    logic [ROW_WIDTH-1:0] row_q;
    logic [PADDED_WIDTH-1:0] wdata_padded;
    logic [ROWS-1:0] row_enable;
    // The padding bits of the last column are read back but not used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PADDED_WIDTH-1:0] row_rdata[2**ROW_WIDTH];
    /* verilator lint_on UNUSEDSIGNAL */

    // Split the address into row and word
    if (ADDR_WIDTH >= TILE_ADDR_WIDTH) begin : gen_addr_split
      assign tile_addr = addr_i[TILE_ADDR_WIDTH-1:0];
    end else begin : gen_addr_extend
      assign tile_addr = {{(TILE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, addr_i};
    end

    if (ROWS > 1) begin : gen_rows
      assign row = addr_i[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
    end else begin : gen_single_row
      assign row = 1'b0;
    end

    // Pad the write data to whole columns
    if (PADDED_WIDTH > WIDTH) begin : gen_wdata_pad
      assign wdata_padded = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wdata_i};
    end else begin : gen_wdata_exact
      assign wdata_padded = wdata_i;
    end

    // Enable only the addressed row
    assign row_enable = en_i ? ROWS'(1) << row : '0;

    // Place the tiles
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLUMNS; c++) begin : gen_column
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_padded[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (MACRO)
          0: begin : gen_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable[r]),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : gen_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable[r]),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : gen_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable[r]),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : gen_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable[r]),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : gen_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable[r]),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : gen_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable[r]),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : gen_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable[r]),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : gen_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable[r]),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : gen_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable[r]),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

    // Read zero past the last row
    for (genvar r = ROWS; r < 2 ** ROW_WIDTH; r++) begin : gen_row_past_end
      assign row_rdata[r] = '0;
    end

    // Remember the row that was read
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        row_q <= row;
      end
    end

    // Select the row read last cycle
    assign rdata_o = row_rdata[row_q][WIDTH-1:0];

  end

  `AZ_ASSERT(address_in_range, clk_i, 1'b1, en_i |-> (32'(addr_i) < DEPTH))

endmodule
