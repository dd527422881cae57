// Two-state models of the ASAP7 registers for Verilator, which cannot read the library's tables.

module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input RESETN,
    input SETN,
    input CLK
);
  // SETN wins when both clears are low, as in the library model
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end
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
