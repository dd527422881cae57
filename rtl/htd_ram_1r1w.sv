// One-read one-write RAM wrapper with bit write mask and registered read data.

module htd_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    // verilator lint_off UNUSEDPARAM
    // Only the macro build reads PREFER_MACRO.
    parameter bit PREFER_MACRO = 1'b0,  // macro build: a register file from 32 rows up
    // verilator lint_on UNUSEDPARAM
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

  // Arrays above the flow's flop limit go to ASAP7 macros in the macro build, and so do smaller
  // ones that ask for it and fill at least the 32 rows of the smallest register file.
`ifdef HTD_ASAP7_MACROS
  localparam bit USE_MACRO = ((DEPTH * WIDTH) > 4096) || (PREFER_MACRO && (DEPTH >= 32));
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef HTD_ASAP7_MACROS
    htd_ram_macro_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .clk       (clk),
        .write_en  (write_en),
        .write_addr(write_addr),
        .write_data(write_data),
        .write_mask(write_mask),
        .read_en   (read_en),
        .read_addr (read_addr),
        .read_data (read_data)
    );
`endif
  end else begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];

    // Contents are not reset; every location is written in a job before it is read.
    always_ff @(posedge clk) begin
      if (write_en) begin
        mem[write_addr] <= (mem[write_addr] & ~write_mask) | (write_data & write_mask);
      end
    end

    // A read of the address written in the same cycle returns the old contents.
    always_ff @(posedge clk) begin
      if (read_en) begin
        read_data <= mem[read_addr];
      end
    end
  end

endmodule
