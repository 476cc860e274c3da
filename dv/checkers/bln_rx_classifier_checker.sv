`include "bln_defs.vh"

module bln_rx_classifier_checker (
    input logic                   clk,
    input logic                   rst,
    input logic                   cfg_enable,
    input logic                   s_axis_rx_hdr_tvalid,
    input logic                   s_axis_rx_hdr_tready,
    input logic [ `BLN_HDR_W-1:0] s_axis_rx_hdr_tdata,
    input logic                   s_rel_valid,
    input logic                   s_rel_ready,
    input logic [ `BLN_REL_W-1:0] s_rel_data,
    input logic                   m_iop_valid,
    input logic                   m_iop_ready,
    input logic [ `BLN_IOP_W-1:0] m_iop_data,
    input logic                   m_pctl_valid,
    input logic                   m_pctl_ready,
    input logic [`BLN_PCTL_W-1:0] m_pctl_data,
    input logic                   m_creq_valid,
    input logic                   m_creq_ready,
    input logic [`BLN_CREQ_W-1:0] m_creq_data,
    input logic                   m_rxd_valid,
    input logic                   m_rxd_ready,
    input logic [ `BLN_RXD_W-1:0] m_rxd_data,
    input logic                   m_cpl_valid,
    input logic                   m_cpl_ready,
    input logic [ `BLN_CPL_W-1:0] m_cpl_data,
    input logic                   init_done,
    input logic                   busy,
    input logic [           10:0] live_count,
    input logic [`BLN_MALF_N-1:0] ev_malformed,
    input logic [            4:1] valid_reg,
    input logic                   peer_writer,
    input logic                   seen_writer,
    input logic [`BLN_POSTED_COUNT_W-1:0] row_held_next,
    input logic [`BLN_POSTED_COUNT_W-1:0] word_held_next,
    input logic [4*`BLN_POSTED_COUNT_W-1:0] way_held_next,
    input logic [            2:0] peer_writers_next,
    input logic [            2:0] lookup_writers_next,
    input logic                   peer_write_counted,
    input logic [            2:0] headers_in_flight,
    input logic [            4:0] push,
    input logic [            4:0] room,
    input logic [            4:0] cpl_count,
    input logic                   cpl_push_now,
    input logic                   cpl_room,
    input logic                   cpl_decided,
    input logic                   cpl_dropped,
    input logic                   decide_alloc,
    input logic                   free_avail,
    input logic                   hit,
    input logic                   release_done,
    input logic [           31:0] row_full,
    input logic [           31:0] row_current,
    input logic [            4:0] row_base_index
);

  // inputs held until taken
  a_rx_hdr_stable :
  assume property (@(posedge clk) disable iff (rst)
      s_axis_rx_hdr_tvalid && !s_axis_rx_hdr_tready |=> s_axis_rx_hdr_tvalid && $stable(
      s_axis_rx_hdr_tdata
  ));
  a_rel_stable :
  assume property (@(posedge clk) disable iff (rst) s_rel_valid && !s_rel_ready |=> s_rel_valid && $stable(s_rel_data));

  // outputs held until taken
  a_iop_stable :
  assert property (@(posedge clk) disable iff (rst) m_iop_valid && !m_iop_ready |=> m_iop_valid && $stable(m_iop_data));
  a_pctl_stable :
  assert property (@(posedge clk) disable iff (rst) m_pctl_valid && !m_pctl_ready |=> m_pctl_valid && $stable(
      m_pctl_data
  ));
  a_creq_stable :
  assert property (@(posedge clk) disable iff (rst) m_creq_valid && !m_creq_ready |=> m_creq_valid && $stable(
      m_creq_data
  ));
  a_rxd_stable :
  assert property (@(posedge clk) disable iff (rst) m_rxd_valid && !m_rxd_ready |=> m_rxd_valid && $stable(m_rxd_data));
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (rst) m_cpl_valid && !m_cpl_ready |=> m_cpl_valid && $stable(m_cpl_data));

  // nothing accepted before init or while disabled
  a_no_header_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !s_axis_rx_hdr_tready && !s_rel_ready);
  a_no_header_disabled :
  assert property (@(posedge clk) disable iff (rst) !cfg_enable |-> !s_axis_rx_hdr_tready);
  a_init_stays_done :
  assert property (@(posedge clk) disable iff (rst) init_done |=> init_done);

  // admission keeps the other output queues from refusing a push
  a_push_never_refused :
  assert property (@(posedge clk) disable iff (rst) (push[4:1] & ~room[4:1]) == 4'd0);
  a_flight_bound :
  assert property (@(posedge clk) disable iff (rst) headers_in_flight <= 3'd4);

  // completions are not booked at admission, the decision checks their room
  a_cpl_push_finds_room :
  assert property (@(posedge clk) disable iff (rst) push[0] |-> room[0]);
  a_cpl_room_booked :
  assert property (@(posedge clk) disable iff (rst) cpl_room |-> 6'(cpl_count) + 6'(cpl_push_now) < 6'd16);
  a_cpl_only_with_room :
  assert property (@(posedge clk) disable iff (rst) cpl_decided |-> cpl_room);
  c_cpl_single_dropped :
  cover property (@(posedge clk) disable iff (rst) cpl_dropped);

  // every write buffer has room for the writes of all operations admitted
  a_row_buffer_room :
  assert property (@(posedge clk) disable iff (rst) row_held_next + peer_writers_next <= `BLN_POSTED_ENTRIES);
  a_word_buffer_room :
  assert property (@(posedge clk) disable iff (rst) word_held_next + peer_writers_next <= `BLN_POSTED_ENTRIES);
  a_peer_write_counted :
  assert property (@(posedge clk) disable iff (rst) peer_writer || seen_writer |-> peer_write_counted);
  generate
    for (genvar way = 0; way < 4; way++) begin : g_way_room
      a_way_buffer_room :
      assert property (@(posedge clk) disable iff (rst)
          way_held_next[way*`BLN_POSTED_COUNT_W+:`BLN_POSTED_COUNT_W] + lookup_writers_next <= `BLN_POSTED_ENTRIES);
    end
  endgenerate
  a_seen_with_row :
  assert property (@(posedge clk) disable iff (rst) seen_writer |-> peer_writer);

  // peer rows as written
  a_base_word_open :
  assert property (@(posedge clk) disable iff (rst) peer_writer |-> !row_full[row_base_index]);
  a_full_words_current :
  assert property (@(posedge clk) disable iff (rst) peer_writer |-> (row_full & ~row_current) == 32'd0);

  // allocation
  a_alloc_has_slot :
  assert property (@(posedge clk) disable iff (rst) decide_alloc |-> free_avail && !hit);
  a_live_bound :
  assert property (@(posedge clk) disable iff (rst) live_count <= 11'd1024);
  a_live_step :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> live_count == $past(
      live_count
  ) + ($past(
      decide_alloc
  ) ? 1 : 0) - ($past(
      release_done
  ) ? 1 : 0));

  // counters
  a_one_malformed_reason :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ev_malformed));

  // idle means empty
  a_busy_when_in_flight :
  assert property (@(posedge clk) disable iff (rst) (|valid_reg) |-> busy);

  // header ready from a flop decided after init
  a_hdr_ready_after_init :
  assert property (@(posedge clk) disable iff (rst) s_axis_rx_hdr_tready |-> $past(init_done));
  a_hdr_taken_busy :
  assert property (@(posedge clk) disable iff (rst) s_axis_rx_hdr_tvalid && s_axis_rx_hdr_tready |=> busy);

endmodule

bind bln_rx_classifier bln_rx_classifier_checker u_rx_classifier_checker (
    .clk(clk),
    .rst(rst),
    .cfg_enable(cfg_enable),
    .s_axis_rx_hdr_tvalid(s_axis_rx_hdr_tvalid),
    .s_axis_rx_hdr_tready(s_axis_rx_hdr_tready),
    .s_axis_rx_hdr_tdata(s_axis_rx_hdr_tdata),
    .s_rel_valid(s_rel_valid),
    .s_rel_ready(s_rel_ready),
    .s_rel_data(s_rel_data),
    .m_iop_valid(m_iop_valid),
    .m_iop_ready(m_iop_ready),
    .m_iop_data(m_iop_data),
    .m_pctl_valid(m_pctl_valid),
    .m_pctl_ready(m_pctl_ready),
    .m_pctl_data(m_pctl_data),
    .m_creq_valid(m_creq_valid),
    .m_creq_ready(m_creq_ready),
    .m_creq_data(m_creq_data),
    .m_rxd_valid(m_rxd_valid),
    .m_rxd_ready(m_rxd_ready),
    .m_rxd_data(m_rxd_data),
    .m_cpl_valid(m_cpl_valid),
    .m_cpl_ready(m_cpl_ready),
    .m_cpl_data(m_cpl_data),
    .init_done(init_done),
    .busy(busy),
    .live_count(live_count),
    .ev_malformed(ev_malformed),
    .valid_reg(valid_reg),
    .peer_writer(u_peer.s4_row_write_reg),
    .seen_writer(u_peer.s4_word_write_reg),
    .row_held_next(row_held_next),
    .word_held_next(word_held_next),
    .way_held_next(way_held_next),
    .peer_writers_next(peer_writers_next),
    .lookup_writers_next(lookup_writers_next),
    .peer_write_counted(valid_reg[4] && peer_op_reg[4]),
    .headers_in_flight(headers_in_flight),
    .push({u_output.iop_push, u_output.pctl_push, u_output.creq_push, u_output.rxd_push, u_output.cpl_push}),
    .room({u_output.iop_room, u_output.pctl_room, u_output.creq_room, u_output.rxd_room, u_output.cpl_room}),
    .cpl_count(cpl_count),
    .cpl_push_now(cpl_push_now),
    .cpl_room(cpl_room_reg),
    .cpl_decided(valid_reg[3] && d_cpl),
    .cpl_dropped(valid_reg[3] && d_ev_data_dropped),
    .decide_alloc(decide_alloc),
    .free_avail(free_avail),
    .hit(hit3),
    .release_done(release_done),
    .row_full(u_peer.s4_row_reg[63:32]),
    .row_current(u_peer.s4_row_reg[31:0]),
    .row_base_index(u_peer.s4_row_reg[84:80])
);

module bln_free_list_checker #(
    parameter OFFER_LIMIT = 3
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   init_done,
    input logic                   pop,
    input logic                   avail,
    input logic [`BLN_SLOT_W-1:0] slot,
    input logic                   push,
    input logic [`BLN_SLOT_W-1:0] push_slot
);

  localparam SLOTS = `BLN_N_SLOTS;

  // slots the list owes, all of them after reset
  logic [SLOTS-1:0] free_reg;
  logic [      2:0] wait_reg;

  wire              handout = pop && avail;
  wire  [SLOTS-1:0] pushed = push ? (SLOTS'(1) << push_slot) : '0;
  wire  [SLOTS-1:0] taken = handout ? (SLOTS'(1) << slot) : '0;
  wire  [SLOTS-1:0] free_now = free_reg | pushed;
  wire              waiting = init_done && (free_reg != '0) && !avail;

  always_ff @(posedge clk) begin
    if (rst) begin
      free_reg <= '1;
      wait_reg <= '0;
    end else begin
      free_reg <= free_now & ~taken;
      wait_reg <= waiting ? wait_reg + 3'd1 : 3'd0;
    end
  end

  // nothing lost or handed out twice
  a_free_release_owned :
  assert property (@(posedge clk) disable iff (rst) push |-> !free_reg[push_slot]);
  a_free_handout_owed :
  assert property (@(posedge clk) disable iff (rst) handout |-> free_now[slot]);
  a_free_offer_bound :
  assert property (@(posedge clk) disable iff (rst) wait_reg < OFFER_LIMIT);

endmodule

bind bln_free_list bln_free_list_checker u_free_list_checker (
    .clk      (clk),
    .rst      (rst),
    .init_done(init_done),
    .pop      (pop),
    .avail    (avail),
    .slot     (slot),
    .push     (push),
    .push_slot(push_slot)
);

module bln_rx_classifier_cover (
    input logic                   clk,
    input logic                   rst,
    input logic                   lookup,
    input logic                   hit,
    input logic [ `BLN_LOC_W-1:0] hit_loc,
    input logic [            3:0] occupied,
    input logic [`BLN_MALF_N-1:0] malformed
);

  // test plan cover points of the lookup
  c_lookup_bank0 :
  cover property (@(posedge clk) disable iff (rst)
      lookup && hit && !hit_loc[`BLN_LOC_CAM] && !hit_loc[`BLN_LOC_BANK]);
  c_lookup_bank1 :
  cover property (@(posedge clk) disable iff (rst)
      lookup && hit && !hit_loc[`BLN_LOC_CAM] && hit_loc[`BLN_LOC_BANK]);
  c_lookup_cam :
  cover property (@(posedge clk) disable iff (rst) lookup && hit && hit_loc[`BLN_LOC_CAM]);
  c_lookup_ways_full :
  cover property (@(posedge clk) disable iff (rst) lookup && !hit && occupied == 4'hf);

  // malformed reasons
  c_malformed_version :
  cover property (@(posedge clk) disable iff (rst) malformed[`BLN_MALF_VERSION]);
  c_malformed_type :
  cover property (@(posedge clk) disable iff (rst) malformed[`BLN_MALF_TYPE]);
  c_malformed_endpoint :
  cover property (@(posedge clk) disable iff (rst) malformed[`BLN_MALF_ENDPOINT]);
  c_malformed_msg_len :
  cover property (@(posedge clk) disable iff (rst) malformed[`BLN_MALF_MSG_LEN]);
  c_malformed_offset :
  cover property (@(posedge clk) disable iff (rst) malformed[`BLN_MALF_OFFSET]);
  c_malformed_payload_len :
  cover property (@(posedge clk) disable iff (rst) malformed[`BLN_MALF_PAYLOAD_LEN]);
  c_malformed_grant :
  cover property (@(posedge clk) disable iff (rst) malformed[`BLN_MALF_GRANT]);
  c_malformed_range :
  cover property (@(posedge clk) disable iff (rst) malformed[`BLN_MALF_RANGE]);
  c_malformed_flags :
  cover property (@(posedge clk) disable iff (rst) malformed[`BLN_MALF_FLAGS]);
  c_malformed_code :
  cover property (@(posedge clk) disable iff (rst) malformed[`BLN_MALF_CODE]);

endmodule

bind bln_rx_classifier bln_rx_classifier_cover u_rx_classifier_cover (
    .clk      (clk),
    .rst      (rst),
    .lookup   (lookup_valid[3]),
    .hit      (hit3),
    .hit_loc  (hit_loc3),
    .occupied (occupied3),
    .malformed(ev_malformed)
);

module bln_rx_decide_cover #(
    parameter CAM_ENTRIES = 16
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   valid,
    input logic                   is_release,
    input logic                   single,
    input logic                   malformed,
    input logic [          255:0] header,
    input logic                   behind,
    input logic                   in_window,
    input logic                   seen,
    input logic                   timeout,
    input logic                   in_window_after_skip,
    input logic                   hit,
    input logic [            3:0] occupied,
    input logic [CAM_ENTRIES-1:0] cam_valid,
    input logic                   lookup_writer,
    input logic                   writer_insert,
    input logic                   writer_cam,
    input logic [            3:0] writer_cam_index,
    input logic                   d_window,
    input logic                   d_creq,
    input logic [            3:0] d_creq_type,
    input logic [            7:0] d_creq_code
);

  wire [3:0] packet_type = header[`BLN_HDR_TYPE];
  wire [7:0] code = header[`BLN_HDR_CODE];
  wire probe = header[`BLN_HDR_FLAG_PROBE];
  wire receiver = header[`BLN_HDR_FLAG_RECEIVER];
  wire header_taken = valid && !is_release && !malformed;

  // received packets by type and code
  wire is_data = header_taken && packet_type == `BLN_TYPE_DATA;
  wire is_ack = header_taken && packet_type == `BLN_TYPE_ACK;
  wire is_busy = header_taken && packet_type == `BLN_TYPE_BUSY;

  c_rx_data :
  cover property (@(posedge clk) disable iff (rst) is_data && !probe);
  c_rx_probe :
  cover property (@(posedge clk) disable iff (rst) is_data && probe);
  c_rx_grant :
  cover property (@(posedge clk) disable iff (rst) header_taken && packet_type == `BLN_TYPE_GRANT);
  c_rx_resend :
  cover property (@(posedge clk) disable iff (rst) header_taken && packet_type == `BLN_TYPE_RESEND);
  c_rx_ack_ok :
  cover property (@(posedge clk) disable iff (rst) is_ack && code == `BLN_ACK_OK);
  c_rx_ack_aborted_sender :
  cover property (@(posedge clk) disable iff (rst) is_ack && code == `BLN_ACK_ABORTED && !receiver);
  c_rx_ack_aborted_receiver :
  cover property (@(posedge clk) disable iff (rst) is_ack && code == `BLN_ACK_ABORTED && receiver);
  c_rx_ack_unknown_sender :
  cover property (@(posedge clk) disable iff (rst) is_ack && code == `BLN_ACK_UNKNOWN && !receiver);
  c_rx_ack_unknown_receiver :
  cover property (@(posedge clk) disable iff (rst) is_ack && code == `BLN_ACK_UNKNOWN && receiver);
  c_rx_busy_no_room :
  cover property (@(posedge clk) disable iff (rst) is_busy && code == `BLN_BUSY_NO_ROOM);
  c_rx_busy_window :
  cover property (@(posedge clk) disable iff (rst) is_busy && code == `BLN_BUSY_WINDOW);
  c_rx_busy_waiting :
  cover property (@(posedge clk) disable iff (rst) is_busy && code == `BLN_BUSY_WAITING);
  c_rx_busy_not_sent :
  cover property (@(posedge clk) disable iff (rst) is_busy && code == `BLN_BUSY_NOT_SENT);

  // window cases
  wire window = valid && !is_release && d_window;
  wire past = window && !behind && !in_window;

  c_window_in :
  cover property (@(posedge clk) disable iff (rst) window && in_window && !seen);
  c_window_seen :
  cover property (@(posedge clk) disable iff (rst) window && in_window && seen);
  c_window_behind :
  cover property (@(posedge clk) disable iff (rst) window && behind);
  c_window_past_no_timeout :
  cover property (@(posedge clk) disable iff (rst) past && !timeout);
  c_window_past_timeout :
  cover property (@(posedge clk) disable iff (rst) past && timeout);
  c_window_skip_lands :
  cover property (@(posedge clk) disable iff (rst) past && timeout && in_window_after_skip);

  // cam entries as the decision sees them, with the write of stage 4 applied
  logic [CAM_ENTRIES-1:0] cam_taken;
  always_comb begin
    cam_taken = cam_valid;
    if (lookup_writer && writer_cam) cam_taken[writer_cam_index] = writer_insert;
  end

  // allocation refused with both buckets and the cam full
  wire no_room = d_creq && d_creq_type == `BLN_TYPE_BUSY && d_creq_code == `BLN_BUSY_NO_ROOM;

  c_lookup_all_full :
  cover property (@(posedge clk) disable iff (rst)
      valid && !is_release && !single && !hit && no_room && occupied == 4'hf && (&cam_taken));

endmodule

// the decision unit has no clock, so the cover is bound to the classifier and reads the unit's ports
bind bln_rx_classifier bln_rx_decide_cover #(
    .CAM_ENTRIES(CAM_ENTRIES)
) u_rx_decide_cover (
    .clk                 (clk),
    .rst                 (rst),
    .valid               (u_decide.valid),
    .is_release          (u_decide.is_release),
    .single              (u_decide.single),
    .malformed           (u_decide.malformed),
    .header              (u_decide.header),
    .behind              (u_decide.behind),
    .in_window           (u_decide.in_window),
    .seen                (u_decide.seen),
    .timeout             (u_decide.timeout),
    .in_window_after_skip(u_decide.in_window_after_skip),
    .hit                 (u_decide.hit),
    .occupied            (u_decide.occupied),
    .cam_valid           (u_decide.cam_valid),
    .lookup_writer       (u_decide.lookup_writer),
    .writer_insert       (u_decide.writer_insert),
    .writer_cam          (u_decide.writer_cam),
    .writer_cam_index    (u_decide.writer_cam_index),
    .d_window            (u_decide.d_window),
    .d_creq              (u_decide.d_creq),
    .d_creq_type         (u_decide.d_creq_type),
    .d_creq_code         (u_decide.d_creq_code)
);

module bln_peer_window_cover (
    input logic        clk,
    input logic        rst,
    input logic        s2_valid,
    input logic [25:0] s2_word_number,
    input logic        s3_valid,
    input logic        s3_active,
    input logic        s3_behind,
    input logic        s3_in_window,
    input logic [25:0] base,
    input logic        row_write,
    input logic [ 5:0] step
);

  // word number of the header at stage 3
  logic [25:0] word_number_reg;
  always_ff @(posedge clk) if (s2_valid) word_number_reg <= s2_word_number;

  wire classified = s3_valid && s3_active;

  // behind the base yet numerically above it, or in the window below it
  c_window_wrap :
  cover property (@(posedge clk) disable iff (rst)
      classified && ((s3_behind && word_number_reg > base) || (s3_in_window && word_number_reg < base)));

  // the base moves over all 32 words at once
  c_window_move_all_words :
  cover property (@(posedge clk) disable iff (rst) row_write && step == 6'd32);

endmodule

// the base and the step are read inside the peer window, because no port carries them
bind bln_peer_window bln_peer_window_cover u_peer_window_cover (
    .clk           (clk),
    .rst           (rst),
    .s2_valid      (s2_valid),
    .s2_word_number(s2_word_number),
    .s3_valid      (s3_valid),
    .s3_active     (s3_active),
    .s3_behind     (s3_behind),
    .s3_in_window  (s3_in_window),
    .base          (base),
    .row_write     (s4_row_write_reg),
    .step          (s4_step_reg)
);

module bln_rx_probe_answer_checker (
    input logic                   clk,
    input logic                   rst,
    input logic                   m_creq_valid,
    input logic [`BLN_CREQ_W-1:0] m_creq_data
);

  wire resend = m_creq_valid && m_creq_data[`BLN_CREQ_TYPE] == `BLN_TYPE_RESEND;
  wire [31:0] offset = m_creq_data[`BLN_CREQ_OFFSET];
  wire [31:0] length = m_creq_data[`BLN_CREQ_LENGTH];
  wire [31:0] msg_len = m_creq_data[`BLN_CREQ_MSG_LEN];
  wire [7:0] code = m_creq_data[`BLN_CREQ_CODE];

  // the classifier's only RESEND is the stateless answer to a probe, the first packet
  a_probe_answer_first_packet :
  assert property (@(posedge clk) disable iff (rst)
      resend |-> offset == 0 && length == (msg_len < `BLN_MTU ? msg_len : `BLN_MTU) &&
      (code == `BLN_RESEND_UNSEEN || code == `BLN_RESEND_LOST));

endmodule

bind bln_rx_classifier bln_rx_probe_answer_checker u_probe_answer_checker (
    .clk         (clk),
    .rst         (rst),
    .m_creq_valid(m_creq_valid),
    .m_creq_data (m_creq_data)
);

module bln_peer_past_cover (
    input logic clk,
    input logic rst,
    input logic row_write,
    input logic own_reset,
    input logic row_past,
    input logic past,
    input logic past_base,
    input logic advance,
    input logic skip,
    input logic past_next
);

  // past bit of the peer row
  c_past_set :
  cover property (@(posedge clk) disable iff (rst) row_write && !advance && !past && past_base);
  c_past_clear_base_move :
  cover property (@(posedge clk) disable iff (rst) row_write && advance && !skip && past && !past_next);
  c_past_clear_newer_inc :
  cover property (@(posedge clk) disable iff (rst) row_write && own_reset && row_past && !past_next);
  c_past_set_by_skip :
  cover property (@(posedge clk) disable iff (rst) row_write && skip && past_next);

endmodule

bind bln_peer_window bln_peer_past_cover u_peer_past_cover (
    .clk      (clk),
    .rst      (rst),
    .row_write(row_write),
    .own_reset(own_reset),
    .row_past (row[PAST_LO]),
    .past     (past),
    .past_base(past_base),
    .advance  (advance),
    .skip     (s3_skip),
    .past_next(past_next)
);

module bln_rx_sender_ack_cover (
    input logic                  clk,
    input logic                  rst,
    input logic                  valid,
    input logic                  is_release,
    input logic                  malformed,
    input logic                  mismatch,
    input logic [         263:0] header,
    input logic [`BLN_INC_W-1:0] row_inc,
    input logic                  own_reset,
    input logic                  older,
    input logic                  behind,
    input logic                  in_window,
    input logic                  hit
);

  wire [3:0] packet_type = header[`BLN_HDR_TYPE];
  wire [7:0] code = header[`BLN_HDR_CODE];
  wire sender_ack = valid && !is_release && !malformed && !mismatch && packet_type == `BLN_TYPE_ACK &&
      !header[`BLN_HDR_FLAG_RECEIVER];
  wire abort = sender_ack && code == `BLN_ACK_ABORTED;
  wire unknown = sender_ack && code == `BLN_ACK_UNKNOWN;

  // sender ACK ABORTED against the peer row
  c_abort_newer_inc :
  cover property (@(posedge clk) disable iff (rst) abort && own_reset && row_inc != 0);
  c_abort_same_inc :
  cover property (@(posedge clk) disable iff (rst) abort && !own_reset && !older);
  c_abort_older_inc :
  cover property (@(posedge clk) disable iff (rst) abort && older);
  c_abort_in_window :
  cover property (@(posedge clk) disable iff (rst) abort && !older && in_window);
  c_abort_past_window :
  cover property (@(posedge clk) disable iff (rst) abort && !older && !behind && !in_window);
  c_abort_older_hit :
  cover property (@(posedge clk) disable iff (rst) abort && older && hit);

  // ACK UNKNOWN looked up under an echo incarnation that is not its own
  wire echo_other = header[`BLN_HDR_ECHO_INC] != header[`BLN_HDR_SRC_INC];

  c_unknown_echo_live :
  cover property (@(posedge clk) disable iff (rst) unknown && echo_other && hit);
  c_unknown_echo_none :
  cover property (@(posedge clk) disable iff (rst) unknown && echo_other && !hit);

endmodule

// the incarnation field of the peer row as the header at stage 3 finds it
bind bln_rx_classifier bln_rx_sender_ack_cover u_rx_sender_ack_cover (
    .clk       (clk),
    .rst       (rst),
    .valid     (valid_reg[3]),
    .is_release(release_reg[3]),
    .malformed (parse_malformed),
    .mismatch  (s3_mismatch_reg),
    .header    (hold3[263:0]),
    .row_inc   (u_peer.row[121:106]),
    .own_reset (u_peer.own_reset),
    .older     (s3_older),
    .behind    (s3_behind),
    .in_window (s3_in_window),
    .hit       (hit3)
);
