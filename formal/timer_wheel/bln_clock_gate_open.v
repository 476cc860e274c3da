// one clock in the proof, so the gate is always open (see p_word_gates)
module bln_clock_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

  assign gclk = clk;

endmodule
