// the platform's flop, latch and clock gate models clock their data through
// the delayed signals of specify blocks, which Verilator ignores, so these
// stand in for them
`timescale 1ns/10ps
module DFFHQNx1_ASAP7_75t_R (output reg QN, input D, input CLK);
  always @(posedge CLK) QN <= ~D;
endmodule
module DFFLQNx1_ASAP7_75t_R (output reg QN, input D, input CLK);
  always @(negedge CLK) QN <= ~D;
endmodule
module DHLx1_ASAP7_75t_R (output reg Q, input D, input CLK);
  always @* if (CLK) Q = D;
endmodule
module DLLx1_ASAP7_75t_R (output reg Q, input D, input CLK);
  always @* if (!CLK) Q = D;
endmodule
module DFFHQNx2_ASAP7_75t_R (output reg QN, input D, input CLK);
  always @(posedge CLK) QN <= ~D;
endmodule
module DFFLQNx2_ASAP7_75t_R (output reg QN, input D, input CLK);
  always @(negedge CLK) QN <= ~D;
endmodule
module DHLx2_ASAP7_75t_R (output reg Q, input D, input CLK);
  always @* if (CLK) Q = D;
endmodule
module DLLx2_ASAP7_75t_R (output reg Q, input D, input CLK);
  always @* if (!CLK) Q = D;
endmodule
module DFFHQNx3_ASAP7_75t_R (output reg QN, input D, input CLK);
  always @(posedge CLK) QN <= ~D;
endmodule
module DFFLQNx3_ASAP7_75t_R (output reg QN, input D, input CLK);
  always @(negedge CLK) QN <= ~D;
endmodule
module DHLx3_ASAP7_75t_R (output reg Q, input D, input CLK);
  always @* if (CLK) Q = D;
endmodule
module DLLx3_ASAP7_75t_R (output reg Q, input D, input CLK);
  always @* if (!CLK) Q = D;
endmodule
module DFFHQx4_ASAP7_75t_R (output reg Q, input D, input CLK);
  always @(posedge CLK) Q <= D;
endmodule
module DFFLQx4_ASAP7_75t_R (output reg Q, input D, input CLK);
  always @(negedge CLK) Q <= D;
endmodule
module ICGx1_ASAP7_75t_R (output GCLK, input ENA, input SE, input CLK);
  reg enable;
  always @* if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule
