`include "bln_defs.vh"

module bln_outbound_table_checker (
    input logic         clk,
    input logic         rst,
    input logic         init_done,
    input logic         s_cmd_valid,
    input logic         s_cmd_ready,
    input logic [255:0] s_cmd_data,
    input logic         s_pctl_valid,
    input logic         s_pctl_ready,
    input logic [159:0] s_pctl_data,
    input logic         s_sop_valid,
    input logic         s_sop_ready,
    input logic [ 61:0] s_sop_data,
    input logic         m_cpl_valid,
    input logic         m_cpl_ready,
    input logic [255:0] m_cpl_data,
    input logic         m_creq_valid,
    input logic         m_creq_ready,
    input logic [213:0] m_creq_data,
    input logic         m_note_valid,
    input logic         m_note_ready,
    input logic [ 61:0] m_note_data,
    input logic         m_sres_valid,
    input logic         m_sres_ready,
    input logic [206:0] m_sres_data,
    input logic         m_rtx_valid,
    input logic         m_rtx_ready,
    input logic [206:0] m_rtx_data,
    input logic         m_tarm_valid,
    input logic         m_tarm_ready,
    input logic [  9:0] m_tarm_slot,
    input logic [ 15:0] m_tarm_deadline,
    input logic         s_texp_valid,
    input logic         s_texp_ready,
    input logic [  9:0] s_texp_slot,
    input logic         fl_pop_valid,
    input logic         heap_room,
    input logic         live_note_push,
    input logic         notify_push,
    input logic [  4:0] note_count,
    input logic         cpl_push,
    input logic [  3:0] cpl_count,
    input logic         creq_push,
    input logic [  3:0] creq_count,
    input logic         sres_push,
    input logic [  3:0] sres_count,
    input logic         tarm_push,
    input logic [  3:0] tarm_count,
    input logic         rtx_push,
    input logic [  2:0] rtx_count,
    input logic         resend_push,
    input logic [  5:0] resend_count,
    input logic [ 10:0] live_count,
    input logic         free_push,
    input logic         desc_read,
    input logic         desc_write,
    input logic         cookie_read,
    input logic         cookie_write
);

  // inputs held until taken
  a_cmd_held :
  assert property (@(posedge clk) disable iff (rst)
      s_cmd_valid && !s_cmd_ready |=> s_cmd_valid && $stable(
      s_cmd_data
  ));
  a_pctl_held :
  assert property (@(posedge clk) disable iff (rst)
      s_pctl_valid && !s_pctl_ready |=> s_pctl_valid && $stable(
      s_pctl_data
  ));
  a_sop_held :
  assert property (@(posedge clk) disable iff (rst)
      s_sop_valid && !s_sop_ready |=> s_sop_valid && $stable(
      s_sop_data
  ));
  a_texp_held :
  assert property (@(posedge clk) disable iff (rst)
      s_texp_valid && !s_texp_ready |=> s_texp_valid && $stable(
      s_texp_slot
  ));

  // outputs held until taken
  a_cpl_held :
  assert property (@(posedge clk) disable iff (rst)
      m_cpl_valid && !m_cpl_ready |=> m_cpl_valid && $stable(
      m_cpl_data
  ));
  a_creq_held :
  assert property (@(posedge clk) disable iff (rst)
      m_creq_valid && !m_creq_ready |=> m_creq_valid && $stable(
      m_creq_data
  ));
  a_note_held :
  assert property (@(posedge clk) disable iff (rst)
      m_note_valid && !m_note_ready |=> m_note_valid && $stable(
      m_note_data
  ));
  a_sres_held :
  assert property (@(posedge clk) disable iff (rst)
      m_sres_valid && !m_sres_ready |=> m_sres_valid && $stable(
      m_sres_data
  ));
  a_rtx_held :
  assert property (@(posedge clk) disable iff (rst)
      m_rtx_valid && !m_rtx_ready |=> m_rtx_valid && $stable(
      m_rtx_data
  ));
  a_tarm_held :
  assert property (@(posedge clk) disable iff (rst)
      m_tarm_valid && !m_tarm_ready |=> m_tarm_valid && $stable(
      {m_tarm_slot, m_tarm_deadline}
  ));

  // retransmission records carry a payload and are never void
  a_rtx_record :
  assert property (@(posedge clk) disable iff (rst)
      m_rtx_valid |-> !m_rtx_data[0] && !m_rtx_data[1] && m_rtx_data[134:122] != 13'd0 &&
      m_rtx_data[134:122] <= 13'd4096 && m_rtx_data[111:101] == 11'd0);

  // nothing accepted before init
  a_quiet_before_init :
  assert property (@(posedge clk) disable iff (rst)
      !init_done |-> !s_cmd_ready && !s_pctl_ready && !s_sop_ready && !s_texp_ready);
  a_cmd_has_slot :
  assert property (@(posedge clk) disable iff (rst) s_cmd_ready |-> fl_pop_valid && heap_room);

  // admitted operations never find an output queue full
  a_note_room :
  assert property (@(posedge clk) disable iff (rst)
      (live_note_push || notify_push) |-> note_count < 16);
  a_note_one_writer :
  assert property (@(posedge clk) disable iff (rst) !(live_note_push && notify_push));
  a_cpl_room :
  assert property (@(posedge clk) disable iff (rst) cpl_push |-> cpl_count < 8);
  a_creq_room :
  assert property (@(posedge clk) disable iff (rst) creq_push |-> creq_count < 8);
  a_sres_room :
  assert property (@(posedge clk) disable iff (rst) sres_push |-> sres_count < 8);
  a_tarm_room :
  assert property (@(posedge clk) disable iff (rst) tarm_push |-> tarm_count < 8);
  a_rtx_room :
  assert property (@(posedge clk) disable iff (rst) rtx_push |-> rtx_count < 4);
  a_resend_room :
  assert property (@(posedge clk) disable iff (rst) resend_push |-> resend_count < 16);
  a_resend_bound :
  assert property (@(posedge clk) disable iff (rst) resend_count <= 16);

  // shared RAM ports
  a_desc_port :
  assert property (@(posedge clk) disable iff (rst) !(desc_read && desc_write));
  a_cookie_port :
  assert property (@(posedge clk) disable iff (rst) !(cookie_read && cookie_write));

  // slot accounting
  a_live_bound :
  assert property (@(posedge clk) disable iff (rst) live_count <= 1024);
  a_free_needs_live :
  assert property (@(posedge clk) disable iff (rst) free_push |-> live_count != 0);

endmodule

module bln_outbound_live_checker (
    input logic         clk,
    input logic         rst,
    input logic [  3:0] in_flight_valid,
    input logic [  9:0] p1_slot,
    input logic [  9:0] p2_slot,
    input logic [  9:0] p3_slot,
    input logic [  9:0] p4_slot,
    input logic         state_read,
    input logic         state_we,
    input logic         counter_read,
    input logic         counter_we,
    input logic         hot_we,
    input logic         free_push,
    input logic         cpl_push,
    input logic         s_pctl_ready,
    input logic         s_sop_ready,
    input logic         s_texp_ready,
    input logic         retx_take,
    input logic         texp_ok,
    input logic [  1:0] timer_wait,
    input logic         creq_push,
    input logic [213:0] creq_data,
    input logic         tarm_push,
    input logic [ 15:0] tarm_deadline,
    input logic [ 15:0] now,
    input logic [ 15:0] cfg_backoff,
    input logic [ 15:0] cfg_probe_timeout,
    input logic         state_queue_push,
    input logic         state_queue_pop,
    input logic [  2:0] state_queue_count,
    input logic         counter_queue_push,
    input logic         counter_queue_pop,
    input logic [  2:0] counter_queue_count,
    input logic         state_write,
    input logic [173:0] state_wdata,
    input logic         resend_push,
    input logic [ 20:0] resend_end,
    input logic [ 20:0] sent
);

  // send history fields of the state row, in packets
  wire [8:0] older_sent = state_wdata[153:145];
  wire [8:0] newer_sent = state_wdata[162:154];
  wire [9:0] sent_packets = {1'b0, state_wdata[20:12]} + {9'd0, |state_wdata[11:0]};

  // one operation per slot between stage 1 and the stage-5 write
  a_slot_once :
  assert property (@(posedge clk) disable iff (rst)
      !(in_flight_valid[0] && in_flight_valid[1] && p1_slot == p2_slot) &&
      !(in_flight_valid[0] && in_flight_valid[2] && p1_slot == p3_slot) &&
      !(in_flight_valid[0] && in_flight_valid[3] && p1_slot == p4_slot) &&
      !(in_flight_valid[1] && in_flight_valid[2] && p2_slot == p3_slot) &&
      !(in_flight_valid[1] && in_flight_valid[3] && p2_slot == p4_slot) &&
      !(in_flight_valid[2] && in_flight_valid[3] && p3_slot == p4_slot));

  // read and write of a single-port RAM never meet
  a_state_port :
  assert property (@(posedge clk) disable iff (rst) !(state_read && state_we));
  a_counter_port :
  assert property (@(posedge clk) disable iff (rst) !(counter_read && counter_we));

  // deferred writes find a place, and a queue is only drained when it holds one
  a_state_queue_place :
  assert property (@(posedge clk) disable iff (rst)
      state_queue_push |-> state_queue_count < 3'd4 || state_queue_pop);
  a_state_queue_pop :
  assert property (@(posedge clk) disable iff (rst) state_queue_pop |-> state_queue_count != 3'd0);
  a_counter_queue_place :
  assert property (@(posedge clk) disable iff (rst)
      counter_queue_push |-> counter_queue_count < 3'd4 || counter_queue_pop);
  a_counter_queue_pop :
  assert property (@(posedge clk) disable iff (rst)
      counter_queue_pop |-> counter_queue_count != 3'd0);

  // one admission a cycle, and every freed slot completes
  a_one_admission :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {s_pctl_ready, s_sop_ready, s_texp_ready, retx_take}
  ));

  // an expiry passed over three times is taken next
  a_timer_share :
  assert property (@(posedge clk) disable iff (rst) texp_ok && timer_wait == 2'd3 |-> s_texp_ready);

  // a probe is a DATA header with no offset and no length, sent by the message's sender
  a_probe_shape :
  assert property (@(posedge clk) disable iff (rst)
      creq_push && creq_data[18] |-> creq_data[3:0] == 4'd1 && !creq_data[19] &&
      creq_data[157:126] == 32'd0 && creq_data[189:158] == 32'd0 && creq_data[11:4] == 8'd0);

  // only a probe carries an attempt, and only an ACK UNKNOWN an echo incarnation
  a_creq_attempt :
  assert property (@(posedge clk) disable iff (rst)
      creq_push && !creq_data[18] |-> creq_data[197:190] == 8'd0);
  a_creq_echo :
  assert property (@(posedge clk) disable iff (rst)
      creq_push && !(creq_data[3:0] == 4'd4 && creq_data[11:4] == 8'd2) |-> creq_data[213:198] == 16'd0);

  // no link is placed further ahead than either timeout
  a_link_ahead :
  assert property (@(posedge clk) disable iff (rst)
      tarm_push |-> (16'(tarm_deadline - now) <= cfg_backoff) ||
      (16'(tarm_deadline - now) <= cfg_probe_timeout) || (16'(tarm_deadline - now) >= 16'h8000));
  // the slot flop write is requested a cycle ahead of the release
  a_free_completes :
  assert property (@(posedge clk) disable iff (rst) free_push |-> cpl_push && $past(hot_we));

  // the settled offsets trail the sent offset, and nothing past the sent offset is retransmitted
  a_settled_order :
  assert property (@(posedge clk) disable iff (rst)
      state_write |-> older_sent <= newer_sent && {1'b0, newer_sent} <= sent_packets);
  a_resend_sent :
  assert property (@(posedge clk) disable iff (rst) resend_push |-> resend_end <= sent);

endmodule

module bln_outbound_free_list_checker (
    input logic        clk,
    input logic        rst,
    input logic        init_done,
    input logic        push,
    input logic        pop,
    input logic        pop_valid,
    input logic [10:0] stored
);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (rst) pop |-> pop_valid);
  a_no_push_in_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !push && !pop);
  a_stored_bound :
  assert property (@(posedge clk) disable iff (rst) stored <= 1024);

endmodule

bind bln_outbound_table bln_outbound_table_checker u_checker (
    .clk            (clk),
    .rst            (rst),
    .init_done      (init_done),
    .s_cmd_valid    (s_cmd_valid),
    .s_cmd_ready    (s_cmd_ready),
    .s_cmd_data     (s_cmd_data),
    .s_pctl_valid   (s_pctl_valid),
    .s_pctl_ready   (s_pctl_ready),
    .s_pctl_data    (s_pctl_data),
    .s_sop_valid    (s_sop_valid),
    .s_sop_ready    (s_sop_ready),
    .s_sop_data     (s_sop_data),
    .m_cpl_valid    (m_cpl_valid),
    .m_cpl_ready    (m_cpl_ready),
    .m_cpl_data     (m_cpl_data),
    .m_creq_valid   (m_creq_valid),
    .m_creq_ready   (m_creq_ready),
    .m_creq_data    (m_creq_data),
    .m_note_valid   (m_note_valid),
    .m_note_ready   (m_note_ready),
    .m_note_data    (m_note_data),
    .m_sres_valid   (m_sres_valid),
    .m_sres_ready   (m_sres_ready),
    .m_sres_data    (m_sres_data),
    .m_rtx_valid    (m_rtx_valid),
    .m_rtx_ready    (m_rtx_ready),
    .m_rtx_data     (m_rtx_data),
    .m_tarm_valid   (m_tarm_valid),
    .m_tarm_ready   (m_tarm_ready),
    .m_tarm_slot    (m_tarm_slot),
    .m_tarm_deadline(m_tarm_deadline),
    .s_texp_valid   (s_texp_valid),
    .s_texp_ready   (s_texp_ready),
    .s_texp_slot    (s_texp_slot),
    .fl_pop_valid   (fl_pop_valid),
    .heap_room      (heap_room),
    .live_note_push (live_note_push),
    .notify_push    (notify_push),
    .note_count     (note_count),
    .cpl_push       (cpl_push),
    .cpl_count      (cpl_count),
    .creq_push      (creq_push),
    .creq_count     (creq_count),
    .sres_push      (sres_push),
    .sres_count     (sres_count),
    .tarm_push      (tarm_push),
    .tarm_count     (tarm_count),
    .rtx_push       (rtx_push),
    .rtx_count      (rtx_count),
    .resend_push    (resend_push),
    .resend_count   (resend_count),
    .live_count     (live_count),
    .free_push      (free_push),
    .desc_read      (desc_read),
    .desc_write     (desc_write),
    .cookie_read    (cookie_read),
    .cookie_write   (cookie_write)
);

bind bln_outbound_live bln_outbound_live_checker u_checker (
    .clk                (clk),
    .rst                (rst),
    .in_flight_valid    (in_flight_valid),
    .p1_slot            (p1_slot_reg),
    .p2_slot            (p2_slot_reg),
    .p3_slot            (p3_slot_reg),
    .p4_slot            (p4_slot_reg),
    .state_read         (state_read),
    .state_we           (state_we),
    .counter_read       (counter_read),
    .counter_we         (counter_we),
    .hot_we             (hot_we),
    .free_push          (free_push),
    .cpl_push           (cpl_push),
    .s_pctl_ready       (s_pctl_ready),
    .s_sop_ready        (s_sop_ready),
    .s_texp_ready       (s_texp_ready),
    .retx_take          (retx_admit),
    .texp_ok            (texp_ok),
    .timer_wait         (timer_wait_reg),
    .creq_push          (creq_push),
    .creq_data          (creq_data),
    .tarm_push          (tarm_push),
    .tarm_deadline      (tarm_deadline),
    .now                (now),
    .cfg_backoff        (cfg_backoff),
    .cfg_probe_timeout  (cfg_probe_timeout),
    .state_queue_push   (state_queue_push),
    .state_queue_pop    (state_queue_pop),
    .state_queue_count  (state_queue_count_reg),
    .counter_queue_push (counter_queue_push),
    .counter_queue_pop  (counter_queue_pop),
    .counter_queue_count(counter_queue_count_reg),
    .state_write        (state_write),
    .state_wdata        (state_wdata),
    .resend_push        (resend_push),
    .resend_end         (resend_end),
    .sent               (p5_sent_reg)
);

bind bln_outbound_free_list bln_outbound_free_list_checker u_checker (
    .clk      (clk),
    .rst      (rst),
    .init_done(init_done),
    .push     (push),
    .pop      (pop),
    .pop_valid(pop_valid),
    .stored   (stored_reg)
);

module bln_outbound_free_list_ledger_checker #(
    parameter SLOT_W = 10,
    parameter OFFER_LIMIT = 3
) (
    input logic              clk,
    input logic              rst,
    input logic              init_done,
    input logic              pop_valid,
    input logic [SLOT_W-1:0] pop_slot,
    input logic              pop,
    input logic              push,
    input logic [SLOT_W-1:0] push_slot
);

  localparam SLOTS = 1 << SLOT_W;

  // slots the list owes, all of them after reset
  logic [SLOTS-1:0] free_reg;
  logic [      2:0] wait_reg;

  wire              handout = pop && pop_valid;
  wire  [SLOTS-1:0] pushed = push ? (SLOTS'(1) << push_slot) : '0;
  wire  [SLOTS-1:0] taken = handout ? (SLOTS'(1) << pop_slot) : '0;

  // a release takes the ram port, so only cycles without one count towards the bound
  wire              waiting = init_done && (free_reg != '0) && !pop_valid && !push;

  always_ff @(posedge clk) begin
    if (rst) begin
      free_reg <= '1;
      wait_reg <= '0;
    end else begin
      free_reg <= (free_reg | pushed) & ~taken;
      wait_reg <= waiting ? wait_reg + 3'd1 : 3'd0;
    end
  end

  // nothing lost or handed out twice
  a_free_release_owned :
  assert property (@(posedge clk) disable iff (rst) push |-> !free_reg[push_slot]);
  a_free_handout_owed :
  assert property (@(posedge clk) disable iff (rst) handout |-> free_reg[pop_slot]);
  a_free_offer_bound :
  assert property (@(posedge clk) disable iff (rst) wait_reg < OFFER_LIMIT);

endmodule

bind bln_outbound_free_list bln_outbound_free_list_ledger_checker #(
    .SLOT_W(SLOT_W)
) u_ledger_checker (
    .clk      (clk),
    .rst      (rst),
    .init_done(init_done),
    .pop_valid(pop_valid),
    .pop_slot (pop_slot),
    .pop      (pop),
    .push     (push),
    .push_slot(push_slot)
);

module bln_outbound_table_cover (
    input logic                   clk,
    input logic                   rst,
    input logic                   m_cpl_valid,
    input logic                   m_cpl_ready,
    input logic [ `BLN_CPL_W-1:0] m_cpl_data,
    input logic                   m_creq_valid,
    input logic                   m_creq_ready,
    input logic [`BLN_CREQ_W-1:0] m_creq_data
);

  // a RESEND answered for the range past the sent offset
  c_resend_not_sent :
  cover property (@(posedge clk) disable iff (rst)
      m_creq_valid && m_creq_ready && m_creq_data[`BLN_CREQ_TYPE] == `BLN_TYPE_BUSY &&
      m_creq_data[`BLN_CREQ_CODE] == `BLN_BUSY_NOT_SENT);

  // tx completion status, where the outbound table makes it
  wire completed = m_cpl_valid && m_cpl_ready;
  wire [7:0] status = m_cpl_data[`BLN_CPL_STATUS];

  c_cpl_tx_ok :
  cover property (@(posedge clk) disable iff (rst) completed && status == {4'd0, `BLN_ST_OK});
  c_cpl_tx_timeout :
  cover property (@(posedge clk) disable iff (rst) completed && status == {4'd0, `BLN_ST_TIMEOUT});
  c_cpl_tx_peer_aborted :
  cover property (@(posedge clk) disable iff (rst) completed && status == {4'd0, `BLN_ST_PEER_ABORTED});
  c_cpl_tx_peer_reset :
  cover property (@(posedge clk) disable iff (rst) completed && status == {4'd0, `BLN_ST_PEER_RESET});
  c_cpl_tx_no_room :
  cover property (@(posedge clk) disable iff (rst) completed && status == {4'd0, `BLN_ST_NO_ROOM});

  // PROBE_LIMIT probes without an answer end the message, and nothing else ends it with TIMEOUT
  c_timer_probe_limit :
  cover property (@(posedge clk) disable iff (rst) completed && status == {4'd0, `BLN_ST_TIMEOUT});

endmodule

bind bln_outbound_table bln_outbound_table_cover u_outbound_table_cover (
    .clk         (clk),
    .rst         (rst),
    .m_cpl_valid (m_cpl_valid),
    .m_cpl_ready (m_cpl_ready),
    .m_cpl_data  (m_cpl_data),
    .m_creq_valid(m_creq_valid),
    .m_creq_ready(m_creq_ready),
    .m_creq_data (m_creq_data)
);

module bln_outbound_resend_cover #(
    parameter DEPTH = 16
) (
    input logic       clk,
    input logic       rst,
    input logic [5:0] count
);

  c_resend_queue_full :
  cover property (@(posedge clk) disable iff (rst) count == DEPTH);

endmodule

bind bln_outbound_resend bln_outbound_resend_cover #(
    .DEPTH(DEPTH)
) u_outbound_resend_cover (
    .clk  (clk),
    .rst  (rst),
    .count(count)
);

module bln_outbound_live_cover (
    input logic                   clk,
    input logic                   rst,
    input logic                   creq_push,
    input logic [`BLN_CREQ_W-1:0] creq_data,
    input logic                   queued,
    input logic [           20:0] sent
);

  // a PROBE of a message that has credit and waits in the transmit heap
  c_timer_probe_held_back :
  cover property (@(posedge clk) disable iff (rst) creq_push && creq_data[`BLN_CREQ_FLAG_PROBE] && queued);

  // a RESEND range below the sent offset answered NOT_SENT, because its packets were sent too recently
  c_resend_clipped :
  cover property (@(posedge clk) disable iff (rst)
      creq_push && creq_data[`BLN_CREQ_TYPE] == `BLN_TYPE_BUSY &&
      creq_data[`BLN_CREQ_CODE] == `BLN_BUSY_NOT_SENT && creq_data[`BLN_CREQ_OFFSET] < {11'd0, sent});

endmodule

// whether the message waits in the transmit heap is kept only in the live lane's stage 5
bind bln_outbound_live bln_outbound_live_cover u_outbound_live_cover (
    .clk      (clk),
    .rst      (rst),
    .creq_push(creq_push),
    .creq_data(creq_data),
    .queued   (p5_queued_reg),
    .sent     (p5_sent_reg)
);

module bln_outbound_refusal_cover (
    input logic                      clk,
    input logic                      rst,
    input logic                      valid,
    input logic                      refusal,
    input logic                      slot_match,
    input logic                      attempt_ok,
    input logic                      backing_off,
    input logic                      taken,
    input logic                      window,
    input logic [`BLN_ATTEMPT_W-1:0] attempt,
    input logic [               7:0] busy_limit,
    input logic                      final_state
);

  // refusals that pass the slot check but are not taken
  c_refusal_stale_attempt :
  cover property (@(posedge clk) disable iff (rst) valid && refusal && slot_match && !attempt_ok && !backing_off);
  c_refusal_in_backoff :
  cover property (@(posedge clk) disable iff (rst) valid && refusal && slot_match && backing_off);

  // the attempt counts every refusal taken, so a WINDOW refusal taken at an attempt of BUSY_LIMIT or more
  // outside the final state is one beyond the limit
  c_refusal_window_past_limit :
  cover property (@(posedge clk) disable iff (rst) valid && taken && window && attempt >= busy_limit && !final_state);

endmodule

bind bln_outbound_live bln_outbound_refusal_cover u_outbound_refusal_cover (
    .clk        (clk),
    .rst        (rst),
    .valid      (p4_valid_reg),
    .refusal    (p4_op_reg == OP_REFUSED),
    .slot_match (p4_match_reg),
    .attempt_ok (p4_attempt_ok_reg),
    .backing_off(p4_backing_off),
    .taken      (p4_refused),
    .window     (p4_window_reg),
    .attempt    (p4_attempt_reg),
    .busy_limit (cfg_busy_limit),
    .final_state(p4_final_reg)
);

module bln_outbound_give_up_checker #(
    parameter SLOT_W = 10,
    parameter TIME_W = 16
) (
    input logic              clk,
    input logic              rst,
    input logic              valid,
    input logic              expiry,
    input logic [SLOT_W-1:0] slot,
    input logic              due,
    input logic              waiting,
    input logic              held,
    input logic              defer,
    input logic              give_up,
    input logic              slot_end,
    input logic              fresh_send,
    input logic              answered,
    input logic              free_push,
    input logic              cpl_push,
    input logic              send_probe,
    input logic              send_go,
    input logic              retx_op,
    input logic              rtx_push,
    input logic              answer_op,
    input logic              backing_off,
    input logic              deferred,
    input logic [TIME_W-1:0] now,
    input logic [TIME_W-1:0] take_tick,
    input logic [TIME_W-1:0] answer_tick,
    input logic [TIME_W-1:0] judged_age,
    input logic              judged_before,
    input logic [TIME_W-1:0] give_up_time
);

  localparam SLOTS = 1 << SLOT_W;
  localparam [TIME_W:0] SPAN_MAX = 1 << (TIME_W - 1);

  wire waits_out = waiting || held;

  // the limit's span after the answer tick, worked out here on its own
  wire [TIME_W:0] twice = {give_up_time, 1'b0};
  wire [TIME_W:0] span = deferred ? {1'b0, give_up_time} : (twice > SPAN_MAX) ? SPAN_MAX : twice;
  wire [TIME_W-1:0] age_now = now - answer_tick;
  wire [TIME_W-1:0] age_take = take_tick - answer_tick;
  wire past_now = !backing_off && ({1'b0, age_now} >= span);
  wire past_take = !age_take[TIME_W-1] && ({1'b0, age_take} >= span);
  wire judged_past = !judged_before && ({1'b0, judged_age} >= span);

  // a give-up of the slot put off for its packets since its last answer
  logic [SLOTS-1:0] deferred_reg;

  always_ff @(posedge clk) begin
    if (rst) deferred_reg <= '0;
    else if (fresh_send || answered) deferred_reg[slot] <= 1'b0;
    else if (defer) deferred_reg[slot] <= 1'b1;
  end

  // held packets put the give-up off once between answers, and the expiry then ends nothing
  a_one_deferral :
  assert property (@(posedge clk) disable iff (rst) defer |-> !deferred_reg[slot]);
  a_held_give_up_deferred :
  assert property (@(posedge clk) disable iff (rst)
      expiry && waits_out && give_up |-> deferred_reg[slot] || judged_past);
  a_deferral_no_completion :
  assert property (@(posedge clk) disable iff (rst) defer |=> !free_push && !cpl_push);
  c_held_deferral :
  cover property (@(posedge clk) disable iff (rst) defer);
  c_held_give_up_after_deferral :
  cover property (@(posedge clk) disable iff (rst) expiry && waits_out && give_up);

  // nothing is sent past the limit, and an expiry at the limit gives the message up
  a_no_probe_past_limit :
  assert property (@(posedge clk) disable iff (rst) expiry && send_probe |-> !past_now);
  a_no_data_past_limit :
  assert property (@(posedge clk) disable iff (rst) send_go |-> !past_now);
  a_no_retransmission_past_limit :
  assert property (@(posedge clk) disable iff (rst) valid && retx_op && past_now |=> !rtx_push);
  a_give_up_at_limit :
  assert property (@(posedge clk) disable iff (rst) expiry && judged_past |-> give_up);
  c_expiry_past_limit_held_back :
  cover property (@(posedge clk) disable iff (rst) expiry && past_now && !due && !send_probe);
  c_retransmission_past_limit :
  cover property (@(posedge clk) disable iff (rst) valid && retx_op && past_now);

  // an answer taken past the limit moves nothing
  a_late_answer_ignored :
  assert property (@(posedge clk) disable iff (rst) answer_op && past_take |-> !answered);
  c_late_answer :
  cover property (@(posedge clk) disable iff (rst) answer_op && past_take);

endmodule

// the probe expiry is internal to stage 4 of the live lane
bind bln_outbound_live bln_outbound_give_up_checker #(
    .SLOT_W(SLOT_W),
    .TIME_W(TIME_W)
) u_give_up_checker (
    .clk          (clk),
    .rst          (rst),
    .valid        (p4_valid_reg),
    .expiry       (p4_valid_reg && (p4_op_reg == OP_TIMER) && p4_match_reg && p4_probing && p4_due),
    .slot         (p4_slot_reg),
    .due          (p4_given_up),
    .waiting      (p4_transit_reg),
    .held         (p4_held_reg),
    .defer        (p4_valid_reg && p4_defer),
    .give_up      (p4_give_up),
    .slot_end     (hot_we && (hot_state_wdata == STATE_FREE)),
    .fresh_send   (p4_valid_reg && p4_go && p4_fresh_reg),
    .answered     (p4_valid_reg && (p4_answered || p4_unknown_taken || p4_refused)),
    .free_push    (free_push),
    .cpl_push     (cpl_push),
    .send_probe   (p4_send_probe),
    .send_go      (p4_valid_reg && p4_go && !p4_fresh_reg),
    .retx_op      (p4_op_reg == OP_RETX && p4_match_reg),
    .rtx_push     (rtx_push),
    .answer_op    (p4_valid_reg && p4_match_reg && (p4_answer_op || (p4_op_reg == OP_REFUSED))),
    .backing_off  (p4_backing_off),
    .deferred     (p4_deferred_reg),
    .now          (p4_now_reg),
    .take_tick    (p4_tick_reg),
    .answer_tick  (p4_answer_reg),
    .judged_age   (p4_judged_age_reg),
    .judged_before(p4_judged_before_reg),
    .give_up_time (cfg_give_up)
);

module bln_outbound_ended_checker #(
    parameter SLOT_W = 10
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    busy,
    input logic                    hot_we,
    input logic [             1:0] hot_state,
    input logic [             3:0] in_flight_valid,
    input logic [      SLOT_W-1:0] p1_slot,
    input logic [      SLOT_W-1:0] p2_slot,
    input logic [      SLOT_W-1:0] p3_slot,
    input logic [      SLOT_W-1:0] p4_slot,
    input logic                    p4_valid,
    input logic                    p4_ended,
    input logic                    p4_match,
    input logic                    p5_valid,
    input logic [      SLOT_W-1:0] p5_slot,
    input logic                    p5_expiry,
    input logic                    p5_match,
    input logic                    sres_push,
    input logic                    sres_void,
    input logic                    rtx_push,
    input logic                    creq_push,
    input logic [`BLN_CREQ_W-1:0] creq_data,
    input logic                    cpl_push,
    input logic                    free_push,
    input logic                    s_texp_valid,
    input logic [      SLOT_W-1:0] s_texp_slot,
    input logic                    texp_ok,
    input logic                    lane_open,
    input logic                    internal_room
);

  localparam SLOTS = 1 << SLOT_W;
  localparam [1:0] ENDED = 2'd3;
  localparam [1:0] FREE = 2'd0;

  // slot flop writes, seen again with their op in stage 5
  logic enter_reg;
  logic release_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      enter_reg   <= 1'b0;
      release_reg <= 1'b0;
    end else begin
      enter_reg   <= hot_we && (hot_state == ENDED);
      release_reg <= hot_we && (hot_state == FREE);
    end
  end

  // ended slots and the ACK ABORTED each still owes, kept from the outputs
  logic [SLOTS-1:0] ended_reg;
  logic [SLOTS-1:0] owed_reg;

  wire was_ended = ended_reg[p5_slot];
  wire abort_out = creq_push && (creq_data[`BLN_CREQ_TYPE] == `BLN_TYPE_ACK) &&
      (creq_data[`BLN_CREQ_CODE] == `BLN_ACK_ABORTED);
  wire probe_out = creq_push && creq_data[`BLN_CREQ_FLAG_PROBE];

  always_ff @(posedge clk) begin
    if (rst) begin
      ended_reg <= '0;
      owed_reg  <= '0;
    end else if (p5_valid) begin
      if (enter_reg) begin
        ended_reg[p5_slot] <= 1'b1;
        owed_reg[p5_slot]  <= p5_expiry && !abort_out;
      end else if (was_ended && release_reg) begin
        ended_reg[p5_slot] <= 1'b0;
        owed_reg[p5_slot]  <= 1'b0;
      end else if (was_ended && abort_out) begin
        owed_reg[p5_slot] <= 1'b0;
      end
    end
  end

  // an ended slot sends nothing, takes no answer, and sends its ACK ABORTED only when it owes one
  a_ended_no_data :
  assert property (@(posedge clk) disable iff (rst) p5_valid && was_ended && sres_push |-> sres_void);
  a_ended_no_retransmission :
  assert property (@(posedge clk) disable iff (rst) p5_valid && was_ended |-> !rtx_push);
  a_ended_no_probe :
  assert property (@(posedge clk) disable iff (rst) p5_valid && was_ended |-> !probe_out);
  a_ended_no_answer :
  assert property (@(posedge clk) disable iff (rst) p5_valid && was_ended |-> !p5_match);
  a_ended_abort_owed :
  assert property (@(posedge clk) disable iff (rst)
      p5_valid && was_ended && abort_out |-> owed_reg[p5_slot]);
  a_ended_flag :
  assert property (@(posedge clk) disable iff (rst) p4_valid |-> p4_ended == ended_reg[p4_slot]);
  a_ended_no_match :
  assert property (@(posedge clk) disable iff (rst) p4_valid && p4_ended |-> !p4_match);

  // every end completes once: either at once or when its ended slot is freed, and an ended slot
  // is freed only with its completion and once its ACK ABORTED has left
  a_end_once :
  assert property (@(posedge clk) disable iff (rst) p5_valid && enter_reg |-> !was_ended && !cpl_push);
  a_completion_frees :
  assert property (@(posedge clk) disable iff (rst) cpl_push |-> free_push);
  a_ended_free_owes_nothing :
  assert property (@(posedge clk) disable iff (rst)
      p5_valid && was_ended && release_reg |-> cpl_push && (!owed_reg[p5_slot] || abort_out));

  // an ended slot keeps the unit busy
  a_ended_busy :
  assert property (@(posedge clk) disable iff (rst) (|ended_reg) |-> busy);

  // an expiry waits only for the lane, its slot and the queues that feed internal units
  wire texp_taken = (in_flight_valid[0] && (p1_slot == s_texp_slot)) ||
      (in_flight_valid[1] && (p2_slot == s_texp_slot)) ||
      (in_flight_valid[2] && (p3_slot == s_texp_slot)) ||
      (in_flight_valid[3] && (p4_slot == s_texp_slot));
  a_expiry_not_refused :
  assert property (@(posedge clk) disable iff (rst)
      s_texp_valid && lane_open && !texp_taken && internal_room |-> texp_ok);

  c_ended_entered :
  cover property (@(posedge clk) disable iff (rst) p5_valid && enter_reg);
  c_ended_owes_abort :
  cover property (@(posedge clk) disable iff (rst) p5_valid && enter_reg && p5_expiry && !abort_out);
  c_ended_abort_sent :
  cover property (@(posedge clk) disable iff (rst) p5_valid && was_ended && abort_out && !release_reg);
  c_ended_abort_and_free :
  cover property (@(posedge clk) disable iff (rst) p5_valid && was_ended && abort_out && release_reg);
  c_ended_freed :
  cover property (@(posedge clk) disable iff (rst) p5_valid && was_ended && release_reg);

endmodule

bind bln_outbound_live bln_outbound_ended_checker #(
    .SLOT_W(SLOT_W)
) u_ended_checker (
    .clk            (clk),
    .rst            (rst),
    .busy           (busy),
    .hot_we         (hot_we),
    .hot_state      (hot_state_wdata),
    .in_flight_valid(in_flight_valid),
    .p1_slot        (p1_slot_reg),
    .p2_slot        (p2_slot_reg),
    .p3_slot        (p3_slot_reg),
    .p4_slot        (p4_slot_reg),
    .p4_valid       (p4_valid_reg),
    .p4_ended       (p4_ended_reg),
    .p4_match       (p4_match_reg),
    .p5_valid       (p5_valid_reg),
    .p5_slot        (p5_slot_reg),
    .p5_expiry      (p5_op_reg == OP_TIMER),
    .p5_match       (p5_match_reg),
    .sres_push      (sres_push),
    .sres_void      (sres_data[`BLN_SRES_VOID]),
    .rtx_push       (rtx_push),
    .creq_push      (creq_push),
    .creq_data      (creq_data),
    .cpl_push       (cpl_push),
    .free_push      (free_push),
    .s_texp_valid   (s_texp_valid),
    .s_texp_slot    (s_texp_slot),
    .texp_ok        (texp_ok),
    .lane_open      (lane_open),
    .internal_room  (state_queue_room && note_room && tarm_room)
);

module bln_outbound_transit_checker #(
    parameter DEPTH   = 16,
    parameter COUNT_W = 5
) (
    input logic               clk,
    input logic               rst,
    input logic               push,
    input logic               header_left,
    input logic               desc_left,
    input logic               header_waits,
    input logic               desc_waits,
    input logic [COUNT_W-1:0] count
);

  // a push always finds a place, and a leave always belongs to a packet pushed before
  a_transit_room :
  assert property (@(posedge clk) disable iff (rst) push |-> count < DEPTH);
  a_transit_bound :
  assert property (@(posedge clk) disable iff (rst) count <= DEPTH);
  a_header_left_known :
  assert property (@(posedge clk) disable iff (rst) header_left |-> header_waits);
  a_desc_left_known :
  assert property (@(posedge clk) disable iff (rst) desc_left |-> desc_waits);

  c_transit_full :
  cover property (@(posedge clk) disable iff (rst) count == DEPTH);

endmodule

bind bln_outbound_transit bln_outbound_transit_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_checker (
    .clk         (clk),
    .rst         (rst),
    .push        (push),
    .header_left (header_left),
    .desc_left   (desc_left),
    .header_waits(header_wait_reg[header_ptr_reg]),
    .desc_waits  (desc_wait_reg[desc_ptr_reg]),
    .count       (count_reg)
);

module bln_receive_age_checker #(
    parameter CLASSIFY_DEPTH   = 8,
    parameter CONTROL_DEPTH    = 18,
    parameter CLASSIFY_COUNT_W = 4,
    parameter CONTROL_COUNT_W  = 5
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        rx_taken,
    input logic                        rx_exit,
    input logic                        control_push,
    input logic                        lane_take,
    input logic [CLASSIFY_COUNT_W-1:0] classify_count,
    input logic [ CONTROL_COUNT_W-1:0] control_count
);

  // every header leaves the classifier after it was taken, and every control word reaches the
  // lane after it left the classifier
  a_exit_known :
  assert property (@(posedge clk) disable iff (rst) rx_exit |-> classify_count != 0);
  a_lane_take_known :
  assert property (@(posedge clk) disable iff (rst) lane_take |-> control_count != 0 || control_push);
  a_classify_room :
  assert property (@(posedge clk) disable iff (rst)
      rx_taken && !rx_exit |-> classify_count < CLASSIFY_DEPTH);
  a_control_room :
  assert property (@(posedge clk) disable iff (rst)
      control_push && !lane_take |-> control_count < CONTROL_DEPTH);

endmodule

bind bln_receive_age bln_receive_age_checker #(
    .CLASSIFY_DEPTH  (CLASSIFY_DEPTH),
    .CONTROL_DEPTH   (CONTROL_DEPTH),
    .CLASSIFY_COUNT_W(CLASSIFY_COUNT_W),
    .CONTROL_COUNT_W (CONTROL_COUNT_W)
) u_checker (
    .clk           (clk),
    .rst           (rst),
    .rx_taken      (rx_taken),
    .rx_exit       (rx_exit),
    .control_push  (control_push),
    .lane_take     (lane_take),
    .classify_count(classify_count_reg),
    .control_count (control_count_reg)
);

module bln_outbound_completion_checker (
    input logic clk,
    input logic rst,
    input logic hold_offered,
    input logic park_offered,
    input logic hold_in_transit,
    input logic park_in_transit,
    input logic hold_waits,
    input logic park_valid,
    input logic valid,
    input logic ready
);

  // a TX completion is never offered while a DATA packet or retransmission of its slot and
  // generation is still in the transmit path, and an offer stays until it is taken
  a_completion_after_descriptors :
  assert property (@(posedge clk) disable iff (rst)
      !(hold_offered && hold_in_transit) && !(park_offered && park_in_transit));
  a_one_offer :
  assert property (@(posedge clk) disable iff (rst) !(hold_offered && park_offered));
  a_offer_kept :
  assert property (@(posedge clk) disable iff (rst) valid && !ready |=> valid);
  c_completion_parked :
  cover property (@(posedge clk) disable iff (rst) park_valid && hold_offered);
  c_completion_held :
  cover property (@(posedge clk) disable iff (rst) hold_waits && park_valid);

endmodule

bind bln_outbound_table bln_outbound_completion_checker u_completion_checker (
    .clk            (clk),
    .rst            (rst),
    .hold_offered   (cpl_offer_hold),
    .park_offered   (cpl_offer_park),
    .hold_in_transit(cpl_in_transit),
    .park_in_transit(cpl_park_in_transit),
    .hold_waits     (cpl_hold_valid_reg && !cpl_hold_clear_reg),
    .park_valid     (cpl_park_valid_reg),
    .valid          (m_cpl_valid),
    .ready          (m_cpl_ready)
);
