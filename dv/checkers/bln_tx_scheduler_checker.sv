`include "bln_defs.vh"

module bln_tx_scheduler_checker (
    input logic         clk,
    input logic         rst,
    input logic         init_done,
    input logic         s_creq_valid,
    input logic         s_creq_ready,
    input logic [213:0] s_creq_data,
    input logic         s_note_valid,
    input logic         s_note_ready,
    input logic [ 61:0] s_note_data,
    input logic         s_sres_valid,
    input logic         s_sres_ready,
    input logic [206:0] s_sres_data,
    input logic         s_rtx_valid,
    input logic         s_rtx_ready,
    input logic [206:0] s_rtx_data,
    input logic         m_sop_valid,
    input logic         m_sop_ready,
    input logic [ 61:0] m_sop_data,
    input logic [511:0] m_axis_tx_hdr_tdata,
    input logic [ 16:0] m_axis_tx_hdr_tuser,
    input logic         m_axis_tx_hdr_tvalid,
    input logic         m_axis_tx_hdr_tready,
    input logic [127:0] m_axis_tx_desc_tdata,
    input logic         m_axis_tx_desc_tvalid,
    input logic         m_axis_tx_desc_tready,
    input logic         heap_op_fire,
    input logic         heap_ready,
    input logic [  1:0] heap_op_code,
    input logic         heap_result_valid,
    input logic [  1:0] outstanding,
    input logic [  2:0] ahead_valid,
    input logic         cur_valid,
    input logic         cur_wait,
    input logic [ 11:0] entries,
    input logic [  5:0] sends_out,
    input logic         send_issue,
    input logic         sres_fire,
    input logic [  2:0] ahead_stale,
    input logic [  1:0] pending_stale,
    input logic         cur_stale,
    input logic         yield_fire
);

  localparam [11:0] CAPACITY = 12'd2047;

  // inputs held until taken
  a_creq_held :
  assert property (@(posedge clk) disable iff (rst)
      s_creq_valid && !s_creq_ready |=> s_creq_valid && $stable(
      s_creq_data
  ));
  a_note_held :
  assert property (@(posedge clk) disable iff (rst)
      s_note_valid && !s_note_ready |=> s_note_valid && $stable(
      s_note_data
  ));
  a_sres_held :
  assert property (@(posedge clk) disable iff (rst)
      s_sres_valid && !s_sres_ready |=> s_sres_valid && $stable(
      s_sres_data
  ));
  a_rtx_held :
  assert property (@(posedge clk) disable iff (rst)
      s_rtx_valid && !s_rtx_ready |=> s_rtx_valid && $stable(
      s_rtx_data
  ));
  a_rtx_not_void :
  assert property (@(posedge clk) disable iff (rst) s_rtx_valid |-> !s_rtx_data[0] && !s_rtx_data[1]);

  // outputs held until taken
  a_sop_held :
  assert property (@(posedge clk) disable iff (rst)
      m_sop_valid && !m_sop_ready |=> m_sop_valid && $stable(
      m_sop_data
  ));
  a_hdr_held :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tx_hdr_tvalid && !m_axis_tx_hdr_tready |=>
      m_axis_tx_hdr_tvalid && $stable(
      m_axis_tx_hdr_tdata
  ) && $stable(
      m_axis_tx_hdr_tuser
  ));
  a_desc_held :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tx_desc_tvalid && !m_axis_tx_desc_tready |=>
      m_axis_tx_desc_tvalid && $stable(
      m_axis_tx_desc_tdata
  ));

  // heap operations: offered only when taken, two results outstanding at most, no insert past capacity
  a_heap_offer_taken :
  assert property (@(posedge clk) disable iff (rst) heap_op_fire |-> heap_ready);
  a_heap_after_init :
  assert property (@(posedge clk) disable iff (rst) heap_op_fire |-> init_done);
  a_heap_two_results :
  assert property (@(posedge clk) disable iff (rst) outstanding <= 2'd2);
  a_heap_result_expected :
  assert property (@(posedge clk) disable iff (rst) heap_result_valid |-> outstanding != 2'd0);
  a_heap_capacity :
  assert property (@(posedge clk) disable iff (rst)
      heap_op_fire && heap_op_code == 2'd1 |-> entries < CAPACITY);
  a_heap_code :
  assert property (@(posedge clk) disable iff (rst) heap_op_fire |-> heap_op_code != 2'd0);

  // current message
  a_wait_has_current :
  assert property (@(posedge clk) disable iff (rst) cur_wait |-> cur_valid);
  a_ahead_packed :
  assert property (@(posedge clk) disable iff (rst)
      ahead_valid == 3'b000 || ahead_valid == 3'b001 || ahead_valid == 3'b011 ||
      ahead_valid == 3'b111);
  a_results_expected :
  assert property (@(posedge clk) disable iff (rst) sres_fire |-> sends_out != 0);
  a_sends_bound :
  assert property (@(posedge clk) disable iff (rst) sends_out < 6'd63 || !send_issue);

  // stale marks only on items held, and a yield only once the items taken ahead are back
  a_stale_queued :
  assert property (@(posedge clk) disable iff (rst) (ahead_stale & ~ahead_valid) == 3'b000);
  a_stale_pending :
  assert property (@(posedge clk) disable iff (rst)
      (outstanding == 2'd0 && pending_stale == 2'b00) || (outstanding == 2'd1 && !pending_stale[1]) ||
      outstanding == 2'd2);
  a_stale_current :
  assert property (@(posedge clk) disable iff (rst) cur_stale |-> cur_valid);
  a_yield_alone :
  assert property (@(posedge clk) disable iff (rst)
      yield_fire |-> ahead_valid == 3'b000 && outstanding == 2'd0);

endmodule

module bln_tx_format_checker (
    input logic        clk,
    input logic        rst,
    input logic        pick_data,
    input logic        pick_retx,
    input logic        pick_control,
    input logic        hdr_ready,
    input logic        desc_ready,
    input logic [15:0] tag,
    input logic        data_valid,
    input logic        retx_valid,
    input logic        creq_valid,
    input logic [ 3:0] gap_count,
    input logic [ 3:0] cfg_data_gap
);

  a_one_pick :
  assert property (@(posedge clk) disable iff (rst) $onehot0({pick_data, pick_retx, pick_control}));
  a_pick_has_room :
  assert property (@(posedge clk) disable iff (rst) pick_data |-> hdr_ready && desc_ready && data_valid);
  a_retx_has_room :
  assert property (@(posedge clk) disable iff (rst) pick_retx |-> hdr_ready && desc_ready && retx_valid);

  // control goes ahead of retransmissions, and both yield to data after cfg_data_gap in a row
  a_control_before_retx :
  assert property (@(posedge clk) disable iff (rst) pick_retx |-> !creq_valid);
  a_data_share :
  assert property (@(posedge clk) disable iff (rst)
      data_valid && hdr_ready && desc_ready && gap_count >= cfg_data_gap |-> pick_data);
  a_control_has_room :
  assert property (@(posedge clk) disable iff (rst) pick_control |-> hdr_ready);

  // a full descriptor queue holds back only payload headers
  a_control_past_full_desc :
  assert property (@(posedge clk) disable iff (rst) creq_valid && !desc_ready && hdr_ready |-> pick_control);
  a_tag_steps :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> tag == $past(
      tag
  ) + ($past(
      pick_data || pick_retx
  ) ? 16'd1 : 16'd0));

endmodule

bind bln_tx_scheduler bln_tx_scheduler_checker u_checker (
    .clk                  (clk),
    .rst                  (rst),
    .init_done            (init_done),
    .s_creq_valid         (s_creq_valid),
    .s_creq_ready         (s_creq_ready),
    .s_creq_data          (s_creq_data),
    .s_note_valid         (s_note_valid),
    .s_note_ready         (s_note_ready),
    .s_note_data          (s_note_data),
    .s_sres_valid         (s_sres_valid),
    .s_sres_ready         (s_sres_ready),
    .s_sres_data          (s_sres_data),
    .s_rtx_valid          (s_rtx_valid),
    .s_rtx_ready          (s_rtx_ready),
    .s_rtx_data           (s_rtx_data),
    .m_sop_valid          (m_sop_valid),
    .m_sop_ready          (m_sop_ready),
    .m_sop_data           (m_sop_data),
    .m_axis_tx_hdr_tdata  (m_axis_tx_hdr_tdata),
    .m_axis_tx_hdr_tuser  (m_axis_tx_hdr_tuser),
    .m_axis_tx_hdr_tvalid (m_axis_tx_hdr_tvalid),
    .m_axis_tx_hdr_tready (m_axis_tx_hdr_tready),
    .m_axis_tx_desc_tdata (m_axis_tx_desc_tdata),
    .m_axis_tx_desc_tvalid(m_axis_tx_desc_tvalid),
    .m_axis_tx_desc_tready(m_axis_tx_desc_tready),
    .heap_op_fire         (heap_op_fire),
    .heap_ready           (heap_ready),
    .heap_op_code         (heap_op_code),
    .heap_result_valid    (heap_result_valid),
    .outstanding          (outstanding_reg),
    .ahead_valid          (ahead_valid_reg),
    .cur_valid            (cur_valid_reg),
    .cur_wait             (cur_wait_reg),
    .entries              (entries_reg),
    .sends_out            (sends_out_reg),
    .send_issue           (send_issue),
    .sres_fire            (sres_fire),
    .ahead_stale          (ahead_stale_reg),
    .pending_stale        (pending_stale_reg),
    .cur_stale            (beaten_reg),
    .yield_fire           (yield_fire)
);

bind bln_tx_format bln_tx_format_checker u_checker (
    .clk         (clk),
    .rst         (rst),
    .pick_data   (pick_data),
    .pick_retx   (pick_retx),
    .pick_control(pick_control),
    .hdr_ready   (hdr_ready),
    .desc_ready  (desc_ready),
    .tag         (tag_reg),
    .data_valid  (data_valid),
    .retx_valid  (retx_valid),
    .creq_valid  (s_creq_valid),
    .gap_count   (gap_count_reg),
    .cfg_data_gap(cfg_data_gap)
);

module bln_tx_scheduler_cover (
    input logic                  clk,
    input logic                  rst,
    input logic [`BLN_HDR_W-1:0] m_axis_tx_hdr_tdata,
    input logic                  m_axis_tx_hdr_tvalid,
    input logic                  m_axis_tx_hdr_tready
);

  wire [3:0] packet_type = m_axis_tx_hdr_tdata[`BLN_HDR_TYPE];
  wire [7:0] code = m_axis_tx_hdr_tdata[`BLN_HDR_CODE];
  wire probe = m_axis_tx_hdr_tdata[`BLN_HDR_FLAG_PROBE];
  wire retransmit = m_axis_tx_hdr_tdata[`BLN_HDR_FLAG_RETRANSMIT];
  wire receiver = m_axis_tx_hdr_tdata[`BLN_HDR_FLAG_RECEIVER];
  wire sent = m_axis_tx_hdr_tvalid && m_axis_tx_hdr_tready;

  // sent packets by type and code
  wire is_data = sent && packet_type == `BLN_TYPE_DATA;
  wire is_ack = sent && packet_type == `BLN_TYPE_ACK;
  wire is_busy = sent && packet_type == `BLN_TYPE_BUSY;

  c_tx_data :
  cover property (@(posedge clk) disable iff (rst) is_data && !probe);
  c_tx_probe :
  cover property (@(posedge clk) disable iff (rst) is_data && probe);
  c_tx_grant :
  cover property (@(posedge clk) disable iff (rst) sent && packet_type == `BLN_TYPE_GRANT);
  c_tx_resend :
  cover property (@(posedge clk) disable iff (rst) sent && packet_type == `BLN_TYPE_RESEND);
  c_tx_ack_ok :
  cover property (@(posedge clk) disable iff (rst) is_ack && code == `BLN_ACK_OK);
  c_tx_ack_aborted_sender :
  cover property (@(posedge clk) disable iff (rst) is_ack && code == `BLN_ACK_ABORTED && !receiver);
  c_tx_ack_aborted_receiver :
  cover property (@(posedge clk) disable iff (rst) is_ack && code == `BLN_ACK_ABORTED && receiver);
  c_tx_ack_unknown_sender :
  cover property (@(posedge clk) disable iff (rst) is_ack && code == `BLN_ACK_UNKNOWN && !receiver);
  c_tx_ack_unknown_receiver :
  cover property (@(posedge clk) disable iff (rst) is_ack && code == `BLN_ACK_UNKNOWN && receiver);
  c_tx_busy_no_room :
  cover property (@(posedge clk) disable iff (rst) is_busy && code == `BLN_BUSY_NO_ROOM);
  c_tx_busy_window :
  cover property (@(posedge clk) disable iff (rst) is_busy && code == `BLN_BUSY_WINDOW);
  c_tx_busy_waiting :
  cover property (@(posedge clk) disable iff (rst) is_busy && code == `BLN_BUSY_WAITING);
  c_tx_busy_not_sent :
  cover property (@(posedge clk) disable iff (rst) is_busy && code == `BLN_BUSY_NOT_SENT);

  // a message restarted from offset 0 after a refusal and its backoff
  c_timer_backoff :
  cover property (@(posedge clk) disable iff (rst)
      is_data && !probe && !retransmit && m_axis_tx_hdr_tdata[`BLN_HDR_OFFSET] == 32'd0 &&
      m_axis_tx_hdr_tdata[`BLN_HDR_ATTEMPT] != 8'd0);

endmodule

bind bln_tx_scheduler bln_tx_scheduler_cover u_tx_scheduler_cover (
    .clk                 (clk),
    .rst                 (rst),
    .m_axis_tx_hdr_tdata (m_axis_tx_hdr_tdata),
    .m_axis_tx_hdr_tvalid(m_axis_tx_hdr_tvalid),
    .m_axis_tx_hdr_tready(m_axis_tx_hdr_tready)
);
