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

endmodule
