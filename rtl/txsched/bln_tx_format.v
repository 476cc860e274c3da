`include "bln_defs.vh"

module bln_tx_format #(
    parameter DESC_DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire [   `BLN_EP_ID_W-1:0] cfg_local_id,
    input  wire [     `BLN_INC_W-1:0] cfg_incarnation,
    input  wire [                2:0] cfg_prio_split,
    input  wire [           7*21-1:0] cfg_cutoff,
    input  wire [                3:0] cfg_data_gap,
    input  wire                       s_sres_valid,
    output wire                       s_sres_ready,
    input  wire [    `BLN_SRES_W-1:0] s_sres_data,
    input  wire                       s_rtx_valid,
    output wire                       s_rtx_ready,
    input  wire [    `BLN_SRES_W-1:0] s_rtx_data,
    input  wire                       s_creq_valid,
    output wire                       s_creq_ready,
    input  wire [    `BLN_CREQ_W-1:0] s_creq_data,
    output wire [     `BLN_HDR_W-1:0] m_axis_tx_hdr_tdata,
    output wire [`BLN_TX_TUSER_W-1:0] m_axis_tx_hdr_tuser,
    output wire                       m_axis_tx_hdr_tvalid,
    input  wire                       m_axis_tx_hdr_tready,
    output wire [     `BLN_TXD_W-1:0] m_axis_tx_desc_tdata,
    output wire                       m_axis_tx_desc_tvalid,
    input  wire                       m_axis_tx_desc_tready,
    output wire [    `BLN_LEFT_W-1:0] tx_left,
    output wire                       busy,
    output wire                       ev_tx_header,
    output wire                       ev_retransmitted
);

  localparam HDR_OUT_W = `BLN_HDR_W + `BLN_TX_TUSER_W;
  localparam DESC_COUNT_W = $clog2(DESC_DEPTH + 1);

  reg  [`BLN_TX_TAG_W-1:0] tag_reg;
  reg  [              3:0] gap_count_reg;
  reg                      gap_reached_reg;

  wire                     hdr_ready;
  wire                     desc_ready;
  wire [ DESC_COUNT_W-1:0] desc_count;
  wire                     desc_out_valid;
  wire                     desc_out_ready;
  wire [   `BLN_TXD_W-1:0] desc_out_data;
  wire                     desc_out_retx;
  wire                     desc_port_retx;

  wire                     data_valid;
  wire [  `BLN_SRES_W-1:0] data_res;
  wire [  `BLN_ADDR_W-1:0] data_addr;
  wire [              2:0] data_prio;
  wire                     data_busy;
  wire                     retx_valid;
  wire [  `BLN_SRES_W-1:0] retx_res;
  wire [  `BLN_ADDR_W-1:0] retx_addr;
  wire [              2:0] retx_prio;
  wire                     retx_busy;
  wire                     pick_data;
  wire                     pick_retx;

  bln_tx_prep u_data_prep (
      .clk           (clk),
      .rst           (rst),
      .cfg_prio_split(cfg_prio_split),
      .cfg_cutoff    (cfg_cutoff),
      .s_valid       (s_sres_valid),
      .s_ready       (s_sres_ready),
      .s_data        (s_sres_data),
      .m_valid       (data_valid),
      .m_ready       (pick_data),
      .m_data        (data_res),
      .m_addr        (data_addr),
      .m_prio        (data_prio),
      .busy          (data_busy)
  );

  // retransmissions wait in a two-entry queue, so their ready is a flop
  wire                   rtx_in_valid;
  wire                   rtx_in_ready;
  wire [`BLN_SRES_W-1:0] rtx_in_data;

  /* verilator lint_off PINCONNECTEMPTY */
  bln_fifo #(
      .WIDTH(`BLN_SRES_W),
      .DEPTH(2)
  ) u_rtx_in (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_rtx_valid),
      .s_ready(s_rtx_ready),
      .s_data (s_rtx_data),
      .m_valid(rtx_in_valid),
      .m_ready(rtx_in_ready),
      .m_data (rtx_in_data),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  bln_tx_prep u_retx_prep (
      .clk           (clk),
      .rst           (rst),
      .cfg_prio_split(cfg_prio_split),
      .cfg_cutoff    (cfg_cutoff),
      .s_valid       (rtx_in_valid),
      .s_ready       (rtx_in_ready),
      .s_data        (rtx_in_data),
      .m_valid       (retx_valid),
      .m_ready       (pick_retx),
      .m_data        (retx_res),
      .m_addr        (retx_addr),
      .m_prio        (retx_prio),
      .busy          (retx_busy)
  );

  // Arbiter: control, then retransmissions, then new data. New data goes after at most
  // cfg_data_gap others in a row, and counts as waiting only while the descriptor queue has room
  // for it, so a held descriptor output never holds control headers back.
  wire data_waiting = data_valid && desc_ready;
  wire other_valid = s_creq_valid || (retx_valid && desc_ready);
  wire data_turn = !other_valid || gap_reached_reg;
  wire data_first = data_waiting && data_turn;
  assign pick_data = data_first && hdr_ready && desc_ready;
  wire pick_control = s_creq_valid && hdr_ready && !data_first;
  assign pick_retx = retx_valid && hdr_ready && desc_ready && !s_creq_valid && !data_first;

  assign s_creq_ready = pick_control;

  // The compare with the gap limit is kept in a flop beside the count. Only headers sent while the
  // data could have gone count, and a wait for descriptor room keeps the count.
  wire [3:0] gap_count_next = (pick_data || !data_valid) ? 4'd0 :
      ((pick_control || pick_retx) && data_waiting && (gap_count_reg != 4'hf)) ?
      gap_count_reg + 1'b1 : gap_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      tag_reg         <= {`BLN_TX_TAG_W{1'b0}};
      gap_count_reg   <= 4'd0;
      gap_reached_reg <= 1'b0;
    end else begin
      if (pick_data || pick_retx) tag_reg <= tag_reg + 1'b1;
      gap_count_reg   <= gap_count_next;
      gap_reached_reg <= (gap_count_next >= cfg_data_gap);
    end
  end

  // a payload-carrying header from either source
  wire [`BLN_SRES_W-1:0] out_res = pick_retx ? retx_res : data_res;
  wire [`BLN_ADDR_W-1:0] out_addr = pick_retx ? retx_addr : data_addr;
  wire [2:0] out_prio = pick_retx ? retx_prio : data_prio;

  // header words
  reg [`BLN_HDR_W-1:0] data_hdr;
  reg [`BLN_HDR_W-1:0] control_hdr;
  reg [`BLN_TXD_W-1:0] data_desc;

  always @(*) begin
    data_hdr = {`BLN_HDR_W{1'b0}};
    data_hdr[`BLN_HDR_VERSION] = `BLN_VERSION;
    data_hdr[`BLN_HDR_TYPE] = `BLN_TYPE_DATA;
    data_hdr[`BLN_HDR_PRIO] = out_prio;
    data_hdr[`BLN_HDR_FLAG_RETRANSMIT] = pick_retx;
    data_hdr[`BLN_HDR_SRC_ID] = {6'd0, cfg_local_id};
    data_hdr[`BLN_HDR_DST_ID] = {6'd0, out_res[`BLN_SRES_PEER]};
    data_hdr[`BLN_HDR_SRC_INC] = cfg_incarnation;
    data_hdr[`BLN_HDR_DST_INC] = out_res[`BLN_SRES_DST_INC];
    data_hdr[`BLN_HDR_MSN] = out_res[`BLN_SRES_MSN];
    data_hdr[`BLN_HDR_HANDLE] = {out_res[`BLN_SRES_GEN], out_res[`BLN_SRES_SLOT]};
    data_hdr[`BLN_HDR_MSG_LEN] = {11'd0, out_res[`BLN_SRES_MSG_LEN]};
    data_hdr[`BLN_HDR_OFFSET] = {11'd0, out_res[`BLN_SRES_OFFSET]};
    data_hdr[`BLN_HDR_LENGTH] = {19'd0, out_res[`BLN_SRES_PAYLOAD]};
    data_hdr[`BLN_HDR_ATTEMPT] = out_res[`BLN_SRES_ATTEMPT];

    data_desc = {`BLN_TXD_W{1'b0}};
    data_desc[`BLN_TXD_ADDR] = out_addr;
    data_desc[`BLN_TXD_LENGTH] = out_res[`BLN_SRES_PAYLOAD];
    data_desc[`BLN_TXD_TAG] = tag_reg;
    data_desc[`BLN_TXD_INC] = cfg_incarnation;

    control_hdr = {`BLN_HDR_W{1'b0}};
    control_hdr[`BLN_HDR_VERSION] = `BLN_VERSION;
    control_hdr[`BLN_HDR_TYPE] = s_creq_data[`BLN_CREQ_TYPE];
    control_hdr[`BLN_HDR_PRIO] = s_creq_data[`BLN_CREQ_PRIO];
    control_hdr[`BLN_HDR_FLAG_PROBE] = s_creq_data[`BLN_CREQ_FLAG_PROBE];
    control_hdr[`BLN_HDR_FLAG_RECEIVER] = s_creq_data[`BLN_CREQ_FLAG_RECEIVER];
    control_hdr[`BLN_HDR_FLAG_URGENT] = s_creq_data[`BLN_CREQ_FLAG_URGENT];
    control_hdr[`BLN_HDR_SRC_ID] = {6'd0, cfg_local_id};
    control_hdr[`BLN_HDR_DST_ID] = {6'd0, s_creq_data[`BLN_CREQ_DST_ID]};
    control_hdr[`BLN_HDR_SRC_INC] = cfg_incarnation;
    control_hdr[`BLN_HDR_DST_INC] = s_creq_data[`BLN_CREQ_DST_INC];
    control_hdr[`BLN_HDR_MSN] = s_creq_data[`BLN_CREQ_MSN];
    control_hdr[`BLN_HDR_HANDLE] = s_creq_data[`BLN_CREQ_HANDLE];
    control_hdr[`BLN_HDR_MSG_LEN] = s_creq_data[`BLN_CREQ_MSG_LEN];
    control_hdr[`BLN_HDR_OFFSET] = s_creq_data[`BLN_CREQ_OFFSET];
    control_hdr[`BLN_HDR_LENGTH] = s_creq_data[`BLN_CREQ_LENGTH];
    control_hdr[`BLN_HDR_CODE] = s_creq_data[`BLN_CREQ_CODE];
    control_hdr[`BLN_HDR_GRANT_PRIO] = s_creq_data[`BLN_CREQ_GRANT_PRIO];
    control_hdr[`BLN_HDR_ATTEMPT] = s_creq_data[`BLN_CREQ_ATTEMPT];
    control_hdr[`BLN_HDR_ECHO_INC] = s_creq_data[`BLN_CREQ_ECHO_INC];
  end

  // outputs
  wire [HDR_OUT_W-1:0] hdr_word = (pick_data || pick_retx) ? {1'b1, tag_reg, data_hdr} :
      {{(`BLN_TX_TUSER_W) {1'b0}}, control_hdr};

  // Both outputs leave skid buffers, so valid and data at the ports come straight from flops and
  // a ready at the port reaches only the buffer's own load enables.
  bln_skid_buffer #(
      .WIDTH(HDR_OUT_W)
  ) u_hdr_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(pick_data || pick_retx || pick_control),
      .s_ready(hdr_ready),
      .s_data (hdr_word),
      .m_valid(m_axis_tx_hdr_tvalid),
      .m_ready(m_axis_tx_hdr_tready),
      .m_data ({m_axis_tx_hdr_tuser, m_axis_tx_hdr_tdata})
  );

  // each descriptor carries its kind beside it, for the leave report
  bln_fifo #(
      .WIDTH(`BLN_TXD_W + 1),
      .DEPTH(DESC_DEPTH)
  ) u_desc_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(pick_data || pick_retx),
      .s_ready(desc_ready),
      .s_data ({pick_retx, data_desc}),
      .m_valid(desc_out_valid),
      .m_ready(desc_out_ready),
      .m_data ({desc_out_retx, desc_out_data}),
      .count  (desc_count)
  );

  bln_skid_buffer #(
      .WIDTH(`BLN_TXD_W + 1)
  ) u_desc_port (
      .clk    (clk),
      .rst    (rst),
      .s_valid(desc_out_valid),
      .s_ready(desc_out_ready),
      .s_data ({desc_out_retx, desc_out_data}),
      .m_valid(m_axis_tx_desc_tvalid),
      .m_ready(m_axis_tx_desc_tready),
      .m_data ({desc_port_retx, m_axis_tx_desc_tdata})
  );

  // packets of the outbound table that left the ports, reported a cycle later
  wire hdr_leaves = m_axis_tx_hdr_tvalid && m_axis_tx_hdr_tready;
  wire desc_leaves = m_axis_tx_desc_tvalid && m_axis_tx_desc_tready;
  wire hdr_payload = m_axis_tx_hdr_tuser[`BLN_TX_TUSER_HAS_PAYLOAD];
  wire hdr_retx = m_axis_tx_hdr_tdata[`BLN_HDR_FLAG_RETRANSMIT];
  wire hdr_probe = (m_axis_tx_hdr_tdata[`BLN_HDR_TYPE] == `BLN_TYPE_DATA) &&
      m_axis_tx_hdr_tdata[`BLN_HDR_FLAG_PROBE];
  reg [`BLN_LEFT_W-1:0] tx_left_reg;

  always @(posedge clk) begin
    if (rst) begin
      tx_left_reg <= {`BLN_LEFT_W{1'b0}};
    end else begin
      tx_left_reg[`BLN_LEFT_DATA_HDR]  <= hdr_leaves && hdr_payload && !hdr_retx;
      tx_left_reg[`BLN_LEFT_DATA_DESC] <= desc_leaves && !desc_port_retx;
      tx_left_reg[`BLN_LEFT_RETX_HDR]  <= hdr_leaves && hdr_payload && hdr_retx;
      tx_left_reg[`BLN_LEFT_RETX_DESC] <= desc_leaves && desc_port_retx;
      tx_left_reg[`BLN_LEFT_PROBE]     <= hdr_leaves && !hdr_payload && hdr_probe;
    end
  end

  assign tx_left = tx_left_reg;

  // event pulses leave through flops, a cycle after their header
  reg ev_tx_header_reg;
  reg ev_retransmitted_reg;

  always @(posedge clk) begin
    if (rst) begin
      ev_tx_header_reg     <= 1'b0;
      ev_retransmitted_reg <= 1'b0;
    end else begin
      ev_tx_header_reg     <= pick_data || pick_retx || pick_control;
      ev_retransmitted_reg <= pick_retx;
    end
  end

  assign ev_tx_header = ev_tx_header_reg;
  assign ev_retransmitted = ev_retransmitted_reg;

  // reserved request bits, the in-line mark the scheduler has turned into a priority, and result
  // fields already used by the prep stages
  wire unused_bits = &{1'b0, s_creq_data[`BLN_CREQ_FLAG_IN_LINE], out_res[`BLN_SRES_ADDR],
                       out_res[`BLN_SRES_GRANT_PRIO], out_res[`BLN_SRES_SCHEDULED:0]};
  assign busy = rtx_in_valid || data_busy || retx_busy || m_axis_tx_hdr_tvalid ||
      m_axis_tx_desc_tvalid || (desc_count != {DESC_COUNT_W{1'b0}});

endmodule
