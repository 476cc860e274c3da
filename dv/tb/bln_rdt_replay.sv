`timescale 1ns / 1ps
`include "bln_defs.vh"
`include "bln_power_ports.svh"

module bln_rdt_replay;

  localparam MAX_CYCLES = 20000;
  localparam real HALF_PERIOD = 0.938;
  localparam real SETTLE = 0.1;

  `include "bln_rdt_signals.svh"

  `include "bln_rdt_instance.svh"

  localparam INPUT_W = $bits(`BLN_POWER_INPUTS);
  localparam OUTPUT_W = $bits(`BLN_POWER_OUTPUTS);

  reg     [ INPUT_W+1:0] stimulus           [0:MAX_CYCLES-1];
  reg     [OUTPUT_W-1:0] expected           [0:MAX_CYCLES-1];
  reg     [OUTPUT_W-1:0] actual;
  reg     [OUTPUT_W-1:0] known_after_reset;
  reg                    power_window;
  reg                    dumping;
  integer                cycle;
  integer                bit_index;
  integer                mismatches;
  integer                window_cycles;
  integer                first_window_cycle;
  integer                compared_bits;
  integer                bits_after_reset;
  integer                unknown_outputs;
  reg                    reset_seen;
  string                 trace_prefix;
  string                 vcd_file;

  // every bit that the behavioural run knows is compared, and a netlist x never passes
  task automatic compare_outputs;
    integer wrong;
    reg after_reset;
    begin
      actual = `BLN_POWER_OUTPUTS;
      wrong = 0;
      after_reset = reset_seen && rst === 1'b0;
      if (after_reset) bits_after_reset = bits_after_reset + OUTPUT_W;
      for (bit_index = 0; bit_index < OUTPUT_W; bit_index = bit_index + 1) begin
        if (expected[cycle][bit_index] === 1'b0 || expected[cycle][bit_index] === 1'b1) begin
          if (after_reset) begin
            compared_bits = compared_bits + 1;
            known_after_reset[bit_index] = 1'b1;
          end
          if (actual[bit_index] !== expected[cycle][bit_index]) wrong = wrong + 1;
        end
      end
      if (wrong != 0) begin
        mismatches = mismatches + 1;
        if (mismatches <= 10)
          $display(
              "replay: cycle %0d, %0d output bits differ from the behavioural run\n  netlist %b\n  expected %b",
              cycle,
              wrong,
              actual,
              expected[cycle]
          );
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("power_trace=%s", trace_prefix))
      $fatal(1, "replay: no +power_trace=PREFIX");
    if (!$value$plusargs("power_vcd=%s", vcd_file)) $fatal(1, "replay: no +power_vcd=FILE");
    $readmemb({trace_prefix, ".stimulus"}, stimulus);
    $readmemb({trace_prefix, ".expect"}, expected);
    if (stimulus[0][INPUT_W+1] !== 1'b1)
      $fatal(1, "replay: %s.stimulus is empty or unreadable", trace_prefix);

    mismatches = 0;
    window_cycles = 0;
    first_window_cycle = -1;
    compared_bits = 0;
    bits_after_reset = 0;
    known_after_reset = {OUTPUT_W{1'b0}};
    reset_seen = 1'b0;
    dumping = 0;
    clk = 1'b0;
    {power_window, `BLN_POWER_INPUTS} = stimulus[0][INPUT_W:0];
    #(HALF_PERIOD);

    // inputs change just after each rising edge and outputs are compared just before the falling one
    for (
        cycle = 0; cycle < MAX_CYCLES && stimulus[cycle][INPUT_W+1] === 1'b1; cycle = cycle + 1
    ) begin
      clk = 1'b1;
      #(SETTLE);
      {power_window, `BLN_POWER_INPUTS} = stimulus[cycle][INPUT_W:0];
      if (rst === 1'b1) reset_seen = 1'b1;
      if (power_window === 1'b1 && !dumping) begin
        dumping = 1;
        first_window_cycle = cycle;
        $dumpfile(vcd_file);
        $dumpvars(0, dut);
      end
      if (dumping) window_cycles = window_cycles + 1;
      #(HALF_PERIOD - 2 * SETTLE);
      compare_outputs();
      #(SETTLE);
      clk = 1'b0;
      #(HALF_PERIOD);
    end

    // one more rising edge closes the last window cycle in the dump
    clk = 1'b1;
    #(SETTLE);
    $display(
        "replay: %0d cycles, window of %0d cycles from cycle %0d, %0d cycles with outputs unlike the behavioural run",
        cycle, window_cycles, first_window_cycle, mismatches);
    unknown_outputs = 0;
    for (bit_index = 0; bit_index < OUTPUT_W; bit_index = bit_index + 1) begin
      if (!known_after_reset[bit_index]) unknown_outputs = unknown_outputs + 1;
    end
    $display(
        "replay: %0d of %0d output bit-cycles after reset compared (%0.1f%%), %0d output bits never known",
        compared_bits, bits_after_reset, 100.0 * compared_bits / (bits_after_reset + 1e-9),
        unknown_outputs);
    if (cycle == MAX_CYCLES) $fatal(1, "replay: the trace is longer than %0d cycles", MAX_CYCLES);
    if (first_window_cycle < 0) $fatal(1, "replay: the trace has no power window");
    if (!reset_seen) $fatal(1, "replay: the trace never asserts reset");
    // a bit that the behavioural run never knows after reset would go unchecked
    if (unknown_outputs != 0)
      $fatal(
          1,
          "replay: %0d output bits are never known after reset, mask %b",
          unknown_outputs,
          ~known_after_reset
      );
    if (mismatches != 0)
      $fatal(1, "replay: the netlist left the behavioural run in %0d cycles", mismatches);
    $dumpflush;
    $finish;
  end

endmodule
