// Single-port RAM built from ASAP7 fakeram7 macros.

module htd_ram_macro_1rw #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  req,
    input  logic                  write,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  // TILE CHOICE
  localparam int unsigned KIND = htd_ram_tile_pkg::best_kind(DEPTH, WIDTH, 1'b0);
  localparam int unsigned TILE_DEPTH = htd_ram_tile_pkg::SRAM_KIND[KIND].depth;
  localparam int unsigned TILE_WIDTH = htd_ram_tile_pkg::SRAM_KIND[KIND].width;
  localparam int unsigned TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_SEL_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_WIDTH = COLS * TILE_WIDTH;

  // ADDRESS SPLIT
  logic [TILE_ADDR_WIDTH-1:0] tile_addr;
  logic [  ROW_SEL_WIDTH-1:0] row_sel;
  logic [  ROW_SEL_WIDTH-1:0] read_row_q;

  if (ROWS > 1) begin : g_rows
    assign tile_addr = addr[TILE_ADDR_WIDTH-1:0];
    assign row_sel   = addr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];

    always_ff @(posedge clk) begin
      if (req && !write) begin
        read_row_q <= row_sel;
      end
    end
  end else begin : g_one_row
    assign tile_addr  = TILE_ADDR_WIDTH'(addr);
    assign row_sel    = '0;
    assign read_row_q = '0;
  end

  // TILES
  logic [PAD_WIDTH-1:0] wdata_padded;
  // verilator lint_off UNUSEDSIGNAL
  // Padding columns of the last tile are written with zeros and never read.
  logic [ROWS-1:0][PAD_WIDTH-1:0] tile_rdata;
  // verilator lint_on UNUSEDSIGNAL

  assign wdata_padded = PAD_WIDTH'(wdata);

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic ce;

    assign ce = req && (row_sel == ROW_SEL_WIDTH'(row));

    for (genvar col = 0; col < COLS; col++) begin : g_col
      logic [TILE_WIDTH-1:0] wd;
      logic [TILE_WIDTH-1:0] rd;

      assign wd = wdata_padded[col*TILE_WIDTH+:TILE_WIDTH];
      assign tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH] = rd;

      case (KIND)
        0: begin : g_64x21
          fakeram7_64x21 u_tile (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        1: begin : g_64x25
          fakeram7_64x25 u_tile (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        2: begin : g_64x28
          fakeram7_64x28 u_tile (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        3: begin : g_64x256
          fakeram7_64x256 u_tile (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        4: begin : g_128x64
          fakeram7_128x64 u_tile (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        5: begin : g_256x32
          fakeram7_256x32 u_tile (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        6: begin : g_256x34
          fakeram7_256x34 u_tile (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        7: begin : g_256x256
          fakeram7_256x256 u_tile (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        default:
        begin : g_2048x39
          fakeram7_2048x39 u_tile (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
      endcase
    end
  end

  // READ DATA
  // The macros hold rd_out while they are not read, so the selected row keeps the last read word.
  assign rdata = tile_rdata[read_row_q][WIDTH-1:0];

endmodule
