// Synchronous FIFO with flop storage and registered state.

module htd_fifo #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned PTR_WIDTH = $clog2(DEPTH),
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   push_valid,
    output logic                   push_ready,
    input  logic [      WIDTH-1:0] push_data,
    output logic                   pop_valid,
    input  logic                   pop_ready,
    output logic [      WIDTH-1:0] pop_data,
    output logic [COUNT_WIDTH-1:0] count
);

  logic [WIDTH-1:0] entry_q[DEPTH];
  logic [PTR_WIDTH-1:0] write_ptr_q;
  logic [PTR_WIDTH-1:0] read_ptr_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic push_fire;
  logic pop_fire;

  assign push_ready = (count_q != COUNT_WIDTH'(DEPTH));
  assign pop_valid = (count_q != '0);
  assign push_fire = push_valid && push_ready;
  assign pop_fire = pop_valid && pop_ready;
  assign pop_data = entry_q[read_ptr_q];
  assign count = count_q;

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_fire) begin
        write_ptr_q <= (write_ptr_q == PTR_WIDTH'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_fire) begin
        read_ptr_q <= (read_ptr_q == PTR_WIDTH'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      if (push_fire != pop_fire) begin
        count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push_fire) begin
      entry_q[write_ptr_q] <= push_data;
    end
  end

endmodule
