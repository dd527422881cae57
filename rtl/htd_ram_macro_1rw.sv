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

  // MACRO TABLE
  localparam int unsigned NUM_KINDS = 9;
  localparam int unsigned KIND_DEPTH[NUM_KINDS] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int unsigned KIND_WIDTH[NUM_KINDS] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam longint unsigned KIND_SIZE_X[NUM_KINDS] = '{
      551,
      1311,
      1463,
      3325,
      1672,
      836,
      893,
      3325,
      2033
  };  // 10 nm
  localparam longint unsigned KIND_SIZE_Y[NUM_KINDS] = '{
      1120,
      600,
      600,
      4680,
      2160,
      4200,
      4200,
      8400,
      16660
  };

  // Every tile is costed with a 4 um margin on each side, the 2 um placement halo plus room for
  // pin access and power straps, so that a few large macros win over many small ones of similar area.
  localparam longint unsigned MARGIN = 400;

  function automatic int unsigned tile_count(int unsigned tile_depth, int unsigned tile_width);
    return ((DEPTH + tile_depth - 1) / tile_depth) * ((WIDTH + tile_width - 1) / tile_width);
  endfunction

  function automatic int unsigned best_kind();
    longint unsigned cost;
    longint unsigned best_cost;
    int unsigned best;
    best = 0;
    best_cost = '1;
    for (int unsigned kind = 0; kind < NUM_KINDS; kind++) begin
      cost = longint'(tile_count(KIND_DEPTH[kind], KIND_WIDTH[kind])) *
          (KIND_SIZE_X[kind] + 2 * MARGIN) * (KIND_SIZE_Y[kind] + 2 * MARGIN);
      if (cost < best_cost) begin
        best = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = best_kind();
  localparam int unsigned TILE_DEPTH = KIND_DEPTH[KIND];
  localparam int unsigned TILE_WIDTH = KIND_WIDTH[KIND];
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
