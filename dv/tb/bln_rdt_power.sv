`include "bln_defs.vh"
`include "bln_power_ports.svh"

module bln_rdt_power (
    input wire power_window,
    `include "bln_rdt_ports.svh"
);

  `include "bln_rdt_instance.svh"

  // stimulus trace for the netlist replay, sampled mid-cycle
  integer stimulus_file;
  integer expect_file;
  string  trace_prefix;

  initial begin
    stimulus_file = 0;
    expect_file   = 0;
    if ($value$plusargs("power_trace=%s", trace_prefix)) begin
      stimulus_file = $fopen({trace_prefix, ".stimulus"}, "w");
      expect_file   = $fopen({trace_prefix, ".expect"}, "w");
    end
  end

  always @(negedge clk) begin
    if (stimulus_file != 0) begin
      $fdisplay(stimulus_file, "%b", {1'b1, power_window, `BLN_POWER_INPUTS});
      $fdisplay(expect_file, "%b", `BLN_POWER_OUTPUTS);
    end
  end

endmodule
