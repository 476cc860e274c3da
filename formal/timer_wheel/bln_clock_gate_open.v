// The proof has one clock, so the gate is taken as always open here. That stands for the real gate
// only while no word behind it changes in a cycle where it is shut, which p_word_gates checks.
module bln_clock_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

  assign gclk = clk;

endmodule
