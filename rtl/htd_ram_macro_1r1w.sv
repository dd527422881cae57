// One-read one-write RAM built from ASAP7 fakeregfile macros.

module htd_ram_macro_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  write_en,
    input  logic [ADDR_WIDTH-1:0] write_addr,
    input  logic [     WIDTH-1:0] write_data,
    input  logic [     WIDTH-1:0] write_mask,
    input  logic                  read_en,
    input  logic [ADDR_WIDTH-1:0] read_addr,
    output logic [     WIDTH-1:0] read_data
);

  // TILE CHOICE
  localparam int unsigned KIND = htd_ram_tile_pkg::best_kind(DEPTH, WIDTH, 1'b1);
  localparam int unsigned TILE_DEPTH = htd_ram_tile_pkg::REGFILE_KIND[KIND].depth;
  localparam int unsigned TILE_WIDTH = htd_ram_tile_pkg::REGFILE_KIND[KIND].width;
  localparam int unsigned TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_SEL_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_WIDTH = COLS * TILE_WIDTH;

  // ADDRESS SPLIT
  logic [TILE_ADDR_WIDTH-1:0] tile_write_addr;
  logic [TILE_ADDR_WIDTH-1:0] tile_read_addr;
  logic [  ROW_SEL_WIDTH-1:0] write_row_sel;
  logic [  ROW_SEL_WIDTH-1:0] read_row_sel;
  logic [  ROW_SEL_WIDTH-1:0] read_row_q;

  if (ROWS > 1) begin : g_rows
    assign tile_write_addr = write_addr[TILE_ADDR_WIDTH-1:0];
    assign tile_read_addr  = read_addr[TILE_ADDR_WIDTH-1:0];
    assign write_row_sel   = write_addr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
    assign read_row_sel    = read_addr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];

    always_ff @(posedge clk) begin
      if (read_en) begin
        read_row_q <= read_row_sel;
      end
    end
  end else begin : g_one_row
    assign tile_write_addr = TILE_ADDR_WIDTH'(write_addr);
    assign tile_read_addr  = TILE_ADDR_WIDTH'(read_addr);
    assign write_row_sel   = '0;
    assign read_row_sel    = '0;
    assign read_row_q      = '0;
  end

  // TILES
  logic [PAD_WIDTH-1:0] write_data_padded;
  logic [PAD_WIDTH-1:0] write_mask_padded;
  // verilator lint_off UNUSEDSIGNAL
  // Padding columns of the last tile are masked off on writes and never read.
  logic [ROWS-1:0][PAD_WIDTH-1:0] tile_rdata;
  // verilator lint_on UNUSEDSIGNAL

  assign write_data_padded = PAD_WIDTH'(write_data);
  assign write_mask_padded = PAD_WIDTH'(write_mask);

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic wen;
    logic ren;

    assign wen = write_en && (write_row_sel == ROW_SEL_WIDTH'(row));
    assign ren = read_en && (read_row_sel == ROW_SEL_WIDTH'(row));

    for (genvar col = 0; col < COLS; col++) begin : g_col
      logic [TILE_WIDTH-1:0] wdata;
      logic [TILE_WIDTH-1:0] wmask;
      logic [TILE_WIDTH-1:0] rdata;

      assign wdata = write_data_padded[col*TILE_WIDTH+:TILE_WIDTH];
      assign wmask = write_mask_padded[col*TILE_WIDTH+:TILE_WIDTH];
      assign tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH] = rdata;

      case (KIND)
        0: begin : g_32x46
          fakeregfile_32x46 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (ren),
              .wen_in   (wen),
              .raddr_in (tile_read_addr),
              .waddr_in (tile_write_addr),
              .wdata_in (wdata),
              .wmask_in (wmask),
              .rdata_out(rdata)
          );
        end
        1: begin : g_64x64
          fakeregfile_64x64 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (ren),
              .wen_in   (wen),
              .raddr_in (tile_read_addr),
              .waddr_in (tile_write_addr),
              .wdata_in (wdata),
              .wmask_in (wmask),
              .rdata_out(rdata)
          );
        end
        default:
        begin : g_128x64
          fakeregfile_128x64 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (ren),
              .wen_in   (wen),
              .raddr_in (tile_read_addr),
              .waddr_in (tile_write_addr),
              .wdata_in (wdata),
              .wmask_in (wmask),
              .rdata_out(rdata)
          );
        end
      endcase
    end
  end

  // READ DATA
  // The macros hold rdata_out while they are not read, so the selected row keeps the last read word.
  assign read_data = tile_rdata[read_row_q][WIDTH-1:0];

endmodule
