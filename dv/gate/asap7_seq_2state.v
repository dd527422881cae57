// Two-state models of the ASAP7 registers for Verilator, which cannot read the library's tables.

module DFFASRHQNx1_ASAP7_75t_R (
    output QN,
    input  D,
    input  RESETN,
    input  SETN,
    input  CLK
);
  reg state_qn;

  // The clears act on their level, as in the library model, because a clear that is already low
  // at time zero gives no edge. SETN wins when both are low.
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) state_qn <= 1'b0;
    else if (!RESETN) state_qn <= 1'b1;
    else state_qn <= ~D;
  end

  assign QN = !SETN ? 1'b0 : !RESETN ? 1'b1 : state_qn;
endmodule

module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(posedge CLK) Q <= D;
endmodule
