`include "bln_defs.vh"

module bln_outbound_live #(
    parameter NOTE_DEPTH   = 16,
    parameter CPL_DEPTH    = 8,
    parameter CREQ_DEPTH   = 8,
    parameter SRES_DEPTH   = 8,
    parameter TARM_DEPTH   = 8,
    parameter RTX_DEPTH    = 4,
    parameter RESEND_DEPTH = 16,
    parameter DATA_TRANSIT_DEPTH = 16,
    parameter RETX_TRANSIT_DEPTH = 8,
    parameter PROBE_TRANSIT_DEPTH = 16
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      enable,
    input  wire [`BLN_MSG_LEN_W-1:0] cfg_unsched_bytes,
    input  wire [   `BLN_TIME_W-1:0] cfg_backoff,
    input  wire [               7:0] cfg_busy_limit,
    input  wire [   `BLN_TIME_W-1:0] cfg_probe_timeout,
    input  wire [   `BLN_TIME_W-1:0] cfg_short_timeout,
    input  wire [   `BLN_TIME_W-1:0] cfg_give_up,
    input  wire [   `BLN_TIME_W-1:0] now,
    input  wire [    `BLN_INC_W-1:0] cfg_incarnation,
    input  wire [   `BLN_TIME_W-1:0] rx_oldest,
    input  wire [   `BLN_TIME_W-1:0] pctl_tick,
    output wire                      init_done,
    input  wire                      s_pctl_valid,
    output wire                      s_pctl_ready,
    input  wire [   `BLN_PCTL_W-1:0] s_pctl_data,
    input  wire                      s_sop_valid,
    output wire                      s_sop_ready,
    input  wire [   `BLN_NOTE_W-1:0] s_sop_data,
    input  wire                      s_texp_valid,
    output wire                      s_texp_ready,
    input  wire [   `BLN_SLOT_W-1:0] s_texp_slot,
    input  wire                      retx_valid,
    output wire                      retx_take,
    input  wire [   `BLN_SLOT_W-1:0] retx_slot,
    input  wire [    `BLN_GEN_W-1:0] retx_gen,
    input  wire [               7:0] retx_msn_low,
    input  wire [`BLN_MSG_LEN_W-1:0] retx_offset,
    input  wire                      retx_urgent,
    output wire [               3:0] hot_candidate_valid,
    output wire [ 4*`BLN_SLOT_W-1:0] hot_candidate_slot,
    output wire [               3:0] hot_request,
    input  wire [               1:0] hot_state,
    input  wire [    `BLN_GEN_W-1:0] hot_gen,
    input  wire [               7:0] hot_msn_low,
    output wire                      hot_valid,
    output wire                      hot_we,
    output wire [   `BLN_SLOT_W-1:0] hot_slot,
    output wire [               1:0] hot_state_wdata,
    output wire [    `BLN_GEN_W-1:0] hot_gen_wdata,
    output wire [               7:0] hot_msn_low_wdata,
    output wire                      desc_read,
    output wire [   `BLN_SLOT_W-1:0] desc_addr,
    input  wire [             146:0] desc_rdata,
    output wire                      cookie_read,
    output wire [   `BLN_SLOT_W-1:0] cookie_addr,
    input  wire [              84:0] cookie_rdata,
    output wire                      free_push,
    output wire [   `BLN_SLOT_W-1:0] free_slot,
    input  wire [               5:0] note_count,
    input  wire [               5:0] cpl_count,
    input  wire [               5:0] creq_count,
    input  wire [               5:0] sres_count,
    input  wire [               5:0] tarm_count,
    input  wire [               5:0] rtx_count,
    input  wire [               5:0] resend_count,
    input  wire [               5:0] data_transit_count,
    input  wire [               5:0] retx_transit_count,
    input  wire [               5:0] probe_transit_count,
    output wire [   `BLN_SLOT_W-1:0] transit_lookup_slot,
    input  wire                      transit_held,
    output wire                      transit_mark,
    output wire [   `BLN_SLOT_W-1:0] transit_mark_slot,
    output wire                      intake_note_room,
    output wire                      note_push,
    output wire [   `BLN_NOTE_W-1:0] note_data,
    output wire                      cpl_push,
    output wire [    `BLN_CPL_W-1:0] cpl_data,
    output wire [              15:0] cpl_handle,
    output wire                      creq_push,
    output wire [   `BLN_CREQ_W-1:0] creq_data,
    output wire                      sres_push,
    output wire [   `BLN_SRES_W-1:0] sres_data,
    output wire                      tarm_push,
    output wire [   `BLN_SLOT_W-1:0] tarm_slot,
    output wire [   `BLN_TIME_W-1:0] tarm_deadline,
    output wire                      rtx_push,
    output wire [   `BLN_SRES_W-1:0] rtx_data,
    output wire                      resend_push,
    output wire [   `BLN_SLOT_W-1:0] resend_slot,
    output wire [    `BLN_GEN_W-1:0] resend_gen,
    output wire [               7:0] resend_msn_low,
    output wire [`BLN_MSG_LEN_W-1:0] resend_offset,
    output wire [`BLN_MSG_LEN_W-1:0] resend_end,
    output wire                      resend_urgent,
    output wire                      busy,
    output wire                      ev_ctrl_dropped
);

  localparam SLOT_W = `BLN_SLOT_W;
  localparam GEN_W = `BLN_GEN_W;
  localparam LEN_W = `BLN_MSG_LEN_W;
  localparam KEY_W = `BLN_KEY_W;
  localparam MSN_W = `BLN_MSN_W;
  localparam INC_W = `BLN_INC_W;
  localparam EP_W = `BLN_EP_ID_W;
  localparam ARR_W = `BLN_ARRIVAL_W;
  localparam PAY_W = `BLN_PAYLOAD_LEN_W;
  localparam ADDR_W = `BLN_ADDR_W;
  localparam COOKIE_W = `BLN_COOKIE_W;
  localparam TIME_W = `BLN_TIME_W;
  localparam PKT_W = `BLN_PKT_COUNT_W;
  localparam GUARD_LOG2 = `BLN_SEND_GUARD_LOG2;
  localparam EPOCH_W = TIME_W - GUARD_LOG2;
  localparam MTU_LOG2 = `BLN_MTU_LOG2;
  localparam STAGES = 5;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_COUNT_W = 3;
  localparam PLACE_W = 2;
  localparam [4:0] QUEUE_PLACES = QUEUE_DEPTH;

  // slot states kept in flops
  localparam [1:0] STATE_FREE = 2'd0;
  localparam [1:0] STATE_FRESH = 2'd1;
  localparam [1:0] STATE_LIVE = 2'd2;
  localparam [1:0] STATE_ENDED = 2'd3;

  // live lane operations
  localparam OP_W = 4;
  localparam [OP_W-1:0] OP_SEND = 4'd0;
  localparam [OP_W-1:0] OP_GRANT = 4'd1;
  localparam [OP_W-1:0] OP_RESEND = 4'd2;
  localparam [OP_W-1:0] OP_ACK_OK = 4'd3;
  localparam [OP_W-1:0] OP_ACK_ABORTED = 4'd4;
  localparam [OP_W-1:0] OP_ACK_UNKNOWN = 4'd5;
  localparam [OP_W-1:0] OP_REFUSED = 4'd6;
  localparam [OP_W-1:0] OP_OTHER = 4'd7;
  localparam [OP_W-1:0] OP_WAITING = 4'd8;
  localparam [OP_W-1:0] OP_TIMER = 4'd9;
  localparam [OP_W-1:0] OP_RETX = 4'd10;

  // timer kinds in the send state
  localparam [1:0] TIMER_NONE = 2'd0;
  localparam [1:0] TIMER_PROBE = 2'd1;
  localparam [1:0] TIMER_BACKOFF = 2'd2;

  // an expiry passed over this many times goes ahead of peer control and sends
  localparam [1:0] TIMER_SHARE = 2'd3;

  // entries an op holds in the queues it may or may not need: completion, control request, and
  // control request with a PROBE list entry
  localparam RES_W = 3;
  localparam RES_CPL = 0;
  localparam RES_CREQ = 1;
  localparam RES_PROBE = 2;
  localparam [RES_W-1:0] RES_NONE = {RES_W{1'b0}};

  // descriptor RAM word
  localparam DESC_PEER_LSB = 0;
  localparam DESC_LAST_LSB = 10;
  localparam DESC_LEN_LSB = 30;
  localparam DESC_ADDR_LSB = 51;
  localparam DESC_ARRIVAL_LSB = 115;

  // cookie RAM word
  localparam COOKIE_LEN_LSB = 64;

  // send-state RAM word
  localparam STATE_RAM_W = 181;
  localparam SS_SENT_LSB = 0;
  localparam SS_CREDIT_LSB = 21;
  localparam SS_MSN_LSB = 42;
  localparam SS_INC_LSB = 74;
  localparam SS_QUEUED = 90;
  localparam SS_GRANT_PRIO_LSB = 91;
  localparam SS_REFUSALS_LSB = 94;
  localparam SS_TIMER_LSB = 102;
  localparam SS_DEADLINE_LSB = 104;
  localparam SS_ANSWER_LSB = 120;
  localparam SS_ATTEMPT_LSB = 136;
  localparam SS_FINAL = 144;
  localparam SS_OLDER_LSB = 145;
  localparam SS_NEWER_LSB = 154;
  localparam SS_EPOCH_LSB = 163;
  localparam SS_HELD = 174;
  localparam SS_DEFERRED = 175;
  localparam SS_IN_LINE = 176;
  localparam SS_STATUS_LSB = 177;
  localparam SS_ABORT_OWED = 180;
  localparam STATUS_W = 3;
  localparam ATTEMPT_W = `BLN_ATTEMPT_W;

  // destination counter RAM word
  localparam COUNTER_W = MSN_W + INC_W;

  localparam [LEN_W-1:0] MTU = `BLN_MTU;
  localparam [EP_W-1:0] LAST_EP = {EP_W{1'b1}};
  localparam [2:0] CONTROL_PRIO = 3'd7;
  localparam [2:0] URGENT_PRIO = 3'd7;

  // stage registers
  reg                    p1_valid_reg;
  reg  [       OP_W-1:0] p1_op_reg;
  reg  [     SLOT_W-1:0] p1_slot_reg;
  reg  [      GEN_W-1:0] p1_gen_reg;
  reg  [      MSN_W-1:0] p1_msn_reg;
  reg  [       EP_W-1:0] p1_peer_reg;
  reg  [      INC_W-1:0] p1_peer_inc_reg;
  reg  [      LEN_W-1:0] p1_offset_reg;
  reg  [      LEN_W-1:0] p1_length_reg;
  reg  [      LEN_W-1:0] p1_echo_len_reg;
  reg  [            2:0] p1_grant_prio_reg;
  reg  [  ATTEMPT_W-1:0] p1_attempt_reg;
  reg                    p1_window_reg;
  reg                    p1_unseen_reg;
  reg                    p1_lost_reg;
  reg  [      KEY_W-1:0] p1_key_reg;
  reg  [      ARR_W-1:0] p1_arrival_reg;
  reg                    p1_full_reg;
  reg                    p1_urgent_reg;
  reg  [     TIME_W-1:0] p1_tick_reg;
  reg  [        RES_W-1:0] p1_res_reg;

  reg                    p2_valid_reg;
  reg  [       OP_W-1:0] p2_op_reg;
  reg  [     SLOT_W-1:0] p2_slot_reg;
  reg  [      GEN_W-1:0] p2_gen_reg;
  reg  [      MSN_W-1:0] p2_msn_reg;
  reg  [       EP_W-1:0] p2_peer_reg;
  reg  [      INC_W-1:0] p2_peer_inc_reg;
  reg  [      LEN_W-1:0] p2_offset_reg;
  reg  [      LEN_W-1:0] p2_length_reg;
  reg  [      LEN_W-1:0] p2_echo_len_reg;
  reg  [            2:0] p2_grant_prio_reg;
  reg  [  ATTEMPT_W-1:0] p2_attempt_reg;
  reg                    p2_window_reg;
  reg                    p2_unseen_reg;
  reg                    p2_lost_reg;
  reg  [      KEY_W-1:0] p2_key_reg;
  reg  [      ARR_W-1:0] p2_arrival_reg;
  reg                    p2_full_reg;
  reg                    p2_urgent_reg;
  reg  [     TIME_W-1:0] p2_tick_reg;
  reg  [        RES_W-1:0] p2_res_reg;

  reg                    p3_valid_reg;
  reg  [       OP_W-1:0] p3_op_reg;
  reg  [     SLOT_W-1:0] p3_slot_reg;
  reg  [      GEN_W-1:0] p3_gen_reg;
  reg  [      MSN_W-1:0] p3_msn_reg;
  reg  [       EP_W-1:0] p3_peer_reg;
  reg  [      INC_W-1:0] p3_peer_inc_reg;
  reg  [      LEN_W-1:0] p3_offset_reg;
  reg  [      LEN_W-1:0] p3_length_reg;
  reg  [      LEN_W-1:0] p3_echo_len_reg;
  reg  [            2:0] p3_grant_prio_reg;
  reg  [  ATTEMPT_W-1:0] p3_attempt_reg;
  reg                    p3_window_reg;
  reg                    p3_unseen_reg;
  reg                    p3_lost_reg;
  reg  [      KEY_W-1:0] p3_key_reg;
  reg  [      ARR_W-1:0] p3_arrival_reg;
  reg                    p3_full_reg;
  reg                    p3_urgent_reg;
  reg  [     TIME_W-1:0] p3_tick_reg;
  reg  [        RES_W-1:0] p3_res_reg;
  reg                    p3_ended_reg;
  reg  [    EPOCH_W-1:0] p3_now_epoch_reg;
  reg  [    EPOCH_W-1:0] p3_last_epoch_reg;
  reg  [      GEN_W-1:0] p3_hot_gen_reg;
  reg                    p3_match_reg;
  reg                    p3_fresh_reg;
  reg                    p3_allocated_reg;
  reg                    p3_transit_reg;
  reg  [     TIME_W-1:0] p3_rx_oldest_reg;
  reg  [          146:0] p3_desc_reg;
  reg  [           84:0] p3_cookie_reg;

  reg                    p4_valid_reg;
  reg  [       OP_W-1:0] p4_op_reg;
  reg  [     SLOT_W-1:0] p4_slot_reg;
  reg  [      GEN_W-1:0] p4_gen_reg;
  reg  [      MSN_W-1:0] p4_msn_reg;
  reg  [       EP_W-1:0] p4_src_reg;
  reg  [      INC_W-1:0] p4_peer_inc_reg;
  reg  [      LEN_W-1:0] p4_offset_reg;
  reg  [      LEN_W-1:0] p4_echo_len_reg;
  reg  [            2:0] p4_grant_prio_reg;
  reg  [      KEY_W-1:0] p4_key_reg;
  reg                    p4_full_reg;
  reg  [      GEN_W-1:0] p4_hot_gen_reg;
  reg                    p4_match_reg;
  reg                    p4_allocated_reg;
  reg                    p4_ended_reg;
  reg  [        RES_W-1:0] p4_res_reg;
  reg  [     STATUS_W-1:0] p4_status_reg;
  reg                    p4_owed_reg;
  reg  [          146:0] p4_desc_reg;
  reg  [           84:0] p4_cookie_reg;
  reg  [      LEN_W-1:0] p4_sent_reg;
  reg  [      LEN_W-1:0] p4_credit_reg;
  reg  [      MSN_W-1:0] p4_state_msn_reg;
  reg  [      INC_W-1:0] p4_state_inc_reg;
  reg                    p4_inc_not_newer_reg;
  reg                    p4_queued_reg;
  reg  [            2:0] p4_state_prio_reg;
  reg  [            7:0] p4_refusals_reg;
  reg  [  ATTEMPT_W-1:0] p4_attempt_reg;
  reg                    p4_attempt_ok_reg;
  reg                    p4_window_reg;
  reg                    p4_unseen_reg;
  reg                    p4_lost_reg;
  reg                    p4_in_line_reg;
  reg  [            1:0] p4_timer_reg;
  reg  [     TIME_W-1:0] p4_deadline_reg;
  reg  [     TIME_W-1:0] p4_now_reg;
  reg  [     TIME_W-1:0] p4_answer_reg;
  reg  [     TIME_W-1:0] p4_since_answer_reg;
  reg  [     TIME_W-1:0] p4_judged_age_reg;
  reg                    p4_judged_before_reg;
  reg  [     TIME_W-1:0] p4_span_reg;
  reg  [     TIME_W-1:0] p4_take_since_reg;
  reg  [     TIME_W-1:0] p4_tick_reg;
  reg  [     TIME_W-1:0] p4_take_age_reg;
  reg                    p4_take_before_answer_reg;
  reg                    p4_transit_reg;
  reg                    p4_held_reg;
  reg                    p4_deferred_reg;
  reg                    p4_final_reg;
  reg                    p4_fresh_reg;
  reg                    p4_urgent_reg;
  reg  [      LEN_W-1:0] p4_len_min_reg;
  reg  [      LEN_W-1:0] p4_expected_sent_reg;
  reg  [      LEN_W-1:0] p4_left_reg;
  reg                    p4_arrival_ok_reg;
  reg                    p4_offset_above_reg;
  reg                    p4_start_below_reg;
  reg  [      LEN_W-1:0] p4_range_end_reg;
  reg  [      LEN_W-1:0] p4_length_reg;
  reg                    p4_restart_reg;
  reg  [      PKT_W-1:0] p4_older_sent_reg;
  reg  [      PKT_W-1:0] p4_newer_sent_reg;
  reg  [    EPOCH_W-1:0] p4_send_epoch_reg;
  reg  [    EPOCH_W-1:0] p4_now_epoch_reg;
  reg                    p4_same_epoch_reg;
  reg                    p4_next_epoch_reg;
  reg                    p4_below_older_reg;
  reg                    p4_below_newer_reg;
  reg                    p4_counter_we_reg;
  reg  [  COUNTER_W-1:0] p4_counter_wdata_reg;
  reg  [       EP_W-1:0] p4_counter_peer_reg;

  reg                    p5_valid_reg;
  reg  [       OP_W-1:0] p5_op_reg;
  reg  [     SLOT_W-1:0] p5_slot_reg;
  reg  [      GEN_W-1:0] p5_gen_reg;
  reg  [      MSN_W-1:0] p5_msn_reg;
  reg  [       EP_W-1:0] p5_src_reg;
  reg  [      INC_W-1:0] p5_peer_inc_reg;
  reg  [      LEN_W-1:0] p5_offset_reg;
  reg  [      LEN_W-1:0] p5_echo_len_reg;
  reg  [      GEN_W-1:0] p5_hot_gen_reg;
  reg                    p5_match_reg;
  reg  [          146:0] p5_desc_reg;
  reg  [           84:0] p5_cookie_reg;
  reg  [      LEN_W-1:0] p5_sent_reg;
  reg  [      LEN_W-1:0] p5_credit_reg;
  reg  [      MSN_W-1:0] p5_state_msn_reg;
  reg  [      INC_W-1:0] p5_state_inc_reg;
  reg                    p5_queued_reg;
  reg  [            2:0] p5_state_prio_reg;
  reg  [            7:0] p5_refusals_reg;
  reg  [  ATTEMPT_W-1:0] p5_attempt_reg;
  reg  [            1:0] p5_old_timer_reg;
  reg  [            1:0] p5_timer_reg;
  reg  [     TIME_W-1:0] p5_deadline_reg;
  reg  [     TIME_W-1:0] p5_link_reg;
  reg  [     TIME_W-1:0] p5_answer_reg;
  reg  [     TIME_W-1:0] p5_deferred_answer_reg;
  reg                    p5_defer_reg;
  reg                    p5_final_reg;
  reg                    p5_urgent_reg;
  reg                    p5_note_push_reg;
  reg                    p5_state_we_reg;
  reg  [      KEY_W-1:0] p5_note_key_reg;
  reg                    p5_go_reg;
  reg                    p5_scheduled_reg;
  reg  [      PAY_W-1:0] p5_payload_reg;
  reg  [      LEN_W-1:0] p5_new_sent_reg;
  reg                    p5_below_reg;
  reg                    p5_resend_drop_reg;
  reg                    p5_drop_event_reg;
  reg                    p5_unknown_answer_reg;
  reg                    p5_resend_answer_reg;
  reg                    p5_creq_reg;
  reg                    p5_release_reg;
  reg                    p5_enter_ended_reg;
  reg                    p5_ended_free_reg;
  reg                    p5_ended_link_reg;
  reg  [        RES_W-1:0] p5_res_reg;
  reg  [     STATUS_W-1:0] p5_status_reg;
  reg                    p5_owed_reg;
  reg  [      LEN_W-1:0] p5_below_end_reg;
  reg  [      LEN_W-1:0] p5_range_start_reg;
  reg  [      LEN_W-1:0] p5_range_bytes_reg;
  reg                    p5_timer_wait_reg;
  reg                    p5_timer_resume_reg;
  reg                    p5_timer_probe_reg;
  reg                    p5_timer_held_reg;
  reg                    p5_held_reg;
  reg                    p5_in_line_reg;
  reg                    p5_probe_in_line_reg;
  reg                    p5_deferred_reg;
  reg                    p5_retx_ok_reg;
  reg  [      PKT_W-1:0] p5_older_sent_reg;
  reg  [      PKT_W-1:0] p5_newer_sent_reg;
  reg  [    EPOCH_W-1:0] p5_send_epoch_reg;
  reg                    p5_counter_we_reg;
  reg  [  COUNTER_W-1:0] p5_counter_wdata_reg;
  reg  [       EP_W-1:0] p5_counter_peer_reg;

  // counter RAM init
  reg                    init_reg;
  reg  [       EP_W-1:0] init_index_reg;

  reg  [            1:0] timer_wait_reg;

  // Twice the give-up time, saturated at 2^15 like the give-up time itself, so that an unsigned
  // 16-bit age still reaches it.
  localparam [TIME_W-1:0] SPAN_MAX = {1'b1, {(TIME_W - 1) {1'b0}}};
  reg [TIME_W-1:0] give_up_twice_reg;

  always @(posedge clk) begin
    give_up_twice_reg <= (|cfg_give_up[TIME_W-1:TIME_W-2]) ? SPAN_MAX :
        {cfg_give_up[TIME_W-2:0], 1'b0};
  end

  wire [STATE_RAM_W-1:0] state_rdata;
  wire [  COUNTER_W-1:0] counter_rdata;

  // operation classes
  function reads_row;
    input [OP_W-1:0] op;
    reads_row = (op == OP_SEND) || (op == OP_GRANT) || (op == OP_RESEND) ||
        (op == OP_ACK_UNKNOWN) || (op == OP_REFUSED) || (op == OP_WAITING) || (op == OP_TIMER) ||
        (op == OP_RETX);
  endfunction

  function writes_state;
    input [OP_W-1:0] op;
    writes_state = (op == OP_SEND) || (op == OP_GRANT) || (op == OP_RESEND) ||
        (op == OP_ACK_UNKNOWN) || (op == OP_REFUSED) || (op == OP_WAITING) || (op == OP_TIMER);
  endfunction

  function uses_cookie;
    input [OP_W-1:0] op;
    uses_cookie = (op == OP_ACK_OK) || (op == OP_ACK_ABORTED) || (op == OP_ACK_UNKNOWN) ||
        (op == OP_RESEND) || (op == OP_TIMER);
  endfunction

  function uses_counter;
    input [OP_W-1:0] op;
    uses_counter = (op == OP_SEND) || (op == OP_ACK_UNKNOWN);
  endfunction

  function may_note;
    input [OP_W-1:0] op;
    may_note = (op == OP_GRANT) || (op == OP_ACK_UNKNOWN) || (op == OP_WAITING) || (op == OP_TIMER);
  endfunction

  function may_complete;
    input [OP_W-1:0] op;
    may_complete = (op == OP_ACK_OK) || (op == OP_ACK_ABORTED) || (op == OP_ACK_UNKNOWN) ||
        (op == OP_RESEND) || (op == OP_TIMER);
  endfunction

  // an ACK OK or ACK ABORTED reads no row, and writes one only when it ends without a completion
  // entry
  function ends_unread;
    input [OP_W-1:0] op;
    ends_unread = (op == OP_ACK_OK) || (op == OP_ACK_ABORTED);
  endfunction

  function may_request;
    input [OP_W-1:0] op;
    may_request = (op == OP_GRANT) || (op == OP_RESEND) || (op == OP_TIMER);
  endfunction

  function may_arm;
    input [OP_W-1:0] op;
    may_arm = (op == OP_SEND) || (op == OP_REFUSED) || (op == OP_TIMER);
  endfunction

  function [OP_W-1:0] pctl_op;
    input [3:0] packet_type;
    input [7:0] code;
    begin
      pctl_op = OP_OTHER;
      if (packet_type == `BLN_TYPE_GRANT) pctl_op = OP_GRANT;
      else if (packet_type == `BLN_TYPE_RESEND) pctl_op = OP_RESEND;
      else if (packet_type == `BLN_TYPE_ACK) begin
        if (code == `BLN_ACK_OK) pctl_op = OP_ACK_OK;
        else if (code == `BLN_ACK_ABORTED) pctl_op = OP_ACK_ABORTED;
        else if (code == `BLN_ACK_UNKNOWN) pctl_op = OP_ACK_UNKNOWN;
      end else if (packet_type == `BLN_TYPE_BUSY) begin
        if ((code == `BLN_BUSY_NO_ROOM) || (code == `BLN_BUSY_WINDOW)) pctl_op = OP_REFUSED;
        else if (code == `BLN_BUSY_WAITING) pctl_op = OP_WAITING;
      end
    end
  endfunction

  // The next MSN and a few differences come right after forwarding muxes, so they are written as
  // parallel prefix networks. Synthesis maps a plain add to a ripple carry chain.
  function [MSN_W-1:0] msn_increment;
    input [MSN_W-1:0] value;
    reg [MSN_W-1:0] below;
    integer bit_index;
    begin
      msn_increment = value;
      for (bit_index = 0; bit_index < MSN_W; bit_index = bit_index + 1) begin
        below = {MSN_W{1'b1}} << bit_index;
        msn_increment[bit_index] = value[bit_index] ^ (&(value | below));
      end
    end
  endfunction

  function [LEN_W-1:0] prefix_difference;
    input [LEN_W-1:0] minuend;
    input [LEN_W-1:0] subtrahend;
    reg [LEN_W-1:0] generate_bits;
    reg [LEN_W-1:0] propagate_bits;
    reg [LEN_W-1:0] generate_next;
    reg [LEN_W-1:0] propagate_next;
    integer span;
    integer bit_index;
    begin
      generate_bits = minuend & ~subtrahend;
      propagate_bits = ~(minuend ^ subtrahend);
      generate_bits[0] = generate_bits[0] | propagate_bits[0];
      for (span = 1; span < LEN_W; span = span * 2) begin
        generate_next  = generate_bits;
        propagate_next = propagate_bits;
        for (bit_index = span; bit_index < LEN_W; bit_index = bit_index + 1) begin
          generate_next[bit_index] = generate_bits[bit_index] |
              (propagate_bits[bit_index] & generate_bits[bit_index-span]);
          propagate_next[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-span];
        end
        generate_bits  = generate_next;
        propagate_bits = propagate_next;
      end
      prefix_difference = ~(minuend ^ subtrahend) ^ {generate_bits[LEN_W-2:0], 1'b1};
    end
  endfunction

  // the ACK's incarnation is newer than the known one, or none is known
  function inc_newer;
    input [INC_W-1:0] acked;
    input [INC_W-1:0] known;
    reg [LEN_W-1:0] difference;
    begin
      difference =
          prefix_difference({{(LEN_W - INC_W) {1'b0}}, acked}, {{(LEN_W - INC_W) {1'b0}}, known});
      inc_newer = (known == {INC_W{1'b0}}) ||
          ((difference[INC_W-1:0] != {INC_W{1'b0}}) && !difference[INC_W-1]);
    end
  endfunction

  // ticks from an earlier tick to a later one, mod 2^16
  function [TIME_W-1:0] ticks_since;
    input [TIME_W-1:0] later;
    input [TIME_W-1:0] earlier;
    // only the low TIME_W bits of the difference are kept
    /* verilator lint_off UNUSEDSIGNAL */
    reg [LEN_W-1:0] difference;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      difference = prefix_difference({{(LEN_W - TIME_W) {1'b0}}, later},
                                     {{(LEN_W - TIME_W) {1'b0}}, earlier});
      ticks_since = difference[TIME_W-1:0];
    end
  endfunction

  // In-flight operations by the queues they may write. Stages 2 to 5 are counted in registers
  // as ops pass from stage 1 and leave stage 5, and the op in stage 1 is added on top, so the
  // count never waits on the admission decision.
  localparam CLASSES = 9;
  localparam CLASS_STATE = 0;
  localparam CLASS_COUNTER = 1;
  localparam CLASS_NOTE = 2;
  localparam CLASS_CPL = 3;
  localparam CLASS_CREQ = 4;
  localparam CLASS_TARM = 5;
  localparam CLASS_SRES = 6;
  localparam CLASS_RTX = 7;
  localparam CLASS_RESEND = 8;

  // completion and control request entries are counted as reserved at admission
  function [CLASSES-1:0] op_classes;
    input [OP_W-1:0] op;
    input [RES_W-1:0] reserved;
    begin
      op_classes[CLASS_STATE]   = writes_state(op) || (ends_unread(op) && !reserved[RES_CPL]);
      op_classes[CLASS_COUNTER] = uses_counter(op);
      op_classes[CLASS_NOTE]    = may_note(op);
      op_classes[CLASS_CPL]     = reserved[RES_CPL];
      op_classes[CLASS_CREQ]    = reserved[RES_CREQ];
      op_classes[CLASS_TARM]    = may_arm(op);
      op_classes[CLASS_SRES]    = (op == OP_SEND);
      op_classes[CLASS_RTX]     = (op == OP_RETX);
      op_classes[CLASS_RESEND]  = (op == OP_RESEND);
    end
  endfunction

  wire [STAGES-2:0] in_flight_valid = {p4_valid_reg, p3_valid_reg, p2_valid_reg, p1_valid_reg};

  reg [3:0] in_flight_reg[0:CLASSES-1];

  wire [CLASSES-1:0] stage1_classes = op_classes(p1_op_reg, p1_res_reg) & {CLASSES{p1_valid_reg}};
  wire [CLASSES-1:0] leave_classes = op_classes(p5_op_reg, p5_res_reg) & {CLASSES{p5_valid_reg}};
  integer class_index;

  always @(posedge clk) begin
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      if (rst) begin
        in_flight_reg[class_index] <= 4'd0;
      end else if (stage1_classes[class_index] != leave_classes[class_index]) begin
        in_flight_reg[class_index] <= stage1_classes[class_index] ?
            in_flight_reg[class_index] + 1'b1 : in_flight_reg[class_index] - 1'b1;
      end
    end
  end

  wire [3:0] resend_in_flight = in_flight_reg[CLASS_RESEND] + {3'd0, stage1_classes[CLASS_RESEND]};

  // the intake lane may push a notification in the same cycle, so each side leaves one for the other
  // Room in each output queue is worked out a cycle ahead from the queues' next counts and the
  // next in-flight counts, which take this cycle's admission, so admission reads flops.
  reg note_room_reg;
  reg cpl_room_reg;
  reg creq_room_reg;
  reg sres_room_reg;
  reg tarm_room_reg;
  reg rtx_room_reg;
  reg state_queue_room_reg;
  reg counter_queue_room_reg;
  reg data_transit_room_reg;
  reg retx_transit_room_reg;
  reg probe_transit_room_reg;
  wire note_room = note_room_reg;
  wire cpl_room = cpl_room_reg;
  wire creq_room = creq_room_reg;
  wire sres_room = sres_room_reg;
  wire tarm_room = tarm_room_reg;
  wire rtx_room = rtx_room_reg;
  wire resend_room = ({1'b0, resend_count} + {3'b000, resend_in_flight} + 7'd1) <= RESEND_DEPTH;

  assign intake_note_room = note_room;

  // no op waits for completion room
  function has_room;
    input [OP_W-1:0] op;
    input note_ok;
    input creq_ok;
    input tarm_ok;
    has_room = (!may_note(op) || note_ok) && (!may_request(op) || creq_ok) && (!may_arm(op) || tarm_ok);
  endfunction

  // one operation per slot in the lane, so every read sees the last write
  function slot_taken;
    input [SLOT_W-1:0] slot;
    input [STAGES-2:0] valid;
    input [SLOT_W-1:0] slot1;
    input [SLOT_W-1:0] slot2;
    input [SLOT_W-1:0] slot3;
    input [SLOT_W-1:0] slot4;
    slot_taken = (valid[0] && (slot1 == slot)) || (valid[1] && (slot2 == slot)) ||
        (valid[2] && (slot3 == slot)) || (valid[3] && (slot4 == slot));
  endfunction

  // every op that may write the state or counter RAM holds a place in its write queue
  wire [QUEUE_COUNT_W-1:0] state_queue_count;
  wire [QUEUE_COUNT_W-1:0] state_queue_count_next;
  wire [QUEUE_COUNT_W-1:0] counter_queue_count_next;
  wire [QUEUE_COUNT_W-1:0] counter_queue_count;
  wire state_queue_room = state_queue_room_reg;
  wire counter_queue_room = counter_queue_room_reg;

  function queues_free;
    input [OP_W-1:0] op;
    input cpl_ok;
    input state_ok;
    input counter_ok;
    queues_free = (!writes_state(op) || state_ok) && (!ends_unread(op) || cpl_ok || state_ok) &&
        (!uses_counter(op) || counter_ok);
  endfunction

  // admission candidates
  wire [OP_W-1:0] pctl_kind = pctl_op(s_pctl_data[`BLN_PCTL_TYPE], s_pctl_data[`BLN_PCTL_CODE]);
  wire [15:0] pctl_handle = s_pctl_data[`BLN_PCTL_HANDLE];
  wire [SLOT_W-1:0] pctl_slot = pctl_handle[SLOT_W-1:0];
  wire [SLOT_W-1:0] sop_slot = s_sop_data[`BLN_NOTE_SLOT];
  wire lane_open = enable && !init_reg;

  wire pctl_ok = lane_open && s_pctl_valid && !slot_taken(
      pctl_slot, in_flight_valid, p1_slot_reg, p2_slot_reg, p3_slot_reg, p4_slot_reg
  ) && queues_free(
      pctl_kind, cpl_room, state_queue_room, counter_queue_room
  ) && has_room(
      pctl_kind, note_room, creq_room, tarm_room
  );
  // An expiry waits only for queues that drain into other units. It takes a completion, control
  // request or PROBE list entry only when one is free, so that no output can stop the wheel.
  wire texp_ok = lane_open && s_texp_valid && !slot_taken(
      s_texp_slot, in_flight_valid, p1_slot_reg, p2_slot_reg, p3_slot_reg, p4_slot_reg
  ) && state_queue_room && note_room && tarm_room;

  wire [RES_W-1:0] pctl_res;
  wire [RES_W-1:0] texp_res;
  assign pctl_res[RES_CPL] = may_complete(pctl_kind) && cpl_room;
  assign pctl_res[RES_CREQ] = may_request(pctl_kind);
  assign pctl_res[RES_PROBE] = 1'b0;
  assign texp_res[RES_CPL] = cpl_room;
  assign texp_res[RES_CREQ] = creq_room;
  assign texp_res[RES_PROBE] = creq_room && probe_transit_room_reg;
  // The head of the resend queue moves a cycle after its packet is admitted, and is not offered
  // in that cycle, so the resend queue never waits on the admission decision.
  reg retx_take_reg;

  wire retx_ok = lane_open && retx_valid && !retx_take_reg && !slot_taken(
      retx_slot, in_flight_valid, p1_slot_reg, p2_slot_reg, p3_slot_reg, p4_slot_reg
  ) && rtx_room && retx_transit_room_reg;
  wire sop_ok = lane_open && s_sop_valid && !slot_taken(
      sop_slot, in_flight_valid, p1_slot_reg, p2_slot_reg, p3_slot_reg, p4_slot_reg
  ) && state_queue_room && counter_queue_room && sres_room && tarm_room && data_transit_room_reg;

  // peer control first, then retransmissions, sends and expiries; an expiry that has waited
  // TIMER_SHARE admissions goes first
  wire texp_first = texp_ok && (timer_wait_reg == TIMER_SHARE);
  wire pctl_admit = pctl_ok && !texp_first;
  wire retx_admit = retx_ok && !texp_first && !pctl_ok;
  wire sop_admit = sop_ok && !texp_first && !pctl_ok && !retx_ok;
  wire texp_admit = texp_ok && (texp_first || (!pctl_ok && !retx_ok && !sop_ok));

  assign s_pctl_ready = pctl_admit;
  assign s_sop_ready  = sop_admit;
  assign s_texp_ready = texp_admit;
  assign retx_take    = retx_take_reg;

  wire lane_admit = pctl_admit || retx_admit || sop_admit || texp_admit;

  wire [CLASSES-1:0] admit_classes = (op_classes(
      pctl_kind, pctl_res
  ) & {CLASSES{pctl_admit}}) | (op_classes(
      OP_RETX, RES_NONE
  ) & {CLASSES{retx_admit}}) | (op_classes(
      OP_SEND, RES_NONE
  ) & {CLASSES{sop_admit}}) | (op_classes(
      OP_TIMER, texp_res
  ) & {CLASSES{texp_admit}});

  // The admission of this cycle adds at most one op to each count, so both outcomes are
  // compared beside it and the admission only picks one.
  function [4:0] flight_base;
    input [3:0] count;
    input in_stage1;
    input leaving;
    flight_base = {1'b0, count} + {4'd0, in_stage1} - {4'd0, leaving};
  endfunction

  function room_after;
    input [6:0] used;
    input [6:0] places;
    input admitted;
    room_after = admitted ? (used + 7'd1 <= places) : (used <= places);
  endfunction

  wire [6:0] note_used = {1'b0, note_count} + {2'b00, flight_base(
      in_flight_reg[CLASS_NOTE], stage1_classes[CLASS_NOTE], leave_classes[CLASS_NOTE]
  )} + 7'd2;
  wire [6:0] cpl_used = {1'b0, cpl_count} + {2'b00, flight_base(
      in_flight_reg[CLASS_CPL], stage1_classes[CLASS_CPL], leave_classes[CLASS_CPL]
  )} + 7'd1;
  wire [6:0] creq_used = {1'b0, creq_count} + {2'b00, flight_base(
      in_flight_reg[CLASS_CREQ], stage1_classes[CLASS_CREQ], leave_classes[CLASS_CREQ]
  )} + 7'd1;
  wire [6:0] sres_used = {1'b0, sres_count} + {2'b00, flight_base(
      in_flight_reg[CLASS_SRES], stage1_classes[CLASS_SRES], leave_classes[CLASS_SRES]
  )} + 7'd1;
  wire [6:0] tarm_used = {1'b0, tarm_count} + {2'b00, flight_base(
      in_flight_reg[CLASS_TARM], stage1_classes[CLASS_TARM], leave_classes[CLASS_TARM]
  )} + 7'd1;
  wire [6:0] rtx_used = {1'b0, rtx_count} + {2'b00, flight_base(
      in_flight_reg[CLASS_RTX], stage1_classes[CLASS_RTX], leave_classes[CLASS_RTX]
  )} + 7'd1;
  // A PROBE comes only from an expiry, and every op that may request is counted toward its list.
  wire [6:0] data_transit_used = {1'b0, data_transit_count} + {2'b00, flight_base(
      in_flight_reg[CLASS_SRES], stage1_classes[CLASS_SRES], leave_classes[CLASS_SRES]
  )} + 7'd1;
  wire [6:0] retx_transit_used = {1'b0, retx_transit_count} + {2'b00, flight_base(
      in_flight_reg[CLASS_RTX], stage1_classes[CLASS_RTX], leave_classes[CLASS_RTX]
  )} + 7'd1;
  wire [6:0] probe_transit_used = {1'b0, probe_transit_count} + {2'b00, flight_base(
      in_flight_reg[CLASS_CREQ], stage1_classes[CLASS_CREQ], leave_classes[CLASS_CREQ]
  )} + 7'd1;
  wire [6:0] state_used = {4'd0, state_queue_count_next} + {2'b00, flight_base(
      in_flight_reg[CLASS_STATE], stage1_classes[CLASS_STATE], leave_classes[CLASS_STATE]
  )} + 7'd1;
  wire [6:0] counter_used = {4'd0, counter_queue_count_next} + {2'b00, flight_base(
      in_flight_reg[CLASS_COUNTER], stage1_classes[CLASS_COUNTER], leave_classes[CLASS_COUNTER]
  )} + 7'd1;

  always @(posedge clk) begin
    if (rst) begin
      note_room_reg          <= 1'b0;
      cpl_room_reg           <= 1'b0;
      creq_room_reg          <= 1'b0;
      sres_room_reg          <= 1'b0;
      tarm_room_reg          <= 1'b0;
      rtx_room_reg           <= 1'b0;
      state_queue_room_reg   <= 1'b0;
      counter_queue_room_reg <= 1'b0;
      data_transit_room_reg  <= 1'b0;
      retx_transit_room_reg  <= 1'b0;
      probe_transit_room_reg <= 1'b0;
    end else begin
      note_room_reg <= room_after(note_used, NOTE_DEPTH, admit_classes[CLASS_NOTE]);
      cpl_room_reg <= room_after(cpl_used, CPL_DEPTH, admit_classes[CLASS_CPL]);
      creq_room_reg <= room_after(creq_used, CREQ_DEPTH, admit_classes[CLASS_CREQ]);
      sres_room_reg <= room_after(sres_used, SRES_DEPTH, admit_classes[CLASS_SRES]);
      tarm_room_reg <= room_after(tarm_used, TARM_DEPTH, admit_classes[CLASS_TARM]);
      rtx_room_reg <= room_after(rtx_used, RTX_DEPTH, admit_classes[CLASS_RTX]);
      state_queue_room_reg <= room_after(
          state_used, {2'b00, QUEUE_PLACES}, admit_classes[CLASS_STATE]
      );
      counter_queue_room_reg <= room_after(
          counter_used, {2'b00, QUEUE_PLACES}, admit_classes[CLASS_COUNTER]
      );
      data_transit_room_reg <= room_after(
          data_transit_used, DATA_TRANSIT_DEPTH, admit_classes[CLASS_SRES]
      );
      retx_transit_room_reg <= room_after(
          retx_transit_used, RETX_TRANSIT_DEPTH, admit_classes[CLASS_RTX]
      );
      probe_transit_room_reg <= room_after(
          probe_transit_used, PROBE_TRANSIT_DEPTH, admit_classes[CLASS_CREQ]
      );
    end
  end

  assign hot_candidate_valid = {s_texp_valid, s_sop_valid, retx_valid, s_pctl_valid};
  assign hot_candidate_slot = {s_texp_slot, sop_slot, retx_slot, pctl_slot};
  assign hot_request = {texp_admit, sop_admit, retx_admit, pctl_admit};

  // stage 1 RAM reads, decided at admission so that the intake writes see one flop each
  reg desc_read_reg;
  reg cookie_read_reg;

  always @(posedge clk) begin
    if (rst) begin
      desc_read_reg   <= 1'b0;
      cookie_read_reg <= 1'b0;
    end else begin
      desc_read_reg   <= pctl_admit ? reads_row(pctl_kind) : retx_admit || sop_admit || texp_admit;
      cookie_read_reg <= pctl_admit ? uses_cookie(pctl_kind) : texp_admit;
    end
  end

  always @(posedge clk) begin
    if (rst) retx_take_reg <= 1'b0;
    else retx_take_reg <= retx_admit;
  end

  reg lane_busy_reg;

  // equal to any stage valid, kept apart so the busy output sees one flop
  always @(posedge clk) begin
    if (rst) begin
      p1_valid_reg   <= 1'b0;
      lane_busy_reg  <= 1'b0;
      timer_wait_reg <= 2'd0;
    end else begin
      p1_valid_reg  <= lane_admit;
      lane_busy_reg <= lane_admit || p1_valid_reg || p2_valid_reg || p3_valid_reg || p4_valid_reg;
      if (texp_admit) timer_wait_reg <= 2'd0;
      else if (texp_ok) timer_wait_reg <= timer_wait_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (pctl_admit) begin
      p1_op_reg         <= pctl_kind;
      p1_slot_reg       <= pctl_slot;
      p1_gen_reg        <= pctl_handle[15:SLOT_W];
      p1_msn_reg        <= s_pctl_data[`BLN_PCTL_MSN];
      p1_peer_reg       <= s_pctl_data[`BLN_PCTL_SRC_ID];
      p1_peer_inc_reg   <= s_pctl_data[`BLN_PCTL_SRC_INC];
      p1_offset_reg     <= s_pctl_data[`BLN_PCTL_OFFSET];
      p1_length_reg     <= s_pctl_data[`BLN_PCTL_LENGTH];
      p1_echo_len_reg   <= s_pctl_data[`BLN_PCTL_MSG_LEN];
      p1_grant_prio_reg <= s_pctl_data[`BLN_PCTL_GRANT_PRIO];
      p1_attempt_reg    <= s_pctl_data[`BLN_PCTL_ATTEMPT];
      p1_window_reg     <= (s_pctl_data[`BLN_PCTL_CODE] == `BLN_BUSY_WINDOW);
      p1_unseen_reg     <= (s_pctl_data[`BLN_PCTL_CODE] == `BLN_RESEND_UNSEEN);
      p1_lost_reg       <= (s_pctl_data[`BLN_PCTL_CODE] == `BLN_RESEND_LOST);
      p1_full_reg       <= !resend_room;
      p1_urgent_reg     <= s_pctl_data[`BLN_PCTL_FLAG_URGENT];
      p1_tick_reg       <= pctl_tick;
      p1_res_reg        <= pctl_res;
    end else if (retx_admit) begin
      p1_op_reg     <= OP_RETX;
      p1_res_reg    <= RES_NONE;
      p1_slot_reg   <= retx_slot;
      p1_gen_reg    <= retx_gen;
      p1_msn_reg    <= {{(MSN_W - 8) {1'b0}}, retx_msn_low};
      p1_offset_reg <= retx_offset;
      p1_urgent_reg <= retx_urgent;
    end else if (sop_admit) begin
      p1_op_reg      <= OP_SEND;
      p1_res_reg     <= RES_NONE;
      p1_slot_reg    <= sop_slot;
      p1_key_reg     <= s_sop_data[`BLN_NOTE_KEY];
      p1_arrival_reg <= s_sop_data[`BLN_NOTE_ARRIVAL];
    end else if (texp_admit) begin
      p1_op_reg   <= OP_TIMER;
      p1_res_reg  <= texp_res;
      p1_slot_reg <= s_texp_slot;
    end
  end

  // stage 1: reads
  assign desc_read   = desc_read_reg;
  assign desc_addr   = p1_slot_reg;
  assign cookie_read = cookie_read_reg;
  assign cookie_addr = p1_slot_reg;

  always @(posedge clk) begin
    if (rst) p2_valid_reg <= 1'b0;
    else p2_valid_reg <= p1_valid_reg;
  end

  always @(posedge clk) begin
    if (p1_valid_reg) begin
      p2_op_reg         <= p1_op_reg;
      p2_slot_reg       <= p1_slot_reg;
      p2_gen_reg        <= p1_gen_reg;
      p2_msn_reg        <= p1_msn_reg;
      p2_peer_reg       <= p1_peer_reg;
      p2_peer_inc_reg   <= p1_peer_inc_reg;
      p2_offset_reg     <= p1_offset_reg;
      p2_length_reg     <= p1_length_reg;
      p2_echo_len_reg   <= p1_echo_len_reg;
      p2_grant_prio_reg <= p1_grant_prio_reg;
      p2_attempt_reg    <= p1_attempt_reg;
      p2_window_reg     <= p1_window_reg;
      p2_unseen_reg     <= p1_unseen_reg;
      p2_lost_reg       <= p1_lost_reg;
      p2_key_reg        <= p1_key_reg;
      p2_arrival_reg    <= p1_arrival_reg;
      p2_full_reg       <= p1_full_reg;
      p2_urgent_reg     <= p1_urgent_reg;
      p2_tick_reg       <= p1_tick_reg;
      p2_res_reg        <= p1_res_reg;
    end
  end

  // stage 2: echo check, state and counter reads; an expiry carries no echo
  wire p2_live = (hot_state == STATE_LIVE);
  wire p2_match = p2_live && ((p2_op_reg == OP_TIMER) ||
      ((hot_gen == p2_gen_reg) && (hot_msn_low == p2_msn_reg[7:0])));
  wire p2_fresh = (hot_state == STATE_FRESH);
  wire state_read = p2_valid_reg && reads_row(p2_op_reg) && !p2_fresh;
  wire counter_read = p2_valid_reg && (((p2_op_reg == OP_SEND) && p2_fresh) ||
      ((p2_op_reg == OP_ACK_UNKNOWN) && p2_match));
  wire [EP_W-1:0] desc_peer = desc_rdata[DESC_PEER_LSB+:EP_W];

  // Packets of the slot still in the transmit path, answered in the same cycle. Only an expiry
  // needs the answer, and its own copy of the slot keeps the compares off p2_slot_reg.
  reg [SLOT_W-1:0] transit_slot_reg;

  always @(posedge clk) begin
    if (p1_valid_reg && (p1_op_reg == OP_TIMER)) transit_slot_reg <= p1_slot_reg;
  end

  assign transit_lookup_slot = transit_slot_reg;

  // a probe expiry marks the packets it finds, which count as held at the next one
  reg [SLOT_W-1:0] mark_slot_reg;

  always @(posedge clk) begin
    if (p3_valid_reg && (p3_op_reg == OP_TIMER)) mark_slot_reg <= p3_slot_reg;
  end

  always @(posedge clk) begin
    if (rst) p3_valid_reg <= 1'b0;
    else p3_valid_reg <= p2_valid_reg;
  end

  always @(posedge clk) begin
    if (p2_valid_reg) begin
      p3_op_reg         <= p2_op_reg;
      p3_slot_reg       <= p2_slot_reg;
      p3_gen_reg        <= p2_gen_reg;
      p3_msn_reg        <= p2_msn_reg;
      p3_peer_reg       <= p2_peer_reg;
      p3_peer_inc_reg   <= p2_peer_inc_reg;
      p3_offset_reg     <= p2_offset_reg;
      p3_length_reg     <= p2_length_reg;
      p3_echo_len_reg   <= p2_echo_len_reg;
      p3_grant_prio_reg <= p2_grant_prio_reg;
      p3_attempt_reg    <= p2_attempt_reg;
      p3_window_reg     <= p2_window_reg;
      p3_unseen_reg     <= p2_unseen_reg;
      p3_lost_reg       <= p2_lost_reg;
      p3_key_reg        <= p2_key_reg;
      p3_arrival_reg    <= p2_arrival_reg;
      p3_full_reg       <= p2_full_reg;
      p3_urgent_reg     <= p2_urgent_reg;
      p3_tick_reg       <= p2_tick_reg;
      p3_res_reg        <= p2_res_reg;
      p3_now_epoch_reg  <= now[TIME_W-1:GUARD_LOG2];
      p3_last_epoch_reg <= now[TIME_W-1:GUARD_LOG2] - 1'b1;
      p3_hot_gen_reg    <= hot_gen;
      p3_match_reg      <= p2_match;
      p3_fresh_reg      <= p2_fresh;
      p3_allocated_reg  <= (hot_state == STATE_FRESH) || (hot_state == STATE_LIVE);
      p3_ended_reg      <= (hot_state == STATE_ENDED);
      p3_transit_reg    <= transit_held;
      p3_rx_oldest_reg  <= rx_oldest;
      p3_desc_reg       <= desc_rdata;
      p3_cookie_reg     <= cookie_rdata;
    end
  end

  // stage 3: counter, offsets
  wire state_queue_hit;
  wire [STATE_RAM_W-1:0] state_queue_row;
  wire state_queue_above;
  wire state_queue_below;
  wire state_queue_newer;
  wire [TIME_W-1:0] state_queue_since;
  wire [TIME_W-1:0] state_queue_since_rx;
  wire [TIME_W-1:0] state_queue_take_since;
  wire state_queue_take_before = state_queue_take_since[TIME_W-1];
  wire state_queue_same_epoch;
  wire state_queue_next_epoch;
  wire state_queue_below_older;
  wire state_queue_below_newer;
  wire [STATE_RAM_W-1:0] p3_state = state_queue_hit ? state_queue_row : state_rdata;
  wire [LEN_W-1:0] p3_len = p3_desc_reg[DESC_LEN_LSB+:LEN_W];
  wire [KEY_W-1:0] p3_last = p3_desc_reg[DESC_LAST_LSB+:KEY_W];
  wire [EP_W-1:0] p3_desc_peer = p3_desc_reg[DESC_PEER_LSB+:EP_W];
  wire [LEN_W-1:0] p3_ram_sent = p3_state[SS_SENT_LSB+:LEN_W];
  wire [LEN_W-1:0] p3_ram_credit = p3_state[SS_CREDIT_LSB+:LEN_W];
  wire [LEN_W-1:0] p3_last_len = {1'b0, p3_last};
  wire [LEN_W-1:0] p3_rdata_sent = state_rdata[SS_SENT_LSB+:LEN_W];
  wire p3_rdata_above = (p3_offset_reg > state_rdata[SS_CREDIT_LSB+:LEN_W]);
  wire p3_rdata_below = (p3_offset_reg < p3_rdata_sent);
  wire [TIME_W-1:0] p3_rdata_since = ticks_since(now, state_rdata[SS_ANSWER_LSB+:TIME_W]);
  wire [TIME_W-1:0] p3_rdata_since_rx = ticks_since(
      p3_rx_oldest_reg, state_rdata[SS_ANSWER_LSB+:TIME_W]
  );
  wire [TIME_W-1:0] p3_rdata_take_since = ticks_since(
      p3_tick_reg, state_rdata[SS_ANSWER_LSB+:TIME_W]
  );
  wire p3_rdata_take_before = p3_rdata_take_since[TIME_W-1];

  // The give-up is judged at the take tick of the oldest header in the receive path while that
  // header was taken less than two ticks ago, else at now. Only a judged tick of now - 1 can lie
  // before the answer tick.
  wire [TIME_W-1:0] p3_rx_age = ticks_since(now, p3_rx_oldest_reg);
  wire p3_rx_recent = !(|p3_rx_age[TIME_W-1:1]);
  wire p3_deferred = !p3_fresh_reg && p3_state[SS_DEFERRED];
  wire [TIME_W-1:0] p3_since_answer = state_queue_hit ? state_queue_since : p3_rdata_since;
  wire [TIME_W-1:0] p3_since_rx = state_queue_hit ? state_queue_since_rx : p3_rdata_since_rx;

  // Send history against the guard epoch of now. The epoch is taken in stage 2, so that the RAM
  // data meets flops only, and sends record the same epoch.
  wire [PKT_W-1:0] p3_offset_packets = p3_offset_reg[LEN_W-1:MTU_LOG2];
  wire p3_rdata_same_epoch = (state_rdata[SS_EPOCH_LSB+:EPOCH_W] == p3_now_epoch_reg);
  wire p3_rdata_next_epoch = (state_rdata[SS_EPOCH_LSB+:EPOCH_W] == p3_last_epoch_reg);
  wire p3_rdata_below_older = (p3_offset_packets < state_rdata[SS_OLDER_LSB+:PKT_W]);
  wire p3_rdata_below_newer = (p3_offset_packets < state_rdata[SS_NEWER_LSB+:PKT_W]);

  // a counter still on its way to the RAM for the same peer is taken from its stage
  reg forward_p4_reg;
  reg forward_p5_reg;
  wire forward_p4 = forward_p4_reg;
  wire forward_p5 = forward_p5_reg;
  wire counter_queue_hit;
  wire [COUNTER_W-1:0] counter_queue_row;
  wire counter_queue_newer;
  wire [MSN_W-1:0] counter_queue_next;
  wire [COUNTER_W-1:0] p3_counter = forward_p4 ? p4_counter_wdata_reg :
      forward_p5 ? p5_counter_wdata_reg : counter_queue_hit ? counter_queue_row : counter_rdata;
  wire [MSN_W-1:0] p3_next_msn = p3_counter[MSN_W-1:0];
  wire [INC_W-1:0] p3_known_inc = p3_counter[MSN_W+:INC_W];
  wire p3_newer = forward_p4 ? inc_newer(
      p3_peer_inc_reg, p4_counter_wdata_reg[MSN_W+:INC_W]
  ) : forward_p5 ? inc_newer(
      p3_peer_inc_reg, p5_counter_wdata_reg[MSN_W+:INC_W]
  ) : counter_queue_hit ? counter_queue_newer : inc_newer(
      p3_peer_inc_reg, counter_rdata[MSN_W+:INC_W]
  );


  wire [LEN_W-1:0] p3_sent = p3_fresh_reg ? {LEN_W{1'b0}} : p3_ram_sent;
  wire [LEN_W-1:0] p3_len_min = (p3_len < cfg_unsched_bytes) ? p3_len : cfg_unsched_bytes;
  wire [LEN_W-1:0] p3_range_end = p3_offset_reg + p3_length_reg;

  wire p3_send_fresh = (p3_op_reg == OP_SEND) && p3_fresh_reg &&
      (p3_arrival_reg == p3_desc_reg[DESC_ARRIVAL_LSB+:ARR_W]) && (p3_key_reg == p3_last);
  wire p3_counter_we = p3_valid_reg && (p3_send_fresh ||
      ((p3_op_reg == OP_ACK_UNKNOWN) && p3_match_reg && p3_newer));

  // counter forwarding is decided in stage 2 against the ops then in stages 3 and 4
  always @(posedge clk) begin
    if (p2_valid_reg) begin
      forward_p4_reg <= p3_counter_we && (p3_desc_peer == desc_peer);
      forward_p5_reg <= p4_valid_reg && p4_counter_we_reg && (p4_counter_peer_reg == desc_peer);
    end
  end
  wire [MSN_W-1:0] p3_next_msn_after = forward_p4 ? msn_increment(
      p4_counter_wdata_reg[MSN_W-1:0]
  ) : forward_p5 ? msn_increment(
      p5_counter_wdata_reg[MSN_W-1:0]
  ) : counter_queue_hit ? counter_queue_next : msn_increment(
      counter_rdata[MSN_W-1:0]
  );
  wire [COUNTER_W-1:0] p3_counter_wdata = (p3_op_reg == OP_SEND) ?
      {p3_known_inc, p3_next_msn_after} : {p3_peer_inc_reg, {MSN_W{1'b0}}};

  always @(posedge clk) begin
    if (rst) p4_valid_reg <= 1'b0;
    else p4_valid_reg <= p3_valid_reg;
  end

  always @(posedge clk) begin
    if (p3_valid_reg) begin
      p4_op_reg <= p3_op_reg;
      p4_slot_reg <= p3_slot_reg;
      p4_gen_reg <= p3_gen_reg;
      p4_msn_reg <= p3_msn_reg;
      p4_src_reg <= p3_peer_reg;
      p4_peer_inc_reg <= p3_peer_inc_reg;
      p4_offset_reg <= p3_offset_reg;
      p4_echo_len_reg <= p3_echo_len_reg;
      p4_grant_prio_reg <= p3_grant_prio_reg;
      p4_key_reg <= p3_key_reg;
      p4_full_reg <= p3_full_reg;
      p4_hot_gen_reg <= p3_hot_gen_reg;
      p4_match_reg <= p3_match_reg;
      p4_allocated_reg <= p3_allocated_reg;
      p4_ended_reg <= p3_ended_reg;
      p4_res_reg <= p3_res_reg;
      p4_status_reg <= p3_state[SS_STATUS_LSB+:STATUS_W];
      p4_owed_reg <= p3_state[SS_ABORT_OWED];
      p4_desc_reg <= p3_desc_reg;
      p4_cookie_reg <= p3_cookie_reg;
      p4_sent_reg <= p3_sent;
      p4_credit_reg <= p3_fresh_reg ? p3_len_min : p3_ram_credit;
      p4_state_msn_reg <= p3_fresh_reg ? p3_next_msn : p3_state[SS_MSN_LSB+:MSN_W];
      p4_state_inc_reg <= p3_fresh_reg ? p3_known_inc : p3_state[SS_INC_LSB+:INC_W];
      p4_inc_not_newer_reg <= !(state_queue_hit ? state_queue_newer : inc_newer(
          p3_peer_inc_reg, state_rdata[SS_INC_LSB+:INC_W]
      ));
      p4_queued_reg <= p3_fresh_reg || p3_state[SS_QUEUED];
      p4_state_prio_reg <= p3_fresh_reg ? 3'd0 : p3_state[SS_GRANT_PRIO_LSB+:3];
      p4_refusals_reg <= p3_fresh_reg ? 8'd0 : p3_state[SS_REFUSALS_LSB+:8];
      p4_attempt_reg <= p3_fresh_reg ? {ATTEMPT_W{1'b0}} : p3_state[SS_ATTEMPT_LSB+:ATTEMPT_W];
      p4_attempt_ok_reg <= (p3_attempt_reg == p3_state[SS_ATTEMPT_LSB+:ATTEMPT_W]);
      p4_window_reg <= p3_window_reg;
      p4_unseen_reg <= p3_unseen_reg;
      p4_lost_reg <= p3_lost_reg;
      p4_in_line_reg <= !p3_fresh_reg && p3_state[SS_IN_LINE];
      p4_timer_reg <= p3_fresh_reg ? TIMER_NONE : p3_state[SS_TIMER_LSB+:2];
      p4_deadline_reg <= p3_state[SS_DEADLINE_LSB+:TIME_W];
      p4_now_reg <= now;
      p4_answer_reg <= p3_state[SS_ANSWER_LSB+:TIME_W];
      p4_since_answer_reg <= p3_since_answer;
      p4_judged_age_reg <= p3_rx_recent ? p3_since_rx : p3_since_answer;
      p4_judged_before_reg <= p3_rx_recent && p3_rx_age[0] &&
          (p3_state[SS_ANSWER_LSB+:TIME_W] == now);
      p4_span_reg <= p3_deferred ? cfg_give_up : give_up_twice_reg;
      p4_tick_reg <= p3_tick_reg;
      p4_take_age_reg <= ticks_since(now, p3_tick_reg);
      p4_take_since_reg <= state_queue_hit ? state_queue_take_since : p3_rdata_take_since;
      p4_take_before_answer_reg <= state_queue_hit ? state_queue_take_before : p3_rdata_take_before;
      p4_transit_reg <= p3_transit_reg;
      p4_held_reg <= p3_state[SS_HELD];
      p4_deferred_reg <= p3_deferred;
      p4_final_reg <= !p3_fresh_reg && p3_state[SS_FINAL];
      p4_fresh_reg <= p3_fresh_reg;
      p4_urgent_reg <= p3_urgent_reg;
      p4_len_min_reg <= p3_len_min;
      p4_expected_sent_reg <= p3_last_len - {1'b0, p3_key_reg};
      p4_left_reg <= prefix_difference(p3_len, p3_offset_reg);
      p4_arrival_ok_reg <= (p3_arrival_reg == p3_desc_reg[DESC_ARRIVAL_LSB+:ARR_W]);
      p4_offset_above_reg <= state_queue_hit ? state_queue_above : p3_rdata_above;
      p4_start_below_reg <= state_queue_hit ? state_queue_below : p3_rdata_below;
      p4_range_end_reg <= p3_range_end;
      p4_length_reg <= p3_length_reg;
      p4_restart_reg <= (p3_state[SS_INC_LSB+:INC_W] == {INC_W{1'b0}});
      p4_older_sent_reg <= p3_fresh_reg ? {PKT_W{1'b0}} : p3_state[SS_OLDER_LSB+:PKT_W];
      p4_newer_sent_reg <= p3_fresh_reg ? {PKT_W{1'b0}} : p3_state[SS_NEWER_LSB+:PKT_W];
      p4_send_epoch_reg <= p3_state[SS_EPOCH_LSB+:EPOCH_W];
      p4_now_epoch_reg <= p3_now_epoch_reg;
      p4_same_epoch_reg <= !p3_fresh_reg &&
          (state_queue_hit ? state_queue_same_epoch : p3_rdata_same_epoch);
      p4_next_epoch_reg <= !p3_fresh_reg &&
          (state_queue_hit ? state_queue_next_epoch : p3_rdata_next_epoch);
      p4_below_older_reg <= state_queue_hit ? state_queue_below_older : p3_rdata_below_older;
      p4_below_newer_reg <= state_queue_hit ? state_queue_below_newer : p3_rdata_below_newer;
      p4_counter_we_reg <= p3_counter_we;
      p4_counter_wdata_reg <= p3_counter_wdata;
      p4_counter_peer_reg <= p3_desc_peer;
    end
  end

  // stage 4: decisions
  // A send op carries the remaining bytes less one as its key. The slot still matches it when
  // its sent offset is the one that key implies, and then the key also gives the payload.
  wire p4_key_ok = (p4_sent_reg == p4_expected_sent_reg);

  // The limit lies 2G after the answer tick, or G after it once the give-up was deferred. Nothing
  // of a message past its limit is sent. A backoff keeps the answer tick ahead of now.
  wire p4_past_limit = !p4_fresh_reg && (p4_timer_reg != TIMER_BACKOFF) &&
      (p4_since_answer_reg >= p4_span_reg);
  wire p4_go = (p4_op_reg == OP_SEND) && p4_allocated_reg && p4_arrival_ok_reg && p4_queued_reg &&
      p4_key_ok && !p4_past_limit;
  wire p4_full_packet = |p4_key_reg[KEY_W-1:`BLN_MTU_LOG2];
  wire [PAY_W-1:0] p4_payload = p4_full_packet ? MTU[PAY_W-1:0] :
      {1'b0, p4_key_reg[`BLN_MTU_LOG2-1:0]} + 1'b1;
  wire [LEN_W-1:0] p4_remaining = prefix_difference(
      {1'b0, p4_desc_reg[DESC_LAST_LSB+:KEY_W]}, p4_sent_reg
  );
  wire [LEN_W-1:0] p4_new_sent = p4_full_packet ? p4_sent_reg + MTU :
      p4_desc_reg[DESC_LEN_LSB+:LEN_W];
  wire p4_backing_off = (p4_timer_reg == TIMER_BACKOFF);
  wire [LEN_W-1:0] p4_grant_credit = p4_offset_above_reg ? p4_offset_reg : p4_credit_reg;
  wire p4_unblocked = !p4_queued_reg && !p4_backing_off && (p4_sent_reg < p4_grant_credit) &&
      (p4_sent_reg != p4_desc_reg[DESC_LEN_LSB+:LEN_W]);
  wire [8:0] p4_refusals_next = {1'b0, p4_refusals_reg} + 9'd1;
  wire p4_refusals_at_limit = (p4_refusals_next >= {1'b0, cfg_busy_limit});

  // A RESEND is served only below the sent offset at the end of the epoch before last, so that
  // packets first sent less than one guard time ago, which may still be on their way, are not
  // sent twice. The rest is answered NOT_SENT.
  wire [LEN_W-1:0] p4_settled = p4_same_epoch_reg ? {p4_older_sent_reg, {MTU_LOG2{1'b0}}} :
      p4_next_epoch_reg ? {p4_newer_sent_reg, {MTU_LOG2{1'b0}}} : p4_sent_reg;
  wire p4_settled_below = p4_same_epoch_reg ? p4_below_older_reg :
      p4_next_epoch_reg ? p4_below_newer_reg : p4_start_below_reg;
  wire p4_range_past = (p4_range_end_reg > p4_settled);

  // Send history. Packet 0 counts as settled once sent, so that the answer to a PROBE of a lost
  // message gets it at once, also when a restart cleared the history within the same epoch.
  localparam [PKT_W-1:0] ONE_PACKET = 1;
  wire [PKT_W-1:0] p4_sent_packets = p4_sent_reg[LEN_W-1:MTU_LOG2];
  wire [PKT_W-1:0] p4_sent_floor = (p4_sent_packets == 0) ? ONE_PACKET : p4_sent_packets;
  wire [PKT_W-1:0] p4_older_floor = (p4_older_sent_reg == 0) ? ONE_PACKET : p4_older_sent_reg;
  wire [PKT_W-1:0] p4_newer_floor = (p4_newer_sent_reg == 0) ? ONE_PACKET : p4_newer_sent_reg;

  // retransmitted packet: at most one MTU from its offset
  wire p4_retx_full = (p4_left_reg > MTU);
  wire [PAY_W-1:0] p4_retx_payload = p4_retx_full ? MTU[PAY_W-1:0] : p4_left_reg[PAY_W-1:0];

  // Timers; a deadline is due when now has reached it in 16-bit serial order. Stage 4 takes now
  // with its op a cycle early, which moves every timer decision by that cycle, and its adders
  // hold while the lane is idle.
  wire [TIME_W-1:0] p4_now = p4_now_reg;
  wire [LEN_W-1:0] p4_since_wide = prefix_difference(
      {{(LEN_W - TIME_W) {1'b0}}, p4_now}, {{(LEN_W - TIME_W) {1'b0}}, p4_deadline_reg}
  );
  wire [TIME_W-1:0] p4_since_deadline = p4_since_wide[TIME_W-1:0];
  wire p4_due = !p4_since_deadline[TIME_W-1];
  wire [TIME_W-1:0] p4_probe_deadline = p4_now + cfg_probe_timeout;
  wire [TIME_W-1:0] p4_backoff_deadline = p4_now + cfg_backoff;
  wire p4_probing = (p4_timer_reg == TIMER_PROBE);

  // The wheel links a slot once and a refusal cannot move that link earlier. While the probe
  // runs, links are therefore placed at most cfg_backoff ahead, and a link that comes before
  // the probe deadline is simply placed again.
  wire [TIME_W-1:0] p4_probe_link = p4_now + cfg_short_timeout;
  wire [TIME_W-1:0] p4_until_deadline = p4_deadline_reg - p4_now;
  wire [TIME_W-1:0] p4_wait_link = (p4_probing && (p4_until_deadline > cfg_backoff)) ?
      p4_backoff_deadline : p4_deadline_reg;
  wire p4_armed = (p4_timer_reg != TIMER_NONE);
  // give-up due at the judged tick, and at twice the give-up time
  wire p4_given_up = !p4_judged_before_reg && (p4_judged_age_reg >= cfg_give_up);
  wire p4_judged_twice = !p4_judged_before_reg && (p4_judged_age_reg >= p4_span_reg);

  // The give-up counts from the end of a backoff, so a refusal sets the answer tick to the backoff
  // deadline, and an answer taken before that deadline is due leaves it there.
  wire p4_backoff_held = p4_backing_off && !p4_due;

  // an ACK UNKNOWN whose incarnation is not newer than the one the MSN was numbered under answers an
  // earlier attempt
  wire p4_stale_unknown = (p4_op_reg == OP_ACK_UNKNOWN) && p4_inc_not_newer_reg;

  // a refusal of an earlier attempt, or one that arrives during the backoff, is dropped
  wire p4_stale_refusal = (p4_op_reg == OP_REFUSED) && (p4_backing_off || !p4_attempt_ok_reg);
  // An answer taken a give-up time or more before it reaches the lane is dropped, because the
  // message may have been given up at the receiver meanwhile.
  wire p4_answer_op = (p4_op_reg == OP_GRANT) || (p4_op_reg == OP_RESEND) ||
      (p4_op_reg == OP_WAITING);
  wire p4_stale_answer = p4_match_reg && p4_answer_op && (p4_take_age_reg >= cfg_give_up);

  // an answer taken past the limit no longer counts
  wire p4_take_past = !p4_take_before_answer_reg && (p4_take_since_reg >= p4_span_reg);
  wire p4_late_answer = p4_match_reg && p4_take_past && (p4_answer_op ||
      (p4_op_reg == OP_REFUSED) || ((p4_op_reg == OP_ACK_UNKNOWN) && p4_restart_reg));

  wire p4_match = p4_match_reg && !p4_stale_unknown && !p4_stale_refusal && !p4_stale_answer &&
      !p4_late_answer;

  wire p4_timer_op = (p4_op_reg == OP_TIMER) && p4_match;
  wire p4_refused = p4_match && (p4_op_reg == OP_REFUSED);
  wire p4_no_room = p4_refused && !p4_window_reg;
  wire p4_resume = p4_timer_op && p4_backing_off && p4_due;
  wire p4_probe_due = p4_timer_op && p4_probing && p4_due;
  // A packet of the message that was already in the transmit path at the previous probe expiry
  // counts as held. A due give-up that finds one, or follows an expiry that did, moves the answer
  // tick on by the give-up time instead, once until an answer moves it again.
  wire p4_defer = p4_probe_due && p4_given_up && (p4_transit_reg || p4_held_reg) &&
      !p4_deferred_reg && !p4_judged_twice;
  // the deferred answer tick is chosen in stage 5, off the timer compare's path
  wire [TIME_W-1:0] p4_deferred_answer = p4_answer_reg + cfg_give_up;

  wire p4_give_up = p4_probe_due && p4_given_up && !p4_defer;
  wire p4_in_transit = p4_probe_due && p4_transit_reg && !p4_give_up;

  // An expiry that ends nothing while now is past the limit, held back by headers still in the
  // receive path or deferring a tick short of twice the give-up time, sends nothing and looks
  // again at the next tick.
  wire p4_expiry_late = p4_probe_due && !p4_give_up && p4_past_limit;
  wire p4_quiet_expiry = p4_in_transit || p4_expiry_late;
  wire [TIME_W-1:0] p4_next_tick = p4_now + 1'b1;

  assign transit_mark = p4_valid_reg && p4_probe_due;
  assign transit_mark_slot = mark_slot_reg;

  // final state: entered at the refusal limit, left on a GRANT or BUSY WAITING, and ended by
  // a RESEND UNSEEN or LOST that echoes the current attempt
  wire p4_enter_final = p4_no_room && p4_refusals_at_limit;
  wire p4_final_abort = p4_match && p4_final_reg && (p4_op_reg == OP_RESEND) &&
      (p4_unseen_reg || p4_lost_reg) && p4_attempt_ok_reg;
  wire p4_leave_final = p4_match && p4_final_reg &&
      ((p4_op_reg == OP_GRANT) || (p4_op_reg == OP_WAITING));
  wire p4_final_restart = p4_leave_final && (p4_op_reg == OP_WAITING) && !p4_backing_off;
  // A PROBE goes out only with its control request and PROBE list entries. Without them it is
  // skipped as if lost, and the timer runs on.
  wire p4_probe_wanted = (p4_probe_due && !p4_transit_reg && !p4_expiry_late && !p4_give_up) ||
      (p4_resume && p4_final_reg);
  wire p4_send_probe = p4_probe_wanted && p4_res_reg[RES_PROBE];
  wire p4_probe_skipped = p4_probe_wanted && !p4_res_reg[RES_PROBE];

  // Answers from the receiver. An ACK UNKNOWN that only moves the known incarnation leaves the
  // slot as it is but still counts as one.
  wire p4_answered = p4_match && !p4_final_abort && ((p4_op_reg == OP_GRANT) ||
      (p4_op_reg == OP_WAITING) || (p4_op_reg == OP_RESEND));
  wire p4_unknown_taken = p4_match_reg && (p4_op_reg == OP_ACK_UNKNOWN) && p4_counter_we_reg &&
      p4_stale_unknown && !p4_take_past;

  // A RESEND UNSEEN answers a PROBE that may have overtaken the message's packets, so the next PROBE
  // goes out in line with them. Its answer, RESEND LOST, shows that packet 0 was lost: it is served,
  // and the attempt advances, which turns the LOST answers of other PROBEs in line still on their way
  // into stale ones.
  wire p4_stateless = p4_match && (p4_op_reg == OP_RESEND) && (p4_unseen_reg || p4_lost_reg);
  wire p4_stateless_now = p4_stateless && p4_attempt_ok_reg && !p4_final_reg && !p4_backing_off;
  wire p4_lost_serve = p4_stateless_now && p4_lost_reg;
  wire p4_unseen_hold = p4_stateless && !p4_final_abort && !p4_lost_serve;

  // A PROBE in line leaves at least PROBE_TIMEOUT after packet 0 of its attempt, so that it cannot
  // pass it inside the block.
  reg p4_in_line_next;

  always @(*) begin
    p4_in_line_next = p4_in_line_reg;
    if (p4_stateless_now && p4_unseen_reg) p4_in_line_next = 1'b1;
    else if (p4_lost_serve || p4_send_probe) p4_in_line_next = 1'b0;
    else if (p4_go && (p4_sent_packets == 0)) p4_in_line_next = 1'b0;
  end

  // slot endings and restarts are decided here, so the slot flop write is known a cycle ahead
  wire p4_finish = (p4_match && ((p4_op_reg == OP_ACK_OK) || (p4_op_reg == OP_ACK_ABORTED) ||
      ((p4_op_reg == OP_ACK_UNKNOWN) && !p4_restart_reg))) || p4_final_abort || p4_give_up;
  wire p4_restart = p4_match && (p4_op_reg == OP_ACK_UNKNOWN) && p4_restart_reg;
  wire p4_sent_out = (p4_op_reg == OP_SEND) && p4_go;

  // Ended slots. An end without a completion entry, or a give-up without an entry for its ACK
  // ABORTED, keeps the slot ended. Its expiries send the owed ACK ABORTED and then queue the
  // completion and free the slot, each once an entry was reserved for it.
  wire p4_abort_owed = p4_give_up && !p4_res_reg[RES_CREQ];
  wire p4_free_now = p4_finish && p4_res_reg[RES_CPL] && !p4_abort_owed;
  wire p4_enter_ended = p4_finish && !p4_free_now;
  wire p4_ended_expiry = (p4_op_reg == OP_TIMER) && p4_ended_reg;
  wire p4_owed_sent = p4_ended_expiry && p4_owed_reg && p4_res_reg[RES_CREQ];
  wire p4_still_owed = p4_ended_expiry && p4_owed_reg && !p4_res_reg[RES_CREQ];
  wire p4_ended_free = p4_ended_expiry && p4_res_reg[RES_CPL] && !p4_still_owed;
  wire p4_ended_keep = p4_ended_expiry && !p4_ended_free;
  wire p4_release = p4_free_now || p4_ended_free;

  // completion status of an end, and the one kept by an ended slot
  localparam [3:0] END_OK = `BLN_ST_OK;
  localparam [3:0] END_ABORTED = `BLN_ST_PEER_ABORTED;
  localparam [3:0] END_RESET = `BLN_ST_PEER_RESET;
  localparam [3:0] END_NO_ROOM = `BLN_ST_NO_ROOM;
  localparam [3:0] END_TIMEOUT = `BLN_ST_TIMEOUT;
  reg [STATUS_W-1:0] p4_end_status;

  always @(*) begin
    case (p4_op_reg)
      OP_ACK_OK: p4_end_status = END_OK[STATUS_W-1:0];
      OP_ACK_ABORTED: p4_end_status = END_ABORTED[STATUS_W-1:0];
      OP_ACK_UNKNOWN: p4_end_status = END_RESET[STATUS_W-1:0];
      OP_RESEND: p4_end_status = END_NO_ROOM[STATUS_W-1:0];
      default: p4_end_status = p4_ended_reg ? p4_status_reg : END_TIMEOUT[STATUS_W-1:0];
    endcase
  end

  // next timer fields of the slot, and whether the slot must be linked in the wheel
  reg [1:0] p4_timer_next;
  reg [TIME_W-1:0] p4_deadline_next;
  reg [TIME_W-1:0] p4_answer_next;
  reg p4_final_next;
  reg p4_held_next;
  reg p4_deferred_next;
  reg p4_state_we;

  always @(*) begin
    p4_timer_next    = p4_timer_reg;
    p4_deadline_next = p4_deadline_reg;
    p4_answer_next   = p4_answer_reg;
    p4_final_next    = p4_final_reg;
    p4_held_next     = p4_held_reg;
    p4_deferred_next = p4_deferred_reg;
    p4_state_we      = 1'b0;
    if (p4_enter_ended || p4_ended_keep) begin
      p4_state_we      = 1'b1;
      p4_timer_next    = TIMER_PROBE;
      p4_deadline_next = p4_probe_deadline;
    end else if (p4_op_reg == OP_SEND) begin
      p4_state_we = p4_go;
      if (p4_fresh_reg) begin
        p4_timer_next    = TIMER_PROBE;
        p4_deadline_next = p4_probe_deadline;
        p4_answer_next   = p4_now;
        p4_held_next     = 1'b0;
        p4_deferred_next = 1'b0;
      end
    end else if (p4_answered || p4_unknown_taken) begin
      p4_state_we = 1'b1;
      // the answer counts from its take at the input, and never moves the answer tick back
      p4_answer_next = p4_backoff_held ? p4_deadline_reg :
          p4_take_before_answer_reg ? p4_answer_reg : p4_tick_reg;
      if (p4_backoff_held || !p4_take_before_answer_reg) p4_deferred_next = 1'b0;
      if (p4_probing) p4_deadline_next = p4_probe_deadline;
      if (p4_leave_final) p4_final_next = 1'b0;
    end else if (p4_refused) begin
      p4_state_we      = 1'b1;
      p4_timer_next    = TIMER_BACKOFF;
      p4_deadline_next = p4_backoff_deadline;
      p4_answer_next   = p4_backoff_deadline;
      p4_deferred_next = 1'b0;
      if (p4_enter_final) p4_final_next = 1'b1;
    end else if (p4_timer_op && p4_armed && p4_due && !p4_give_up) begin
      p4_state_we      = 1'b1;
      p4_timer_next    = TIMER_PROBE;
      p4_deadline_next = p4_expiry_late ? p4_next_tick : p4_probe_deadline;
      if (p4_probe_due) p4_held_next = p4_transit_reg;
      if (p4_defer) p4_deferred_next = 1'b1;
    end
  end

  assign hot_valid = p4_valid_reg;
  assign hot_we = p4_valid_reg && (p4_release || p4_enter_ended || p4_restart || p4_sent_out);
  assign hot_slot = p4_slot_reg;
  assign hot_state_wdata = p4_release ? STATE_FREE : p4_enter_ended ? STATE_ENDED :
      p4_restart ? STATE_FRESH : STATE_LIVE;
  assign hot_gen_wdata = p4_release ? p4_hot_gen_reg + 1'b1 : p4_hot_gen_reg;
  assign hot_msn_low_wdata = p4_state_msn_reg[7:0];

  always @(posedge clk) begin
    if (rst) p5_valid_reg <= 1'b0;
    else p5_valid_reg <= p4_valid_reg;
  end

  always @(posedge clk) begin
    if (p4_valid_reg) begin
      p5_op_reg <= p4_op_reg;
      p5_slot_reg <= p4_slot_reg;
      p5_gen_reg <= p4_gen_reg;
      p5_msn_reg <= p4_msn_reg;
      p5_src_reg <= p4_src_reg;
      p5_peer_inc_reg <= p4_peer_inc_reg;
      p5_offset_reg <= p4_offset_reg;
      p5_echo_len_reg <= p4_echo_len_reg;
      p5_hot_gen_reg <= p4_hot_gen_reg;
      p5_match_reg <= p4_match;
      p5_desc_reg <= p4_desc_reg;
      p5_cookie_reg <= p4_cookie_reg;
      // an ACK that reads no row keeps its own MSN and src incarnation in an ended row
      p5_state_msn_reg <= ends_unread(p4_op_reg) ? p4_msn_reg : p4_state_msn_reg;
      p5_state_inc_reg <= ends_unread(p4_op_reg) ? p4_peer_inc_reg : p4_state_inc_reg;
      p5_go_reg <= p4_go;
      p5_new_sent_reg <= p4_new_sent;
      p5_release_reg <= p4_release;
      p5_enter_ended_reg <= p4_enter_ended;
      p5_ended_free_reg <= p4_ended_free;
      p5_ended_link_reg <= (p4_enter_ended && (p4_op_reg == OP_TIMER)) || p4_ended_keep;
      p5_res_reg <= p4_res_reg;
      p5_status_reg <= p4_end_status;
      p5_owed_reg <= p4_abort_owed || p4_still_owed;
      p5_counter_we_reg <= p4_counter_we_reg;
      p5_counter_wdata_reg <= p4_counter_wdata_reg;
      p5_counter_peer_reg <= p4_counter_peer_reg;
      p5_below_reg <= p4_settled_below && !p4_unseen_hold;
      p5_resend_drop_reg <= p4_full_reg && p4_settled_below;
      p5_drop_event_reg <= (p4_match ? (p4_op_reg == OP_RESEND) && p4_full_reg && p4_settled_below &&
          !p4_unseen_hold :
          (p4_op_reg != OP_SEND) && (p4_op_reg != OP_GRANT) && (p4_op_reg != OP_RESEND) &&
          (p4_op_reg != OP_TIMER) && (p4_op_reg != OP_RETX)) || p4_stale_answer || p4_late_answer;
      p5_below_end_reg <= p4_range_past ? p4_settled : p4_range_end_reg;
      p5_range_start_reg <= p4_settled_below ? p4_settled : p4_offset_reg;
      p5_range_bytes_reg <= p4_settled_below ? prefix_difference(
          p4_range_end_reg, p4_settled
      ) : p4_length_reg;
      p5_refusals_reg <= !p4_no_room ? p4_refusals_reg :
          p4_refusals_at_limit ? cfg_busy_limit : p4_refusals_next[7:0];
      // the attempt wraps from 255 to 1, because 0 is the attempt of every RESEND a receiver starts itself
      p5_attempt_reg <= !(p4_refused || p4_lost_serve) ? p4_attempt_reg : (&p4_attempt_reg) ? {{(ATTEMPT_W - 1) {1'b0}}, 1'b1} : p4_attempt_reg + 1'b1;
      p5_old_timer_reg <= p4_timer_reg;
      p5_timer_reg <= p4_timer_next;
      p5_deadline_reg <= p4_deadline_next;
      p5_link_reg           <= (p4_op_reg == OP_REFUSED) ? p4_backoff_deadline :
          (p4_timer_op && !p4_due) ? p4_wait_link : p4_expiry_late ? p4_next_tick : p4_probe_link;
      p5_answer_reg <= p4_answer_next;
      p5_deferred_answer_reg <= p4_deferred_answer;
      p5_defer_reg <= p4_defer;
      p5_final_reg <= p4_final_next;
      p5_urgent_reg <= p4_urgent_reg;
      p5_note_push_reg <= (p4_match && (p4_op_reg == OP_GRANT) && p4_unblocked) || p4_restart ||
          (p4_resume && !p4_final_reg) || p4_final_restart;
      p5_state_we_reg <= p4_state_we;
      p5_timer_wait_reg <= p4_timer_op && p4_armed && !p4_due;
      p5_timer_resume_reg <= p4_resume && !p4_final_reg;
      p5_timer_probe_reg <= p4_send_probe;
      p5_timer_held_reg <= p4_quiet_expiry || p4_probe_skipped;
      p5_held_reg <= p4_held_next;
      p5_in_line_reg <= p4_in_line_next;
      p5_probe_in_line_reg <= p4_send_probe && p4_in_line_reg && (p4_sent_reg != {LEN_W{1'b0}});
      p5_deferred_reg <= p4_deferred_next;
      p5_unknown_answer_reg <= !p4_match_reg && ((p4_op_reg == OP_GRANT) || (p4_op_reg == OP_RESEND));
      p5_resend_answer_reg <= p4_match && (p4_op_reg == OP_RESEND) && !p4_final_abort && !p4_unseen_hold;
      p5_creq_reg <= (!p4_match_reg && ((p4_op_reg == OP_GRANT) || (p4_op_reg == OP_RESEND))) ||
          (p4_match && (p4_op_reg == OP_RESEND) && !(p4_full_reg && p4_settled_below) &&
          p4_range_past && !p4_final_abort && !p4_unseen_hold) || p4_final_abort ||
          p4_send_probe || (p4_give_up && p4_res_reg[RES_CREQ]) || p4_owed_sent;
      p5_retx_ok_reg <= p4_match && (p4_offset_reg < p4_sent_reg) && !p4_past_limit;
      if (p4_resume || p4_enter_final) begin
        p5_older_sent_reg <= {PKT_W{1'b0}};
        p5_newer_sent_reg <= {PKT_W{1'b0}};
        p5_send_epoch_reg <= p4_send_epoch_reg;
      end else if (p4_sent_out && p4_same_epoch_reg) begin
        p5_older_sent_reg <= p4_older_floor;
        p5_newer_sent_reg <= p4_newer_floor;
        p5_send_epoch_reg <= p4_send_epoch_reg;
      end else if (p4_sent_out) begin
        p5_older_sent_reg <= p4_next_epoch_reg ? p4_newer_floor : p4_sent_floor;
        p5_newer_sent_reg <= p4_sent_floor;
        p5_send_epoch_reg <= p4_now_epoch_reg;
      end else begin
        p5_older_sent_reg <= p4_older_sent_reg;
        p5_newer_sent_reg <= p4_newer_sent_reg;
        p5_send_epoch_reg <= p4_send_epoch_reg;
      end
      if (p4_op_reg == OP_RETX) begin
        p5_sent_reg      <= p4_offset_reg;
        p5_payload_reg   <= p4_retx_payload;
        p5_scheduled_reg <= (p4_offset_reg >= p4_len_min_reg);
      end else begin
        p5_sent_reg      <= (p4_resume || p4_enter_final) ? {LEN_W{1'b0}} : p4_sent_reg;
        p5_payload_reg   <= p4_payload;
        p5_scheduled_reg <= (p4_sent_reg >= p4_len_min_reg);
      end
      if (p4_op_reg == OP_GRANT) begin
        p5_credit_reg     <= p4_grant_credit;
        p5_queued_reg     <= p4_queued_reg || p4_unblocked;
        // a grant overtaken by a later one raises nothing and must not lower the later one's priority
        p5_state_prio_reg <= p4_offset_above_reg ? p4_grant_prio_reg : p4_state_prio_reg;
        p5_note_key_reg   <= p4_remaining[KEY_W-1:0];
      end else begin
        p5_credit_reg <= p4_credit_reg;
        p5_queued_reg     <= !p4_refused && (p4_queued_reg || (p4_resume && !p4_final_reg) ||
            p4_final_restart);
        p5_state_prio_reg <= p4_state_prio_reg;
        p5_note_key_reg <= p4_desc_reg[DESC_LAST_LSB+:KEY_W];
      end
    end
  end

  // stage 5: writes and outputs
  wire p5_send = p5_valid_reg && (p5_op_reg == OP_SEND);
  wire p5_sent_out = p5_send && p5_go_reg;
  wire p5_more = p5_go_reg && (p5_new_sent_reg < p5_credit_reg);
  wire p5_resend = p5_valid_reg && (p5_op_reg == OP_RESEND) && p5_match_reg;
  wire p5_resend_drop = p5_resend && p5_resend_drop_reg;
  wire p5_refused = p5_valid_reg && (p5_op_reg == OP_REFUSED) && p5_match_reg;
  wire p5_timer = p5_valid_reg && (p5_op_reg == OP_TIMER) && p5_match_reg;
  wire p5_release = p5_valid_reg && p5_release_reg;
  wire p5_retx = p5_valid_reg && (p5_op_reg == OP_RETX) && p5_retx_ok_reg;

  wire [LEN_W-1:0] p5_len = p5_desc_reg[DESC_LEN_LSB+:LEN_W];
  wire [EP_W-1:0] p5_peer = p5_desc_reg[DESC_PEER_LSB+:EP_W];
  wire [15:0] p5_handle = {p5_hot_gen_reg, p5_slot_reg};

  // send state
  wire state_write = p5_valid_reg && p5_state_we_reg;
  reg [STATE_RAM_W-1:0] state_wdata;

  always @(*) begin
    state_wdata = {
      p5_owed_reg,
      p5_status_reg,
      p5_in_line_reg,
      p5_deferred_reg,
      p5_held_reg,
      p5_send_epoch_reg,
      p5_newer_sent_reg,
      p5_older_sent_reg,
      p5_final_reg,
      p5_attempt_reg,
      p5_defer_reg ? p5_deferred_answer_reg : p5_answer_reg,
      p5_deadline_reg,
      p5_timer_reg,
      p5_refusals_reg,
      p5_state_prio_reg,
      p5_queued_reg,
      p5_state_inc_reg,
      p5_state_msn_reg,
      p5_credit_reg,
      p5_sent_reg
    };
    if (p5_sent_out) begin
      state_wdata[SS_SENT_LSB+:LEN_W] = p5_new_sent_reg;
      state_wdata[SS_QUEUED] = p5_more;
    end
  end

  // slot flops

  assign free_push = p5_release;
  assign free_slot = p5_slot_reg;

  // timer links; a slot whose timer was already armed is still linked in the wheel
  assign tarm_push = (p5_sent_out && (p5_old_timer_reg == TIMER_NONE)) ||
      (p5_refused && (p5_old_timer_reg == TIMER_NONE)) ||
      (p5_timer && (p5_timer_wait_reg || p5_timer_probe_reg || p5_timer_resume_reg ||
      p5_timer_held_reg)) || (p5_valid_reg && p5_ended_link_reg);
  assign tarm_slot = p5_slot_reg;
  // an ended slot is linked a full PROBE_TIMEOUT ahead
  assign tarm_deadline = p5_ended_link_reg ? p5_deadline_reg : p5_link_reg;

  // sendable notification, decided in stage 4 because the note queue's write enables follow it
  assign note_push = p5_valid_reg && p5_note_push_reg;
  assign note_data = {p5_desc_reg[DESC_ARRIVAL_LSB+:ARR_W], p5_note_key_reg, p5_slot_reg};

  // send result, and the same record for a retransmitted packet
  wire [`BLN_SRES_W-1:0] result_word = {
    p5_attempt_reg,
    p5_desc_reg[DESC_ADDR_LSB+:ADDR_W],
    p5_payload_reg,
    p5_sent_reg,
    p5_len,
    p5_state_msn_reg,
    p5_state_inc_reg,
    p5_peer,
    p5_hot_gen_reg,
    p5_slot_reg,
    p5_state_prio_reg,
    p5_scheduled_reg,
    p5_more,
    !p5_go_reg
  };

  // an URGENT range goes out at priority 7 whatever its grant priority
  reg [`BLN_SRES_W-1:0] retx_word;

  always @(*) begin
    retx_word = result_word;
    retx_word[`BLN_SRES_VOID] = 1'b0;
    retx_word[`BLN_SRES_MORE] = 1'b0;
    if (p5_urgent_reg) begin
      retx_word[`BLN_SRES_SCHEDULED]  = 1'b1;
      retx_word[`BLN_SRES_GRANT_PRIO] = URGENT_PRIO;
    end
  end

  assign sres_push      = p5_send;
  assign sres_data      = result_word;
  assign rtx_push       = p5_retx;
  assign rtx_data       = retx_word;

  // resend queue, the part below the sent offset
  assign resend_push    = p5_resend && !p5_resend_drop && p5_below_reg;
  assign resend_slot    = p5_slot_reg;
  assign resend_gen     = p5_hot_gen_reg;
  assign resend_msn_low = p5_state_msn_reg[7:0];
  assign resend_offset  = p5_offset_reg;
  assign resend_end     = p5_below_end_reg;
  assign resend_urgent  = p5_urgent_reg;

  // completion
  reg [7:0] cpl_status;
  reg [`BLN_CPL_W-1:0] cpl_word;

  always @(*) begin
    cpl_status = {{(8 - STATUS_W) {1'b0}}, p5_status_reg};

    cpl_word = {`BLN_CPL_W{1'b0}};
    cpl_word[`BLN_CPL_COOKIE] = p5_cookie_reg[COOKIE_W-1:0];
    cpl_word[`BLN_CPL_MSG_LEN] = {11'd0, p5_cookie_reg[COOKIE_LEN_LSB+:LEN_W]};
    cpl_word[`BLN_CPL_KIND] = `BLN_CPL_KIND_TX;
    cpl_word[`BLN_CPL_STATUS] = cpl_status;
    // ACK OK and ACK ABORTED read no row. A receiver sends them only about a packet whose dst
    // incarnation was its own, so their src incarnation is the one recorded with the MSN. An
    // ended slot completes from its row.
    cpl_word[`BLN_CPL_PEER_INC] = reads_row(p5_op_reg) ? p5_state_inc_reg : p5_peer_inc_reg;
    if (p5_op_reg == OP_TIMER) begin
      cpl_word[`BLN_CPL_MSN] = p5_state_msn_reg;
      cpl_word[`BLN_CPL_PEER_ID] = {6'd0, p5_peer};
    end else begin
      cpl_word[`BLN_CPL_MSN] = p5_msn_reg;
      cpl_word[`BLN_CPL_PEER_ID] = {6'd0, p5_src_reg};
    end
  end

  assign cpl_push   = p5_release;
  assign cpl_data   = cpl_word;
  assign cpl_handle = p5_handle;

  // control requests
  reg [`BLN_CREQ_W-1:0] creq_word;

  always @(*) begin
    creq_word = {`BLN_CREQ_W{1'b0}};
    creq_word[`BLN_CREQ_PRIO] = CONTROL_PRIO;
    creq_word[`BLN_CREQ_FLAG_RECEIVER] = 1'b0;
    creq_word[`BLN_CREQ_DST_ID] = p5_peer;
    creq_word[`BLN_CREQ_DST_INC] = p5_state_inc_reg;
    creq_word[`BLN_CREQ_MSN] = p5_state_msn_reg;
    creq_word[`BLN_CREQ_HANDLE] = p5_handle;
    creq_word[`BLN_CREQ_MSG_LEN] = {11'd0, p5_len};
    if (p5_unknown_answer_reg) begin
      creq_word[`BLN_CREQ_TYPE] = `BLN_TYPE_ACK;
      creq_word[`BLN_CREQ_CODE] = `BLN_ACK_UNKNOWN;
      creq_word[`BLN_CREQ_DST_ID] = p5_src_reg;
      creq_word[`BLN_CREQ_DST_INC] = p5_peer_inc_reg;
      creq_word[`BLN_CREQ_MSN] = p5_msn_reg;
      creq_word[`BLN_CREQ_HANDLE] = {p5_gen_reg, p5_slot_reg};
      creq_word[`BLN_CREQ_MSG_LEN] = {11'd0, p5_echo_len_reg};
      // the classifier passes a GRANT or RESEND only when its dst incarnation is the own one,
      // so the own incarnation is the one to echo
      creq_word[`BLN_CREQ_ECHO_INC] = cfg_incarnation;
    end else if (p5_resend_answer_reg) begin
      creq_word[`BLN_CREQ_TYPE]   = `BLN_TYPE_BUSY;
      creq_word[`BLN_CREQ_CODE]   = `BLN_BUSY_NOT_SENT;
      creq_word[`BLN_CREQ_OFFSET] = {11'd0, p5_range_start_reg};
      creq_word[`BLN_CREQ_LENGTH] = {11'd0, p5_range_bytes_reg};
    end else if (p5_timer_probe_reg) begin
      creq_word[`BLN_CREQ_TYPE] = `BLN_TYPE_DATA;
      creq_word[`BLN_CREQ_FLAG_PROBE] = 1'b1;
      creq_word[`BLN_CREQ_FLAG_IN_LINE] = p5_probe_in_line_reg;
      creq_word[`BLN_CREQ_ATTEMPT] = p5_attempt_reg;
    end else begin
      creq_word[`BLN_CREQ_TYPE] = `BLN_TYPE_ACK;
      creq_word[`BLN_CREQ_CODE] = `BLN_ACK_ABORTED;
    end
  end

  // the request word and its push are decided in stage 4
  assign creq_push = p5_valid_reg && p5_creq_reg;
  assign creq_data = creq_word;

  assign ev_ctrl_dropped = p5_valid_reg && p5_drop_event_reg;

  // the last offset and the high difference bits, which stage 5 does not need
  wire unused_bits = &{1'b0, p5_desc_reg[DESC_LAST_LSB+:KEY_W], p5_old_timer_reg[1],
                       p4_remaining[LEN_W-1], p4_since_wide[LEN_W-1:TIME_W], state_queue_count,
                       counter_queue_count};

  // State and counter RAM ports. An op in stage 1 that may read a RAM in stage 2 reserves the
  // port for that cycle, whether or not the slot flops then call for the read, so the writes
  // never wait on the slot flop read. A stage 5 write goes straight to the RAM only when the port
  // is free and nothing older waits, otherwise it joins its queue, which drains in order on free
  // cycles.
  reg state_port_free_reg;
  reg counter_port_free_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_port_free_reg   <= 1'b1;
      counter_port_free_reg <= 1'b1;
    end else begin
      state_port_free_reg   <= !(p1_valid_reg && reads_row(p1_op_reg));
      counter_port_free_reg <= !(p1_valid_reg && uses_counter(p1_op_reg));
    end
  end

  reg [QUEUE_DEPTH-1:0] state_queue_valid_reg;
  reg [QUEUE_COUNT_W-1:0] state_queue_count_reg;
  reg [SLOT_W-1:0] state_queue_slot_reg[0:QUEUE_DEPTH-1];
  reg [STATE_RAM_W-1:0] state_queue_data_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] counter_queue_valid_reg;
  reg [QUEUE_COUNT_W-1:0] counter_queue_count_reg;
  reg [EP_W-1:0] counter_queue_peer_reg[0:QUEUE_DEPTH-1];
  reg [COUNTER_W-1:0] counter_queue_data_reg[0:QUEUE_DEPTH-1];

  wire state_queue_pop = state_port_free_reg && state_queue_valid_reg[0];
  wire state_direct = state_write && state_port_free_reg && !state_queue_valid_reg[0];
  wire state_queue_push = state_write && !state_direct;
  wire state_we = state_queue_pop || state_direct;
  wire [QUEUE_COUNT_W-1:0] state_queue_fill = state_queue_pop ? state_queue_count_reg - 1'b1 :
      state_queue_count_reg;

  wire counter_write = p5_valid_reg && p5_counter_we_reg;
  wire counter_queue_pop = !init_reg && counter_port_free_reg && counter_queue_valid_reg[0];
  wire counter_direct = counter_write && counter_port_free_reg && !counter_queue_valid_reg[0];
  wire counter_queue_push = counter_write && !counter_direct;
  wire counter_we = init_reg || counter_queue_pop || counter_direct;
  wire [QUEUE_COUNT_W-1:0] counter_queue_fill = counter_queue_pop ?
      counter_queue_count_reg - 1'b1 : counter_queue_count_reg;
  assign state_queue_count_next = state_queue_fill +
      {{(QUEUE_COUNT_W - 1) {1'b0}}, state_queue_push};
  assign counter_queue_count_next = counter_queue_fill +
      {{(QUEUE_COUNT_W - 1) {1'b0}}, counter_queue_push};

  always @(posedge clk) begin
    if (rst) begin
      state_queue_valid_reg   <= {QUEUE_DEPTH{1'b0}};
      state_queue_count_reg   <= {QUEUE_COUNT_W{1'b0}};
      counter_queue_valid_reg <= {QUEUE_DEPTH{1'b0}};
      counter_queue_count_reg <= {QUEUE_COUNT_W{1'b0}};
    end else begin
      if (state_queue_push || state_queue_pop) begin
        state_queue_valid_reg <= state_queue_pop ? {1'b0, state_queue_valid_reg[QUEUE_DEPTH-1:1]} :
            state_queue_valid_reg;
        if (state_queue_push) state_queue_valid_reg[state_queue_fill[PLACE_W-1:0]] <= 1'b1;
        state_queue_count_reg <= state_queue_count_next;
      end
      if (counter_queue_push || counter_queue_pop) begin
        counter_queue_valid_reg <= counter_queue_pop ?
            {1'b0, counter_queue_valid_reg[QUEUE_DEPTH-1:1]} : counter_queue_valid_reg;
        if (counter_queue_push) counter_queue_valid_reg[counter_queue_fill[PLACE_W-1:0]] <= 1'b1;
        counter_queue_count_reg <= counter_queue_count_next;
      end
    end
  end

  // oldest entry at place 0, the rest move down on a pop
  genvar place;
  generate
    for (place = 0; place < QUEUE_DEPTH; place = place + 1) begin : g_queue
      localparam ABOVE = (place < QUEUE_DEPTH - 1) ? place + 1 : place;

      always @(posedge clk) begin
        if (state_queue_push && (state_queue_fill == place)) begin
          state_queue_slot_reg[place] <= p5_slot_reg;
          state_queue_data_reg[place] <= state_wdata;
        end else if (state_queue_pop) begin
          state_queue_slot_reg[place] <= state_queue_slot_reg[ABOVE];
          state_queue_data_reg[place] <= state_queue_data_reg[ABOVE];
        end

        if (counter_queue_push && (counter_queue_fill == place)) begin
          counter_queue_peer_reg[place] <= p5_counter_peer_reg;
          counter_queue_data_reg[place] <= p5_counter_wdata_reg;
        end else if (counter_queue_pop) begin
          counter_queue_peer_reg[place] <= counter_queue_peer_reg[ABOVE];
          counter_queue_data_reg[place] <= counter_queue_data_reg[ABOVE];
        end
      end
    end
  endgenerate

  // State forwarding, the youngest queued write of the row wins. It is looked up in stage 2:
  // no other op of the slot writes between stages 2 and 3, and nothing leaves the queue while a
  // stage 2 op holds the RAM port.
  reg state_queue_hit_comb;
  reg [STATE_RAM_W-1:0] state_queue_row_comb;
  reg p3_state_hit_reg;
  reg [STATE_RAM_W-1:0] p3_state_row_reg;

  // Counter forwarding from the write queue, also looked up in stage 2. Ops of other slots may
  // share the peer, so the stage 5 write of that cycle, which joins the queue because a counter
  // op holds the RAM port, counts as the youngest entry.
  reg counter_queue_hit_comb;
  reg [COUNTER_W-1:0] counter_queue_row_comb;
  reg p3_counter_hit_reg;
  reg [COUNTER_W-1:0] p3_counter_row_reg;
  integer entry;

  always @(*) begin
    state_queue_hit_comb   = 1'b0;
    state_queue_row_comb   = state_queue_data_reg[0];
    counter_queue_hit_comb = 1'b0;
    counter_queue_row_comb = counter_queue_data_reg[0];
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      if (state_queue_valid_reg[entry] && (state_queue_slot_reg[entry] == p2_slot_reg)) begin
        state_queue_hit_comb = 1'b1;
        state_queue_row_comb = state_queue_data_reg[entry];
      end
      if (counter_queue_valid_reg[entry] && (counter_queue_peer_reg[entry] == desc_peer)) begin
        counter_queue_hit_comb = 1'b1;
        counter_queue_row_comb = counter_queue_data_reg[entry];
      end
    end
    if (counter_write && (p5_counter_peer_reg == desc_peer)) begin
      counter_queue_hit_comb = 1'b1;
      counter_queue_row_comb = p5_counter_wdata_reg;
    end
  end

  always @(posedge clk) begin
    if (p2_valid_reg) begin
      p3_counter_hit_reg <= counter_queue_hit_comb;
      p3_counter_row_reg <= counter_queue_row_comb;
    end
  end

  always @(posedge clk) begin
    if (p2_valid_reg) begin
      p3_state_hit_reg <= state_queue_hit_comb;
      p3_state_row_reg <= state_queue_row_comb;
    end
  end

  assign state_queue_hit = p3_state_hit_reg;
  assign state_queue_row = p3_state_row_reg;
  assign state_queue_above = (p3_offset_reg > p3_state_row_reg[SS_CREDIT_LSB+:LEN_W]);
  assign state_queue_below = (p3_offset_reg < p3_state_row_reg[SS_SENT_LSB+:LEN_W]);
  assign state_queue_newer = inc_newer(p3_peer_inc_reg, p3_state_row_reg[SS_INC_LSB+:INC_W]);
  assign state_queue_since = ticks_since(now, p3_state_row_reg[SS_ANSWER_LSB+:TIME_W]);
  assign state_queue_since_rx = ticks_since(
      p3_rx_oldest_reg, p3_state_row_reg[SS_ANSWER_LSB+:TIME_W]
  );
  assign state_queue_take_since = ticks_since(p3_tick_reg, p3_state_row_reg[SS_ANSWER_LSB+:TIME_W]);
  assign state_queue_same_epoch = (p3_state_row_reg[SS_EPOCH_LSB+:EPOCH_W] == p3_now_epoch_reg);
  assign state_queue_next_epoch = (p3_state_row_reg[SS_EPOCH_LSB+:EPOCH_W] == p3_last_epoch_reg);
  assign state_queue_below_older = (p3_offset_packets < p3_state_row_reg[SS_OLDER_LSB+:PKT_W]);
  assign state_queue_below_newer = (p3_offset_packets < p3_state_row_reg[SS_NEWER_LSB+:PKT_W]);
  assign state_queue_count = state_queue_count_reg;
  assign counter_queue_hit = p3_counter_hit_reg;
  assign counter_queue_row = p3_counter_row_reg;
  assign counter_queue_newer = inc_newer(p3_peer_inc_reg, p3_counter_row_reg[MSN_W+:INC_W]);
  assign counter_queue_next = msn_increment(p3_counter_row_reg[MSN_W-1:0]);
  assign counter_queue_count = counter_queue_count_reg;

  // RAMs
  wire [SLOT_W-1:0] state_addr = !state_port_free_reg ? p2_slot_reg :
      state_queue_valid_reg[0] ? state_queue_slot_reg[0] : p5_slot_reg;
  wire [STATE_RAM_W-1:0] state_port_wdata = state_queue_valid_reg[0] ? state_queue_data_reg[0] :
      state_wdata;
  wire [EP_W-1:0] counter_addr = init_reg ? init_index_reg : !counter_port_free_reg ? desc_peer :
      counter_queue_valid_reg[0] ? counter_queue_peer_reg[0] : p5_counter_peer_reg;
  wire [COUNTER_W-1:0] counter_port_wdata = init_reg ? {COUNTER_W{1'b0}} :
      counter_queue_pop ? counter_queue_data_reg[0] : p5_counter_wdata_reg;

  bln_ram_sp #(
      .DEPTH(`BLN_N_SLOTS),
      .WIDTH(STATE_RAM_W)
  ) u_state_ram (
      .clk  (clk),
      .en   (state_read || state_we),
      .we   (state_we),
      .addr (state_addr),
      .wdata(state_port_wdata),
      .rdata(state_rdata)
  );

  bln_ram_sp #(
      .DEPTH(`BLN_N_EP),
      .WIDTH(COUNTER_W)
  ) u_counter_ram (
      .clk  (clk),
      .en   (counter_we || counter_read),
      .we   (counter_we),
      .addr (counter_addr),
      .wdata(counter_port_wdata),
      .rdata(counter_rdata)
  );

  always @(posedge clk) begin
    if (rst) begin
      init_reg       <= 1'b1;
      init_index_reg <= {EP_W{1'b0}};
    end else if (init_reg) begin
      init_index_reg <= init_index_reg + 1'b1;
      if (init_index_reg == LAST_EP) init_reg <= 1'b0;
    end
  end

  assign init_done = !init_reg;
  // ended slots still owe a completion, so the unit is not idle
  reg [SLOT_W:0] ended_count_reg;
  reg ended_any_reg;
  wire ended_enter = p5_valid_reg && p5_enter_ended_reg;
  wire ended_leave = p5_valid_reg && p5_ended_free_reg;

  always @(posedge clk) begin
    if (rst) begin
      ended_count_reg <= {(SLOT_W + 1) {1'b0}};
      ended_any_reg   <= 1'b0;
    end else if (ended_enter != ended_leave) begin
      ended_count_reg <= ended_enter ? ended_count_reg + 1'b1 : ended_count_reg - 1'b1;
      ended_any_reg   <= ended_enter || (ended_count_reg != {{SLOT_W{1'b0}}, 1'b1});
    end
  end

  assign busy = lane_busy_reg || state_queue_valid_reg[0] || counter_queue_valid_reg[0] ||
      ended_any_reg;

endmodule
