// Clocked models of the ASAP7 flops that the platform's Verilator models leave out.

/* verilator lint_off DECLFILENAME */

// The library model is built on a UDP table, which Verilator does not read.
module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always @(posedge CLK) Q <= D;
endmodule

/* verilator lint_on DECLFILENAME */
