`include "bln_defs.vh"

module bln_inbound_output #(
    parameter RXD_DEPTH  = 16,
    parameter CREQ_DEPTH = 8,
    parameter CPL_DEPTH  = 8,
    parameter REL_DEPTH  = 8,
    parameter GEV_DEPTH  = 8,
    parameter PROM_DEPTH = 2,
    parameter TARM_DEPTH = 8,
    parameter SCAN_DEPTH = 4,
    parameter GEV_W      = 108,
    parameter SCAN_W     = 27
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   admit,
    input  wire [            3:0] admit_kind,
    output wire                   room,
    output wire                   room_grant,
    output wire                   room_promote,
    output wire                   room_expiry,
    output wire                   room_rxd,
    output wire                   room_creq,
    output wire                   room_event,
    output wire                   room_completion,
    input  wire                   s_event_stage,
    input  wire [            3:0] s_event_kind,
    input  wire                   s_event_held,
    input  wire                   s_event_valid,
    input  wire                   s_promote_valid,
    input  wire [      GEV_W-1:0] s_event_data,
    input  wire                   s_arm_valid,
    input  wire [`BLN_SLOT_W-1:0] s_arm_slot,
    input  wire [`BLN_TIME_W-1:0] s_arm_deadline,
    input  wire                   s_valid,
    input  wire [            3:0] s_kind,
    input  wire                   s_held_rxd,
    input  wire                   s_held_creq,
    input  wire                   s_held_cpl,
    input  wire                   s_verdict_valid,
    input  wire [ `BLN_RXD_W-1:0] s_verdict_data,
    input  wire                   s_end_valid,
    input  wire [ `BLN_RXD_W-1:0] s_end_data,
    input  wire                   s_creq_valid,
    input  wire [`BLN_CREQ_W-1:0] s_creq_data,
    input  wire                   s_cpl_valid,
    input  wire [ `BLN_CPL_W-1:0] s_cpl_data,
    input  wire                   s_rel_valid,
    input  wire [ `BLN_REL_W-1:0] s_rel_data,
    input  wire                   s_scan_valid,
    input  wire [     SCAN_W-1:0] s_scan_data,
    output wire                   m_rxd_valid,
    input  wire                   m_rxd_ready,
    output wire [ `BLN_RXD_W-1:0] m_rxd_data,
    output wire                   m_creq_valid,
    input  wire                   m_creq_ready,
    output wire [`BLN_CREQ_W-1:0] m_creq_data,
    output wire                   m_cpl_valid,
    input  wire                   m_cpl_ready,
    output wire [ `BLN_CPL_W-1:0] m_cpl_data,
    output wire                   m_rel_valid,
    input  wire                   m_rel_ready,
    output wire [ `BLN_REL_W-1:0] m_rel_data,
    output wire                   m_gev_valid,
    input  wire                   m_gev_ready,
    output wire [      GEV_W-1:0] m_gev_data,
    output wire                   m_prom_valid,
    input  wire                   m_prom_ready,
    output wire [      GEV_W-1:0] m_prom_data,
    output wire                   m_tarm_valid,
    input  wire                   m_tarm_ready,
    output wire [`BLN_SLOT_W-1:0] m_tarm_slot,
    output wire [`BLN_TIME_W-1:0] m_tarm_deadline,
    output wire                   m_scan_valid,
    input  wire                   m_scan_ready,
    output wire [     SCAN_W-1:0] m_scan_data,
    output wire                   busy
);

  localparam RXD_COUNT_W = $clog2(RXD_DEPTH + 1);
  localparam CREQ_COUNT_W = $clog2(CREQ_DEPTH + 1);
  localparam CPL_COUNT_W = $clog2(CPL_DEPTH + 1);
  localparam REL_COUNT_W = $clog2(REL_DEPTH + 1);
  localparam GEV_COUNT_W = $clog2(GEV_DEPTH + 1);
  localparam PROM_COUNT_W = $clog2(PROM_DEPTH + 1);
  localparam TARM_COUNT_W = $clog2(TARM_DEPTH + 1);
  localparam SCAN_COUNT_W = $clog2(SCAN_DEPTH + 1);
  localparam TARM_W = `BLN_SLOT_W + `BLN_TIME_W;

  localparam [3:0] KIND_GRANT = 4'd7;
  localparam [3:0] KIND_PROMOTE = 4'd8;
  localparam [3:0] KIND_TIMER = 4'd9;

  // records an op may write
  function may_close;
    input [3:0] kind;
    may_close = (kind == `BLN_IOP_NEW) || (kind == `BLN_IOP_DATA) ||
        (kind == `BLN_IOP_PEER_ABORT) || (kind == `BLN_IOP_PEER_UNKNOWN) || (kind == KIND_TIMER);
  endfunction

  function may_answer;
    input [3:0] kind;
    may_answer = (kind == `BLN_IOP_NEW) || (kind == `BLN_IOP_DATA) || (kind == `BLN_IOP_PROBE) ||
        (kind == `BLN_IOP_NOT_SENT) || (kind == KIND_GRANT) || (kind == KIND_TIMER);
  endfunction

  // ops that may tell the grant scheduler something
  function may_event;
    input [3:0] kind;
    may_event = (kind == `BLN_IOP_NEW) || (kind == `BLN_IOP_DATA) ||
        (kind == `BLN_IOP_PEER_ABORT) || (kind == `BLN_IOP_PEER_UNKNOWN) || (kind == KIND_TIMER);
  endfunction

  // ops that may link their slot in the timer wheel
  function may_arm;
    input [3:0] kind;
    may_arm = (kind == `BLN_IOP_NEW) || (kind == `BLN_IOP_DATA) || (kind == `BLN_IOP_PROBE) ||
        (kind == `BLN_IOP_NOT_SENT) || (kind == KIND_GRANT) || (kind == KIND_TIMER);
  endfunction

  function may_scan;
    input [3:0] kind;
    may_scan = (kind == KIND_TIMER);
  endfunction

  wire [RXD_COUNT_W-1:0] rxd_count;
  wire [CREQ_COUNT_W-1:0] creq_count;
  wire [CPL_COUNT_W-1:0] cpl_count;
  wire [REL_COUNT_W-1:0] rel_count;
  wire [GEV_COUNT_W-1:0] gev_count;
  wire [PROM_COUNT_W-1:0] prom_count;
  wire [TARM_COUNT_W-1:0] tarm_count;
  wire [SCAN_COUNT_W-1:0] scan_count;

  // reservations, released where each record would be written
  wire admit_close = admit && may_close(admit_kind);
  wire admit_answer = admit && may_answer(admit_kind);
  wire leave_close = s_valid && may_close(s_kind);
  wire leave_answer = s_valid && may_answer(s_kind);
  wire admit_event = admit && may_event(admit_kind);
  wire admit_promote = admit && (admit_kind == KIND_PROMOTE);
  wire leave_event = s_event_stage && may_event(s_event_kind);
  wire leave_promote = s_event_stage && (s_event_kind == KIND_PROMOTE);
  wire admit_arm = admit && may_arm(admit_kind);
  wire leave_arm = s_event_stage && may_arm(s_event_kind);
  wire admit_scan = admit && may_scan(admit_kind);
  wire leave_scan = s_valid && may_scan(s_kind);

  // an entry of the four queues that reach outputs is reserved only while one is free, and the op carries
  // which it holds. ops of the classifier and the grant scheduler are admitted only with the first three free.
  wire admit_rxd = admit_close && room_rxd;
  wire admit_creq = admit_answer && room_creq;
  wire admit_gev = admit_event && room_event;
  wire admit_cpl = admit_close && room_completion;
  wire leave_rxd = leave_close && s_held_rxd;
  wire leave_creq = leave_answer && s_held_creq;
  wire leave_gev = leave_event && s_event_held;
  wire leave_cpl = leave_close && s_held_cpl;

  // a packet may also close its message, so one entry per op that may close holds both records
  wire [RXD_COUNT_W-1:0] rxd_add = {{(RXD_COUNT_W - 1) {1'b0}}, admit_rxd};
  wire [RXD_COUNT_W-1:0] rxd_sub = {{(RXD_COUNT_W - 1) {1'b0}}, leave_rxd};
  wire [CREQ_COUNT_W-1:0] creq_add = {{(CREQ_COUNT_W - 1) {1'b0}}, admit_creq};
  wire [CREQ_COUNT_W-1:0] creq_sub = {{(CREQ_COUNT_W - 1) {1'b0}}, leave_creq};
  wire [CPL_COUNT_W-1:0] cpl_add = {{(CPL_COUNT_W - 1) {1'b0}}, admit_cpl};
  wire [CPL_COUNT_W-1:0] cpl_sub = {{(CPL_COUNT_W - 1) {1'b0}}, leave_cpl};
  wire [REL_COUNT_W-1:0] rel_add = {{(REL_COUNT_W - 1) {1'b0}}, admit_close};
  wire [REL_COUNT_W-1:0] rel_sub = {{(REL_COUNT_W - 1) {1'b0}}, leave_close};
  wire [GEV_COUNT_W-1:0] gev_add = {{(GEV_COUNT_W - 1) {1'b0}}, admit_gev};
  wire [GEV_COUNT_W-1:0] gev_sub = {{(GEV_COUNT_W - 1) {1'b0}}, leave_gev};
  wire [PROM_COUNT_W-1:0] prom_add = {{(PROM_COUNT_W - 1) {1'b0}}, admit_promote};
  wire [PROM_COUNT_W-1:0] prom_sub = {{(PROM_COUNT_W - 1) {1'b0}}, leave_promote};
  wire [TARM_COUNT_W-1:0] tarm_add = {{(TARM_COUNT_W - 1) {1'b0}}, admit_arm};
  wire [TARM_COUNT_W-1:0] tarm_sub = {{(TARM_COUNT_W - 1) {1'b0}}, leave_arm};
  wire [SCAN_COUNT_W-1:0] scan_add = {{(SCAN_COUNT_W - 1) {1'b0}}, admit_scan};
  wire [SCAN_COUNT_W-1:0] scan_sub = {{(SCAN_COUNT_W - 1) {1'b0}}, leave_scan};

  reg [RXD_COUNT_W-1:0] rxd_reserved_reg;
  reg [CREQ_COUNT_W-1:0] creq_reserved_reg;
  reg [CPL_COUNT_W-1:0] cpl_reserved_reg;
  reg [REL_COUNT_W-1:0] rel_reserved_reg;
  reg [GEV_COUNT_W-1:0] gev_reserved_reg;
  reg [PROM_COUNT_W-1:0] prom_reserved_reg;
  reg [TARM_COUNT_W-1:0] tarm_reserved_reg;
  reg [SCAN_COUNT_W-1:0] scan_reserved_reg;

  always @(posedge clk) begin
    if (rst) begin
      rxd_reserved_reg  <= {RXD_COUNT_W{1'b0}};
      creq_reserved_reg <= {CREQ_COUNT_W{1'b0}};
      cpl_reserved_reg  <= {CPL_COUNT_W{1'b0}};
      rel_reserved_reg  <= {REL_COUNT_W{1'b0}};
      gev_reserved_reg  <= {GEV_COUNT_W{1'b0}};
      prom_reserved_reg <= {PROM_COUNT_W{1'b0}};
      tarm_reserved_reg <= {TARM_COUNT_W{1'b0}};
      scan_reserved_reg <= {SCAN_COUNT_W{1'b0}};
    end else if (admit || s_valid || s_event_stage) begin
      rxd_reserved_reg  <= rxd_reserved_reg + rxd_add - rxd_sub;
      creq_reserved_reg <= creq_reserved_reg + creq_add - creq_sub;
      cpl_reserved_reg  <= cpl_reserved_reg + cpl_add - cpl_sub;
      rel_reserved_reg  <= rel_reserved_reg + rel_add - rel_sub;
      gev_reserved_reg  <= gev_reserved_reg + gev_add - gev_sub;
      prom_reserved_reg <= prom_reserved_reg + prom_add - prom_sub;
      tarm_reserved_reg <= tarm_reserved_reg + tarm_add - tarm_sub;
      scan_reserved_reg <= scan_reserved_reg + scan_add - scan_sub;
    end
  end

  // room for the largest op
  localparam [RXD_COUNT_W:0] RXD_LIMIT = RXD_DEPTH - 1;
  localparam [CREQ_COUNT_W:0] CREQ_LIMIT = CREQ_DEPTH - 1;
  localparam [CPL_COUNT_W:0] CPL_LIMIT = CPL_DEPTH - 1;
  localparam [REL_COUNT_W:0] REL_LIMIT = REL_DEPTH - 1;
  localparam [GEV_COUNT_W:0] GEV_LIMIT = GEV_DEPTH - 1;
  localparam [PROM_COUNT_W:0] PROM_LIMIT = PROM_DEPTH - 1;
  localparam [TARM_COUNT_W:0] TARM_LIMIT = TARM_DEPTH - 1;
  localparam [SCAN_COUNT_W:0] SCAN_LIMIT = SCAN_DEPTH - 1;

  wire [RXD_COUNT_W:0] rxd_used = {1'b0, rxd_count} + {1'b0, rxd_reserved_reg};
  wire [CREQ_COUNT_W:0] creq_used = {1'b0, creq_count} + {1'b0, creq_reserved_reg};
  wire [CPL_COUNT_W:0] cpl_used = {1'b0, cpl_count} + {1'b0, cpl_reserved_reg};
  wire [REL_COUNT_W:0] rel_used = {1'b0, rel_count} + {1'b0, rel_reserved_reg};
  wire [GEV_COUNT_W:0] gev_used = {1'b0, gev_count} + {1'b0, gev_reserved_reg};
  wire [PROM_COUNT_W:0] prom_used = {1'b0, prom_count} + {1'b0, prom_reserved_reg};
  wire [TARM_COUNT_W:0] tarm_used = {1'b0, tarm_count} + {1'b0, tarm_reserved_reg};
  wire [SCAN_COUNT_W:0] scan_used = {1'b0, scan_count} + {1'b0, scan_reserved_reg};

  wire rel_room = (rel_used <= REL_LIMIT);
  wire tarm_room = (tarm_used <= TARM_LIMIT);

  assign room_rxd = (rxd_used <= RXD_LIMIT);
  assign room_creq = (creq_used <= CREQ_LIMIT);
  assign room_event = (gev_used <= GEV_LIMIT);
  assign room_completion = (cpl_used <= CPL_LIMIT);

  assign room = room_rxd && room_creq && rel_room && room_event && tarm_room;
  assign room_grant = room_creq && tarm_room;
  assign room_promote = (prom_used <= PROM_LIMIT);

  // the timer wheel's one expiry stream also serves the outbound table, so an expiry waits only for the
  // queues that drain into other units and never for one that an output can hold
  assign room_expiry = rel_room && tarm_room && (scan_used <= SCAN_LIMIT);

  // queues
  // an op's verdict and end record share an entry and leave one after the other
  localparam RXD_ENTRY_W = 2 * `BLN_RXD_W + 2;
  wire rxd_push = s_verdict_valid || s_end_valid;
  wire [RXD_ENTRY_W-1:0] rxd_push_data = {s_end_valid, s_end_data, s_verdict_valid, s_verdict_data};
  wire rxd_entry_valid;
  wire rxd_pop;
  wire [RXD_ENTRY_W-1:0] rxd_entry;
  // admission leaves room for every record, so a push never meets a full queue (the checker asserts it)
  /* verilator lint_off UNUSEDSIGNAL */
  wire rxd_accept;
  wire creq_accept;
  wire cpl_accept;
  wire rel_accept;
  wire gev_accept;
  wire prom_accept;
  wire tarm_accept;
  wire scan_accept;
  /* verilator lint_on UNUSEDSIGNAL */

  bln_fifo #(
      .WIDTH(RXD_ENTRY_W),
      .DEPTH(RXD_DEPTH)
  ) u_rxd_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rxd_push),
      .s_ready(rxd_accept),
      .s_data (rxd_push_data),
      .m_valid(rxd_entry_valid),
      .m_ready(rxd_pop),
      .m_data (rxd_entry),
      .count  (rxd_count)
  );

  wire entry_verdict = rxd_entry[`BLN_RXD_W];
  wire entry_end = rxd_entry[RXD_ENTRY_W-1];
  reg verdict_sent_reg;
  wire send_verdict = entry_verdict && !verdict_sent_reg;
  assign rxd_pop = m_rxd_ready && !(send_verdict && entry_end);

  always @(posedge clk) begin
    if (rst) verdict_sent_reg <= 1'b0;
    else if (m_rxd_valid && m_rxd_ready) verdict_sent_reg <= !rxd_pop;
  end

  assign m_rxd_valid = rxd_entry_valid;
  assign m_rxd_data = send_verdict ? rxd_entry[0+:`BLN_RXD_W] : rxd_entry[`BLN_RXD_W+1+:`BLN_RXD_W];

  bln_fifo #(
      .WIDTH(`BLN_CREQ_W),
      .DEPTH(CREQ_DEPTH)
  ) u_creq_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_creq_valid),
      .s_ready(creq_accept),
      .s_data (s_creq_data),
      .m_valid(m_creq_valid),
      .m_ready(m_creq_ready),
      .m_data (m_creq_data),
      .count  (creq_count)
  );

  bln_fifo #(
      .WIDTH(`BLN_CPL_W),
      .DEPTH(CPL_DEPTH)
  ) u_cpl_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_cpl_valid),
      .s_ready(cpl_accept),
      .s_data (s_cpl_data),
      .m_valid(m_cpl_valid),
      .m_ready(m_cpl_ready),
      .m_data (m_cpl_data),
      .count  (cpl_count)
  );

  bln_fifo #(
      .WIDTH(`BLN_REL_W),
      .DEPTH(REL_DEPTH)
  ) u_rel_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_rel_valid),
      .s_ready(rel_accept),
      .s_data (s_rel_data),
      .m_valid(m_rel_valid),
      .m_ready(m_rel_ready),
      .m_data (m_rel_data),
      .count  (rel_count)
  );

  bln_fifo #(
      .WIDTH(GEV_W),
      .DEPTH(GEV_DEPTH)
  ) u_gev_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_event_valid),
      .s_ready(gev_accept),
      .s_data (s_event_data),
      .m_valid(m_gev_valid),
      .m_ready(m_gev_ready),
      .m_data (m_gev_data),
      .count  (gev_count)
  );

  bln_fifo #(
      .WIDTH(GEV_W),
      .DEPTH(PROM_DEPTH)
  ) u_prom_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_promote_valid),
      .s_ready(prom_accept),
      .s_data (s_event_data),
      .m_valid(m_prom_valid),
      .m_ready(m_prom_ready),
      .m_data (m_prom_data),
      .count  (prom_count)
  );

  bln_fifo #(
      .WIDTH(TARM_W),
      .DEPTH(TARM_DEPTH)
  ) u_tarm_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_arm_valid),
      .s_ready(tarm_accept),
      .s_data ({s_arm_deadline, s_arm_slot}),
      .m_valid(m_tarm_valid),
      .m_ready(m_tarm_ready),
      .m_data ({m_tarm_deadline, m_tarm_slot}),
      .count  (tarm_count)
  );

  bln_fifo #(
      .WIDTH(SCAN_W),
      .DEPTH(SCAN_DEPTH)
  ) u_scan_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_scan_valid),
      .s_ready(scan_accept),
      .s_data (s_scan_data),
      .m_valid(m_scan_valid),
      .m_ready(m_scan_ready),
      .m_data (m_scan_data),
      .count  (scan_count)
  );

  assign busy = m_rxd_valid || m_creq_valid || m_cpl_valid || m_rel_valid ||
      m_gev_valid || m_prom_valid || m_tarm_valid || m_scan_valid;

endmodule
