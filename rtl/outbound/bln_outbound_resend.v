`include "bln_defs.vh"

module bln_outbound_resend #(
    parameter DEPTH = 16
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      push,
    input  wire [   `BLN_SLOT_W-1:0] push_slot,
    input  wire [    `BLN_GEN_W-1:0] push_gen,
    input  wire [               7:0] push_msn_low,
    input  wire [`BLN_MSG_LEN_W-1:0] push_offset,
    input  wire [`BLN_MSG_LEN_W-1:0] push_end,
    input  wire                      push_urgent,
    output wire                      head_valid,
    output wire [   `BLN_SLOT_W-1:0] head_slot,
    output wire [    `BLN_GEN_W-1:0] head_gen,
    output wire [               7:0] head_msn_low,
    output wire [`BLN_MSG_LEN_W-1:0] head_offset,
    output wire                      head_urgent,
    input  wire                      take,
    output wire [               5:0] count,
    output wire                      busy
);

  localparam SLOT_W = `BLN_SLOT_W;
  localparam GEN_W = `BLN_GEN_W;
  localparam LEN_W = `BLN_MSG_LEN_W;
  localparam ENTRY_W = SLOT_W + GEN_W + 8 + 2 * LEN_W + 1;
  localparam [LEN_W-1:0] MTU = `BLN_MTU;

  reg                range_valid_reg;
  reg  [ SLOT_W-1:0] range_slot_reg;
  reg  [  GEN_W-1:0] range_gen_reg;
  reg  [        7:0] range_msn_low_reg;
  reg  [  LEN_W-1:0] range_offset_reg;
  reg  [  LEN_W-1:0] range_end_reg;
  reg  [  LEN_W-1:0] range_next_reg;
  reg                range_urgent_reg;

  wire               queue_valid;
  wire [ENTRY_W-1:0] queue_data;
  wire [        4:0] queue_count;

  // the range at the head is served one packet per take, and the offset after it is kept ready
  wire [  LEN_W-1:0] queue_offset = queue_data[SLOT_W+GEN_W+8+:LEN_W];
  wire               range_last = (range_next_reg >= range_end_reg);
  wire               range_free = !range_valid_reg || (take && range_last);
  wire               load = queue_valid && range_free;

  always @(posedge clk) begin
    if (rst) range_valid_reg <= 1'b0;
    else if (range_free) range_valid_reg <= queue_valid;
  end

  always @(posedge clk) begin
    if (load) begin
      {range_urgent_reg, range_end_reg, range_offset_reg, range_msn_low_reg, range_gen_reg,
       range_slot_reg} <= queue_data;
      range_next_reg <= queue_offset + MTU;
    end else if (take) begin
      range_offset_reg <= range_next_reg;
      range_next_reg   <= range_next_reg + MTU;
    end
  end

  // room is checked before the live lane admits a RESEND, so the ready is left open
  /* verilator lint_off PINCONNECTEMPTY */
  bln_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push),
      .s_ready(),
      .s_data ({push_urgent, push_end, push_offset, push_msn_low, push_gen, push_slot}),
      .m_valid(queue_valid),
      .m_ready(range_free),
      .m_data (queue_data),
      .count  (queue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign head_valid   = range_valid_reg;
  assign head_slot    = range_slot_reg;
  assign head_gen     = range_gen_reg;
  assign head_msn_low = range_msn_low_reg;
  assign head_offset  = range_offset_reg;
  assign head_urgent  = range_urgent_reg;
  assign count        = {1'b0, queue_count} + {5'd0, range_valid_reg};
  assign busy         = range_valid_reg || queue_valid;

endmodule
