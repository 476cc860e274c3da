`include "bln_defs.vh"

module bln_drain_monitor (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [`BLN_TIME_W-1:0] now,
    // only version, type, priority and the PROBE flag are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `BLN_HDR_W-1:0] s_axis_rx_hdr_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   s_axis_rx_hdr_tvalid,
    input  wire                   s_axis_rx_hdr_tready,
    output wire [            7:0] drained
);

  localparam PRIO_W = `BLN_PRIO_W;
  localparam LEVELS = 1 << PRIO_W;
  localparam TIME_W = `BLN_TIME_W;
  localparam [TIME_W-1:0] DRAIN_TICKS = `BLN_DRAIN_TICKS;

  // accepted DATA beats, registered off the port
  wire data_beat = s_axis_rx_hdr_tvalid && s_axis_rx_hdr_tready &&
      (s_axis_rx_hdr_tdata[`BLN_HDR_VERSION] == `BLN_VERSION) &&
      (s_axis_rx_hdr_tdata[`BLN_HDR_TYPE] == `BLN_TYPE_DATA) && !s_axis_rx_hdr_tdata[`BLN_HDR_FLAG_PROBE];

  reg arrival_reg;
  reg [PRIO_W-1:0] arrival_prio_reg;

  always @(posedge clk) begin
    if (rst) arrival_reg <= 1'b0;
    else if (data_beat || arrival_reg) arrival_reg <= data_beat;
  end

  always @(posedge clk) begin
    if (data_beat) arrival_prio_reg <= s_axis_rx_hdr_tdata[`BLN_HDR_PRIO];
  end

  // a stalled input may hold DATA back whatever tvalid says, so it keeps the downlink from counting as idle.
  // it refreshes only the stamp of every arrival, never a level's
  reg stall_reg;

  always @(posedge clk) begin
    if (rst) stall_reg <= 1'b0;
    else if (stall_reg == s_axis_rx_hdr_tready) stall_reg <= !s_axis_rx_hdr_tready;
  end

  // stamp p holds the tick of the last arrival strictly below level p, which shows that level p was empty
  // then. an arrival at level p itself proves nothing about older packets of that level, since the level
  // may be served only part of the time. the extra stamp at index LEVELS takes every arrival. a stamp
  // counts only while its fresh bit is set, and the bit drops once the stamp is DRAIN_TICKS old, so a
  // 16-bit wrap never revives an old stamp
  localparam STAMPS = LEVELS + 1;

  // nothing lies below level 0, so it has no stamp
  reg [TIME_W-1:0] stamp_reg[1:STAMPS-1];
  reg [STAMPS-1:0] fresh_reg;
  reg [LEVELS-1:0] drained_reg;

  wire [LEVELS-1:0] above = ({LEVELS{1'b1}} << arrival_prio_reg) << 1;
  // a stall loads the stamp only when the tick has moved
  wire stall_refresh = stall_reg && (!fresh_reg[LEVELS] || (stamp_reg[LEVELS] != now));
  wire [STAMPS-1:0] stamp_write = ({STAMPS{arrival_reg}} & {1'b1, above}) | {stall_refresh, {LEVELS{1'b0}}};
  wire [STAMPS-1:0] aged;

  assign aged[0] = 1'b0;

  genvar level;
  generate
    for (level = 1; level < STAMPS; level = level + 1) begin : g_level
      wire [TIME_W-1:0] age = now - stamp_reg[level];

      assign aged[level] = fresh_reg[level] && (age >= DRAIN_TICKS);

      always @(posedge clk) begin
        if (stamp_write[level]) stamp_reg[level] <= now;
      end
    end
  endgenerate

  wire [STAMPS-1:0] fresh_next = stamp_write | (fresh_reg & ~aged);

  always @(posedge clk) begin
    if (rst) fresh_reg <= {STAMPS{1'b0}};
    else if (|(stamp_write | aged)) fresh_reg <= fresh_next;
  end

  // a quiet downlink holds nothing, so it drains every level
  wire [LEVELS-1:0] drained_next = fresh_reg[LEVELS-1:0] | {LEVELS{!fresh_reg[LEVELS]}};

  always @(posedge clk) begin
    if (rst) drained_reg <= {LEVELS{1'b1}};
    else if (drained_next != drained_reg) drained_reg <= drained_next;
  end

  assign drained = drained_reg;

endmodule
