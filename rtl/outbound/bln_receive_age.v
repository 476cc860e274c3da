`include "bln_defs.vh"

module bln_receive_age #(
    parameter CLASSIFY_DEPTH = 8,
    parameter CONTROL_DEPTH  = 18
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [`BLN_TIME_W-1:0] now,
    input  wire                   rx_taken,
    input  wire                   rx_exit,
    input  wire                   rx_exit_control,
    input  wire                   lane_take,
    output wire [`BLN_TIME_W-1:0] oldest,
    output wire [`BLN_TIME_W-1:0] lane_tick
);

  localparam TIME_W = `BLN_TIME_W;
  localparam CLASSIFY_PTR_W = $clog2(CLASSIFY_DEPTH);
  localparam CONTROL_PTR_W = $clog2(CONTROL_DEPTH);
  localparam CLASSIFY_COUNT_W = $clog2(CLASSIFY_DEPTH + 1);
  localparam CONTROL_COUNT_W = $clog2(CONTROL_DEPTH + 1);
  localparam integer CLASSIFY_LAST_INDEX = CLASSIFY_DEPTH - 1;
  localparam integer CONTROL_LAST_INDEX = CONTROL_DEPTH - 1;
  localparam [CLASSIFY_PTR_W-1:0] CLASSIFY_LAST = CLASSIFY_LAST_INDEX[CLASSIFY_PTR_W-1:0];
  localparam [CONTROL_PTR_W-1:0] CONTROL_LAST = CONTROL_LAST_INDEX[CONTROL_PTR_W-1:0];
  localparam CONTROL_PLACES = 1 << CONTROL_PTR_W;

  // headers in the classifier, from the take to the last stage
  reg [CLASSIFY_PTR_W-1:0] classify_write_reg;
  reg [CLASSIFY_PTR_W-1:0] classify_read_reg;
  reg [CLASSIFY_COUNT_W-1:0] classify_count_reg;
  reg [TIME_W-1:0] classify_tick_reg[0:CLASSIFY_DEPTH-1];

  // Control words on their way to the outbound live lane. The ring wraps at CONTROL_DEPTH, and
  // the places above it are never written.
  reg [CONTROL_PTR_W-1:0] control_write_reg;
  reg [CONTROL_PTR_W-1:0] control_read_reg;
  reg [CONTROL_COUNT_W-1:0] control_count_reg;
  reg [TIME_W-1:0] control_tick_reg[0:CONTROL_PLACES-1];

  wire classify_empty = (classify_count_reg == {CLASSIFY_COUNT_W{1'b0}});
  wire control_empty = (control_count_reg == {CONTROL_COUNT_W{1'b0}});
  wire [TIME_W-1:0] exit_tick = classify_tick_reg[classify_read_reg];
  wire control_push = rx_exit && rx_exit_control;

  always @(posedge clk) begin
    if (rst) begin
      classify_write_reg <= {CLASSIFY_PTR_W{1'b0}};
      classify_read_reg  <= {CLASSIFY_PTR_W{1'b0}};
      classify_count_reg <= {CLASSIFY_COUNT_W{1'b0}};
      control_write_reg  <= {CONTROL_PTR_W{1'b0}};
      control_read_reg   <= {CONTROL_PTR_W{1'b0}};
      control_count_reg  <= {CONTROL_COUNT_W{1'b0}};
    end else begin
      if (rx_taken) begin
        classify_write_reg <= (classify_write_reg == CLASSIFY_LAST) ? {CLASSIFY_PTR_W{1'b0}} :
            classify_write_reg + 1'b1;
      end
      if (rx_exit) begin
        classify_read_reg <= (classify_read_reg == CLASSIFY_LAST) ? {CLASSIFY_PTR_W{1'b0}} :
            classify_read_reg + 1'b1;
      end
      if (rx_taken != rx_exit) begin
        classify_count_reg <= rx_taken ? classify_count_reg + 1'b1 : classify_count_reg - 1'b1;
      end

      if (control_push) begin
        control_write_reg <= (control_write_reg == CONTROL_LAST) ? {CONTROL_PTR_W{1'b0}} :
            control_write_reg + 1'b1;
      end
      if (lane_take) begin
        control_read_reg <= (control_read_reg == CONTROL_LAST) ? {CONTROL_PTR_W{1'b0}} :
            control_read_reg + 1'b1;
      end
      if (control_push != lane_take) begin
        control_count_reg <= control_push ? control_count_reg + 1'b1 : control_count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rx_taken) classify_tick_reg[classify_write_reg] <= now;
    if (control_push) control_tick_reg[control_write_reg] <= exit_tick;
  end

  // Ticks in the control list are older than those still in the classifier. The result is not
  // kept in a flop, so that nothing follows the timebase while the block is idle.
  // the take tick of the control word the lane can admit next
  assign lane_tick = control_empty ? exit_tick : control_tick_reg[control_read_reg];

  assign oldest = !control_empty ? control_tick_reg[control_read_reg] :
      !classify_empty ? classify_tick_reg[classify_read_reg] : now;

endmodule
