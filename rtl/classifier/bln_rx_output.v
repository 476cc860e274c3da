`include "bln_defs.vh"

module bln_rx_output #(
    parameter FIFO_DEPTH = 16,
    parameter COUNT_W    = 5
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire [`BLN_MSG_LEN_W-1:0] cfg_unsched_bytes,
    // decision of the header at stage 8
    input  wire                      iop_push,
    input  wire                      pctl_push,
    input  wire                      creq_push,
    input  wire                      rxd_push,
    input  wire                      cpl_push,
    input  wire [               3:0] iop_kind,
    input  wire [   `BLN_SLOT_W-1:0] iop_slot,
    input  wire [    `BLN_LOC_W-1:0] iop_loc,
    input  wire [               3:0] creq_type,
    input  wire [               7:0] creq_code,
    input  wire                      creq_receiver,
    input  wire                      single,
    input  wire [               3:0] rxd_kind,
    input  wire                      malformed,
    // only the echoed fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             263:0] header,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              28:0] tuser,
    output wire                      m_iop_valid,
    input  wire                      m_iop_ready,
    output wire [    `BLN_IOP_W-1:0] m_iop_data,
    output wire                      m_pctl_valid,
    input  wire                      m_pctl_ready,
    output wire [   `BLN_PCTL_W-1:0] m_pctl_data,
    output wire                      m_creq_valid,
    input  wire                      m_creq_ready,
    output wire [   `BLN_CREQ_W-1:0] m_creq_data,
    output wire                      m_rxd_valid,
    input  wire                      m_rxd_ready,
    output wire [    `BLN_RXD_W-1:0] m_rxd_data,
    output wire                      m_cpl_valid,
    input  wire                      m_cpl_ready,
    output wire [    `BLN_CPL_W-1:0] m_cpl_data,
    output wire [       COUNT_W-1:0] iop_count,
    output wire [       COUNT_W-1:0] pctl_count,
    output wire [       COUNT_W-1:0] creq_count,
    output wire [       COUNT_W-1:0] rxd_count,
    output wire [       COUNT_W-1:0] cpl_count
);

  localparam LEN_W = `BLN_MSG_LEN_W;
  localparam [2:0] CONTROL_PRIORITY = 3'd7;
  localparam [LEN_W-1:0] FIRST_PACKET = `BLN_MTU;

  wire [`BLN_EP_ID_W-1:0] src8 = header[16+:`BLN_EP_ID_W];
  wire [`BLN_INC_W-1:0] inc8 = header[`BLN_HDR_SRC_INC];
  wire [`BLN_MSN_W-1:0] msn8 = header[`BLN_HDR_MSN];

  // output records
  wire [`BLN_EP_ID_W-1:0] out_src = src8;
  wire [LEN_W-1:0] out_msg_len = header[128+:LEN_W];
  // the stateless answer to a probe asks for the first packet only, because the rest of the message may still
  // be queued behind the probe
  wire [LEN_W-1:0] resend_length = single ? out_msg_len : FIRST_PACKET;
  wire [`BLN_PAYLOAD_LEN_W-1:0] payload8 = tuser[`BLN_RX_TUSER_PAYLOAD];

  // NOT_SENT range end against min(length, allowance), compared term by term. the range of a NOT_SENT is not
  // checked on entry, so high offset or length bits count as past
  wire [LEN_W:0] range_end = header[160+:LEN_W] + header[192+:LEN_W];
  wire range_high = (header[191:160+LEN_W] != 0) || (header[223:192+LEN_W] != 0);
  wire not_sent8 = (header[`BLN_HDR_TYPE] == `BLN_TYPE_BUSY) && (header[`BLN_HDR_CODE] == `BLN_BUSY_NOT_SENT);
  wire past_allowance8 = not_sent8 &&
      (range_high || (range_end > {1'b0, out_msg_len}) || (range_end > {1'b0, cfg_unsched_bytes}));

  reg [`BLN_IOP_W-1:0] iop_record;
  reg [`BLN_PCTL_W-1:0] pctl_record;
  reg [`BLN_CREQ_W-1:0] creq_record;
  reg [`BLN_RXD_W-1:0] rxd_record;
  reg [`BLN_CPL_W-1:0] cpl_record;

  always @(*) begin
    iop_record = {`BLN_IOP_W{1'b0}};
    iop_record[`BLN_IOP_KIND] = iop_kind;
    iop_record[`BLN_IOP_SLOT] = iop_slot;
    iop_record[`BLN_IOP_LOC] = iop_loc;
    iop_record[`BLN_IOP_SRC_ID] = out_src;
    iop_record[`BLN_IOP_SRC_INC] = inc8;
    iop_record[`BLN_IOP_MSN] = msn8;
    iop_record[`BLN_IOP_HANDLE] = header[`BLN_HDR_HANDLE];
    iop_record[`BLN_IOP_MSG_LEN] = out_msg_len;
    iop_record[`BLN_IOP_OFFSET] = header[160+:LEN_W];
    iop_record[`BLN_IOP_PAYLOAD] = payload8;
    iop_record[`BLN_IOP_PKT_HANDLE] = tuser[`BLN_RX_TUSER_HANDLE];
    iop_record[`BLN_IOP_RETRANSMIT] = header[`BLN_HDR_FLAG_RETRANSMIT];
    iop_record[`BLN_IOP_PRIO] = header[`BLN_HDR_PRIO];
    iop_record[`BLN_IOP_PAST_ALLOWANCE] = past_allowance8;

    pctl_record = {`BLN_PCTL_W{1'b0}};
    pctl_record[`BLN_PCTL_TYPE] = header[`BLN_HDR_TYPE];
    pctl_record[`BLN_PCTL_CODE] = header[`BLN_HDR_CODE];
    pctl_record[`BLN_PCTL_GRANT_PRIO] = header[`BLN_HDR_GRANT_PRIO];
    pctl_record[`BLN_PCTL_FLAG_URGENT] = header[`BLN_HDR_FLAG_URGENT];
    pctl_record[`BLN_PCTL_SRC_ID] = out_src;
    pctl_record[`BLN_PCTL_SRC_INC] = inc8;
    pctl_record[`BLN_PCTL_MSN] = msn8;
    pctl_record[`BLN_PCTL_HANDLE] = header[`BLN_HDR_HANDLE];
    pctl_record[`BLN_PCTL_OFFSET] = header[160+:LEN_W];
    pctl_record[`BLN_PCTL_LENGTH] = header[192+:LEN_W];
    pctl_record[`BLN_PCTL_MSG_LEN] = out_msg_len;
    if (header[`BLN_HDR_TYPE] == `BLN_TYPE_BUSY || header[`BLN_HDR_TYPE] == `BLN_TYPE_RESEND)
      pctl_record[`BLN_PCTL_ATTEMPT] = header[`BLN_HDR_ATTEMPT];

    creq_record = {`BLN_CREQ_W{1'b0}};
    creq_record[`BLN_CREQ_TYPE] = creq_type;
    creq_record[`BLN_CREQ_CODE] = creq_code;
    creq_record[`BLN_CREQ_PRIO] = CONTROL_PRIORITY;
    creq_record[`BLN_CREQ_FLAG_RECEIVER] = creq_receiver;
    creq_record[`BLN_CREQ_DST_ID] = out_src;
    creq_record[`BLN_CREQ_DST_INC] = inc8;
    creq_record[`BLN_CREQ_MSN] = msn8;
    creq_record[`BLN_CREQ_HANDLE] = header[`BLN_HDR_HANDLE];
    creq_record[`BLN_CREQ_MSG_LEN] = header[`BLN_HDR_MSG_LEN];
    if (creq_type == `BLN_TYPE_RESEND) creq_record[`BLN_CREQ_LENGTH] = {{(32 - LEN_W) {1'b0}}, resend_length};
    // a refusal echoes the attempt it refuses, a probe answer the probe's attempt, an unknown answer the
    // incarnation it was sent to
    if (creq_type == `BLN_TYPE_BUSY || creq_type == `BLN_TYPE_RESEND)
      creq_record[`BLN_CREQ_ATTEMPT] = header[`BLN_HDR_ATTEMPT];
    if (creq_type == `BLN_TYPE_ACK && creq_code == `BLN_ACK_UNKNOWN && !creq_receiver)
      creq_record[`BLN_CREQ_ECHO_INC] = header[`BLN_HDR_DST_INC];

    rxd_record = {`BLN_RXD_W{1'b0}};
    rxd_record[`BLN_RXD_KIND] = rxd_kind;
    rxd_record[`BLN_RXD_STATUS] = `BLN_ST_OK;
    rxd_record[`BLN_RXD_HANDLE] = tuser[`BLN_RX_TUSER_HANDLE];
    // the fields of a malformed header are not echoed
    if (!malformed) begin
      rxd_record[`BLN_RXD_SRC_ID] = out_src;
      rxd_record[`BLN_RXD_SRC_INC] = inc8;
      rxd_record[`BLN_RXD_MSN] = msn8;
    end
    if (rxd_kind == `BLN_RXD_STORE_END) rxd_record[`BLN_RXD_LENGTH] = out_msg_len;

    cpl_record = {`BLN_CPL_W{1'b0}};
    cpl_record[`BLN_CPL_MSN] = msn8;
    cpl_record[`BLN_CPL_PEER_ID] = {6'd0, out_src};
    cpl_record[`BLN_CPL_MSG_LEN] = header[`BLN_HDR_MSG_LEN];
    cpl_record[`BLN_CPL_KIND] = `BLN_CPL_KIND_RX;
    cpl_record[`BLN_CPL_STATUS] = {4'd0, `BLN_ST_OK};
    cpl_record[`BLN_CPL_PEER_INC] = inc8;
  end
  // ready is only watched by the checker, the room of every push is booked ahead of it
  /* verilator lint_off UNUSEDSIGNAL */
  wire iop_room;
  wire pctl_room;
  wire creq_room;
  wire rxd_room;
  wire cpl_room;
  /* verilator lint_on UNUSEDSIGNAL */

  bln_fifo #(
      .WIDTH(`BLN_IOP_W),
      .DEPTH(FIFO_DEPTH)
  ) u_iop_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(iop_push),
      .s_ready(iop_room),
      .s_data (iop_record),
      .m_valid(m_iop_valid),
      .m_ready(m_iop_ready),
      .m_data (m_iop_data),
      .count  (iop_count)
  );

  bln_fifo #(
      .WIDTH(`BLN_PCTL_W),
      .DEPTH(FIFO_DEPTH)
  ) u_pctl_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(pctl_push),
      .s_ready(pctl_room),
      .s_data (pctl_record),
      .m_valid(m_pctl_valid),
      .m_ready(m_pctl_ready),
      .m_data (m_pctl_data),
      .count  (pctl_count)
  );

  wire creq_queue_valid;
  wire creq_queue_ready;
  wire [`BLN_CREQ_W-1:0] creq_queue_data;

  bln_fifo #(
      .WIDTH(`BLN_CREQ_W),
      .DEPTH(FIFO_DEPTH)
  ) u_creq_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(creq_push),
      .s_ready(creq_room),
      .s_data (creq_record),
      .m_valid(creq_queue_valid),
      .m_ready(creq_queue_ready),
      .m_data (creq_queue_data),
      .count  (creq_count)
  );

  // The port's ready reaches only this buffer's flops. Hold padding on that input in layout left
  // no room for the queue's counter behind it.
  bln_skid_buffer #(
      .WIDTH(`BLN_CREQ_W)
  ) u_creq_port (
      .clk    (clk),
      .rst    (rst),
      .s_valid(creq_queue_valid),
      .s_ready(creq_queue_ready),
      .s_data (creq_queue_data),
      .m_valid(m_creq_valid),
      .m_ready(m_creq_ready),
      .m_data (m_creq_data)
  );

  bln_fifo #(
      .WIDTH(`BLN_RXD_W),
      .DEPTH(FIFO_DEPTH)
  ) u_rxd_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rxd_push),
      .s_ready(rxd_room),
      .s_data (rxd_record),
      .m_valid(m_rxd_valid),
      .m_ready(m_rxd_ready),
      .m_data (m_rxd_data),
      .count  (rxd_count)
  );

  bln_fifo #(
      .WIDTH(`BLN_CPL_W),
      .DEPTH(FIFO_DEPTH)
  ) u_cpl_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cpl_push),
      .s_ready(cpl_room),
      .s_data (cpl_record),
      .m_valid(m_cpl_valid),
      .m_ready(m_cpl_ready),
      .m_data (m_cpl_data),
      .count  (cpl_count)
  );

endmodule
