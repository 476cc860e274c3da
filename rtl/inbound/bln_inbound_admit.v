`include "bln_defs.vh"

module bln_inbound_admit #(
    parameter GOP_W  = 68,
    parameter SCAN_W = 27
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   iop_free,
    input  wire                   gop_free,
    input  wire                   timer_free,
    input  wire                   room,
    input  wire                   room_grant,
    input  wire                   room_promote,
    input  wire                   room_expiry,
    input  wire                   s_iop_valid,
    output wire                   s_iop_ready,
    input  wire [ `BLN_IOP_W-1:0] s_iop_data,
    input  wire                   s_gop_valid,
    output wire                   s_gop_ready,
    // only kind and slot are read here, the rest goes to the pipeline directly
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      GOP_W-1:0] s_gop_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   s_texp_valid,
    output wire                   s_texp_ready,
    input  wire [`BLN_SLOT_W-1:0] s_texp_slot,
    input  wire                   s_scan_valid,
    output wire                   s_scan_ready,
    input  wire [     SCAN_W-1:0] s_scan_data,
    output wire                   admit,
    output wire [ `BLN_IOP_W-1:0] admit_op
);

  localparam SLOT_W = `BLN_SLOT_W;
  localparam CURSOR_W = `BLN_PKT_IDX_W + 1;
  localparam SCAN_ID_W = SCAN_W - SLOT_W - CURSOR_W;
  localparam SHARE_W = 2;
  localparam [SHARE_W-1:0] SHARE_DUE = 2'd3;

  localparam [3:0] KIND_GRANT = 4'd7;
  localparam [3:0] KIND_PROMOTE = 4'd8;
  localparam [3:0] KIND_TIMER = 4'd9;
  localparam [3:0] KIND_SCAN = 4'd10;

  reg [SHARE_W-1:0] share_reg;
  reg [SHARE_W-1:0] timer_share_reg;

  wire gop_is_grant = (s_gop_data[`BLN_GOP_KIND] == `BLN_GOP_GRANT_OP);
  wire iop_wants = s_iop_valid && room && iop_free;
  wire gop_room = gop_is_grant ? room_grant : room_promote;
  wire gop_wants = s_gop_valid && gop_room && gop_free;
  wire share_due = (share_reg == SHARE_DUE);

  // a cursor record goes ahead of the wheel's expiries, and it writes the row and nothing else
  wire timer_valid = s_scan_valid || s_texp_valid;
  wire timer_room = s_scan_valid || room_expiry;
  wire timer_wants = timer_valid && timer_room && timer_free;
  wire timer_due = (timer_share_reg == SHARE_DUE);

  wire gop_first = gop_wants && share_due;
  wire timer_first = timer_wants && timer_due && !gop_first;

  assign s_iop_ready = iop_wants && !gop_first && !timer_first;
  assign s_gop_ready = gop_wants && !timer_first && (gop_first || !iop_wants);
  wire timer_take = timer_wants && (timer_first || (!gop_first && !iop_wants && !gop_wants));
  assign s_texp_ready = timer_take && !s_scan_valid;
  assign s_scan_ready = timer_take && s_scan_valid;

  wire admit_iop = s_iop_valid && s_iop_ready;
  wire admit_gop = s_gop_valid && s_gop_ready;
  wire admit_timer = timer_take;
  assign admit = admit_iop || admit_gop || admit_timer;

  // shares count the places others took while a source waited
  always @(posedge clk) begin
    if (rst) begin
      share_reg       <= {SHARE_W{1'b0}};
      timer_share_reg <= {SHARE_W{1'b0}};
    end else begin
      if (admit_gop) share_reg <= {SHARE_W{1'b0}};
      else if (admit && gop_wants && !share_due) share_reg <= share_reg + 1'b1;
      if (admit_timer) timer_share_reg <= {SHARE_W{1'b0}};
      else if (admit && timer_wants && !timer_due) timer_share_reg <= timer_share_reg + 1'b1;
    end
  end

  // every source as a pipeline op
  reg [`BLN_IOP_W-1:0] gop_as_iop;
  reg [`BLN_IOP_W-1:0] timer_as_iop;

  always @(*) begin
    gop_as_iop = {`BLN_IOP_W{1'b0}};
    gop_as_iop[`BLN_IOP_KIND] = gop_is_grant ? KIND_GRANT : KIND_PROMOTE;
    gop_as_iop[`BLN_IOP_SLOT] = s_gop_data[`BLN_GOP_SLOT];

    // a cursor record carries the end of the range as an offset and its pass number in the payload field
    timer_as_iop = {`BLN_IOP_W{1'b0}};
    if (s_scan_valid) begin
      timer_as_iop[`BLN_IOP_KIND] = KIND_SCAN;
      timer_as_iop[`BLN_IOP_SLOT] = s_scan_data[0+:SLOT_W];
      timer_as_iop[`BLN_IOP_OFFSET] = {s_scan_data[SLOT_W+:CURSOR_W], {`BLN_MTU_LOG2{1'b0}}};
      timer_as_iop[`BLN_IOP_PAYLOAD] = {
        {(`BLN_PAYLOAD_LEN_W - SCAN_ID_W) {1'b0}}, s_scan_data[SLOT_W+CURSOR_W+:SCAN_ID_W]
      };
    end else begin
      timer_as_iop[`BLN_IOP_KIND] = KIND_TIMER;
      timer_as_iop[`BLN_IOP_SLOT] = s_texp_slot;
    end
  end

  assign admit_op = admit_gop ? gop_as_iop : admit_timer ? timer_as_iop : s_iop_data;

endmodule
