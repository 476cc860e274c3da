`include "bln_defs.vh"

module bln_unscheduled_prio (
    input  wire [6:0] above,
    input  wire [2:0] cfg_prio_split,
    output reg  [2:0] prio
);

  // 7 less the cutoffs passed among the first 7 - split, never below split
  wire [3:0] counted = 4'd7 - {1'b0, cfg_prio_split};
  reg [2:0] passed;
  integer index;

  always @(*) begin
    passed = 3'd0;
    for (index = 0; index < 7; index = index + 1) begin
      if (above[index] && (index[3:0] < counted)) passed = passed + 1'b1;
    end
    prio = 3'd7 - passed;
    if (prio < cfg_prio_split) prio = cfg_prio_split;
  end

endmodule
