// Register file wrapper with one read and one write port

`include "az_assert.svh"

module az_ram_1r1w
  import az_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 32,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk_i,
    input  logic                  we_i,
    input  logic [ADDR_WIDTH-1:0] waddr_i,
    input  logic [     WIDTH-1:0] wdata_i,
    input  logic                  re_i,
    input  logic [ADDR_WIDTH-1:0] raddr_i,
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

    // Write the addressed word
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        memory_q[waddr_i] <= wdata_i;
      end
    end

    // Read old data
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= read_words[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros

    localparam int unsigned MACRO = best_macro(RAM_KIND_1R1W, WIDTH, DEPTH);
    localparam int unsigned TILE_DEPTH = macro_depth(RAM_KIND_1R1W, MACRO);
    localparam int unsigned TILE_WIDTH = macro_width(RAM_KIND_1R1W, MACRO);
    localparam int TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_WIDTH = COLUMNS * TILE_WIDTH;

    logic [TILE_ADDR_WIDTH-1:0] tile_waddr;
    logic [TILE_ADDR_WIDTH-1:0] tile_raddr;
    logic [ROW_WIDTH-1:0] write_row;
    logic [ROW_WIDTH-1:0] read_row;
    logic [ROW_WIDTH-1:0] read_row_q;
    logic [PADDED_WIDTH-1:0] wdata_padded;
    logic [ROWS-1:0] row_write_enable;
    logic [ROWS-1:0] row_read_enable;
    // The padding bits of the last column are read back but not used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PADDED_WIDTH-1:0] row_rdata[2**ROW_WIDTH];
    /* verilator lint_on UNUSEDSIGNAL */

    // Split the addresses into row and word
    if (ADDR_WIDTH >= TILE_ADDR_WIDTH) begin : gen_addr_split
      assign tile_waddr = waddr_i[TILE_ADDR_WIDTH-1:0];
      assign tile_raddr = raddr_i[TILE_ADDR_WIDTH-1:0];
    end else begin : gen_addr_extend
      assign tile_waddr = {{(TILE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, waddr_i};
      assign tile_raddr = {{(TILE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, raddr_i};
    end

    if (ROWS > 1) begin : gen_rows
      assign write_row = waddr_i[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
      assign read_row  = raddr_i[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
    end else begin : gen_single_row
      assign write_row = 1'b0;
      assign read_row  = 1'b0;
    end

    // Pad the write data to whole columns
    if (PADDED_WIDTH > WIDTH) begin : gen_wdata_pad
      assign wdata_padded = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wdata_i};
    end else begin : gen_wdata_exact
      assign wdata_padded = wdata_i;
    end

    // Enable only the addressed rows
    assign row_write_enable = we_i ? ROWS'(1) << write_row : '0;
    assign row_read_enable  = re_i ? ROWS'(1) << read_row : '0;

    // Place the tiles
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLUMNS; c++) begin : gen_column
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_padded[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (MACRO)
          0: begin : gen_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (row_write_enable[r]),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (row_read_enable[r]),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata)
            );
          end
          1: begin : gen_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (row_write_enable[r]),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (row_read_enable[r]),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata)
            );
          end
          default:
          begin : gen_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .wen_in   (row_write_enable[r]),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (row_read_enable[r]),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata)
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
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    // Select the row read last cycle
    assign rdata_o = row_rdata[read_row_q][WIDTH-1:0];

  end

  `AZ_ASSERT(write_address_in_range, clk_i, 1'b1, we_i |-> (32'(waddr_i) < DEPTH))

  `AZ_ASSERT(read_address_in_range, clk_i, 1'b1, re_i |-> (32'(raddr_i) < DEPTH))

endmodule
