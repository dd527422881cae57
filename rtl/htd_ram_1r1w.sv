// One-read one-write RAM wrapper with bit write mask and registered read data.

module htd_ram_1r1w #(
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

endmodule
