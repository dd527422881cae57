// Single-port RAM wrapper with registered read data.

module htd_ram_1rw #(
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

  // Arrays above the flow's flop limit go to ASAP7 macros in the macro build.
`ifdef HTD_ASAP7_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef HTD_ASAP7_MACROS
    htd_ram_macro_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .clk  (clk),
        .req  (req),
        .write(write),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
`endif
  end else begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];

    // Contents are not reset; every location is written in a job before it is read.
    always_ff @(posedge clk) begin
      if (req && write) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (req && !write) begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
