// Two-stage pipelined NUM_SISO-port crossbar, each output picking one input.

module htd_xbar
  import htd_pkg::*;
#(
    parameter int unsigned WIDTH = EXT_ENTRY_WIDTH
) (
    input  logic                            clk,
    input  logic                            in_enable,
    input  logic                            mid_enable,
    input  logic  [NUM_SISO-1:0][WIDTH-1:0] in_data,
    input  lane_t [NUM_SISO-1:0]            in_select,
    output logic  [NUM_SISO-1:0][WIDTH-1:0] out_data
);

  localparam int unsigned GROUP_WIDTH = 2;  // 4:1 per stage
  localparam int unsigned GROUP_SIZE = 1 << GROUP_WIDTH;
  localparam int unsigned NUM_GROUPS = NUM_SISO / GROUP_SIZE;

  logic [NUM_SISO-1:0][NUM_GROUPS-1:0][WIDTH-1:0] group_pick_q;

  for (genvar port = 0; port < NUM_SISO; port++) begin : g_port
    logic [GROUP_WIDTH-1:0] member_select;

    assign member_select = in_select[port][GROUP_WIDTH-1:0];

    // FIRST STAGE, LOW SELECT BITS
    for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
      always_ff @(posedge clk) begin
        if (in_enable) begin
          group_pick_q[port][group] <= in_data[group*GROUP_SIZE+int'(member_select)];
        end
      end
    end

    // SECOND STAGE, HIGH SELECT BITS
    if (NUM_GROUPS > 1) begin : g_wide
      logic [LANE_WIDTH-GROUP_WIDTH-1:0] group_select_q;

      always_ff @(posedge clk) begin
        if (in_enable) begin
          group_select_q <= in_select[port][LANE_WIDTH-1:GROUP_WIDTH];
        end
      end

      always_ff @(posedge clk) begin
        if (mid_enable) begin
          out_data[port] <= group_pick_q[port][group_select_q];
        end
      end
    end else begin : g_narrow
      always_ff @(posedge clk) begin
        if (mid_enable) begin
          out_data[port] <= group_pick_q[port][0];
        end
      end
    end

  end

endmodule
