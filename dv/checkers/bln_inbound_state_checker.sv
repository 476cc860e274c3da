`include "bln_defs.vh"

module bln_inbound_state_checker #(
    parameter GEV_W = 108,
    parameter GOP_W = 68
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      s_iop_valid,
    input logic                      s_iop_ready,
    input logic [    `BLN_IOP_W-1:0] s_iop_data,
    input logic                      s_gop_valid,
    input logic                      s_gop_ready,
    input logic [         GOP_W-1:0] s_gop_data,
    input logic                      m_gev_valid,
    input logic                      m_gev_ready,
    input logic [         GEV_W-1:0] m_gev_data,
    input logic                      m_prom_valid,
    input logic                      m_prom_ready,
    input logic [         GEV_W-1:0] m_prom_data,
    input logic                      admit,
    input logic [               3:0] admit_kind,
    input logic                      m_rel_valid,
    input logic                      m_rel_ready,
    input logic [    `BLN_REL_W-1:0] m_rel_data,
    input logic                      m_creq_valid,
    input logic                      m_creq_ready,
    input logic [   `BLN_CREQ_W-1:0] m_creq_data,
    input logic                      m_rxd_valid,
    input logic                      m_rxd_ready,
    input logic [    `BLN_RXD_W-1:0] m_rxd_data,
    input logic                      m_cpl_valid,
    input logic                      m_cpl_ready,
    input logic [    `BLN_CPL_W-1:0] m_cpl_data,
    input logic                      init_done,
    input logic                      busy,
    input logic                      row_read,
    input logic                      row_write,
    input logic                      bitmap_read,
    input logic                      bitmap_write,
    input logic                      s1_valid,
    input logic                      s1_forward,
    input logic [   `BLN_SLOT_W-1:0] s1_slot,
    input logic                      s2_valid,
    input logic [   `BLN_SLOT_W-1:0] s2_slot,
    input logic                      s3_valid,
    input logic                      s6_valid,
    input logic [               3:0] s6_kind,
    input logic                      s6_regrant,
    input logic                      s6_waiting,
    input logic                      ev_busy_sent,
    input logic                      search_found,
    input logic [  `BLN_PKT_IDX_W:0] search_bound,
    input logic [`BLN_PKT_IDX_W-1:0] search_first,
    input logic [`BLN_MSG_LEN_W-1:0] gap_bytes,
    input logic [`BLN_MSG_LEN_W-1:0] gap_start,
    input logic [`BLN_MSG_LEN_W-1:0] gap_end,
    input logic [`BLN_MSG_LEN_W-1:0] s6_msg_len,
    input logic                      s6_resend,
    input logic                      m_tarm_valid,
    input logic                      m_tarm_ready,
    input logic [   `BLN_SLOT_W-1:0] m_tarm_slot,
    input logic [   `BLN_TIME_W-1:0] m_tarm_deadline,
    input logic                      s_texp_valid,
    input logic                      s_texp_ready,
    input logic [   `BLN_SLOT_W-1:0] s_texp_slot,
    input logic [   `BLN_TIME_W-1:0] s_texp_time,
    input logic                      scan_valid,
    input logic                      scan_take
);

  localparam [3:0] KIND_TIMER = 4'd9;
  localparam [3:0] KIND_SCAN = 4'd10;

  // handshakes, checked from cycles that were out of reset, since both sides drop their valids in reset
  // input handshake, the classifier's side
  a_iop_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_iop_valid && !s_iop_ready |=> s_iop_valid && $stable(
      s_iop_data
  ));
  a_gop_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_gop_valid && !s_gop_ready |=> s_gop_valid && $stable(
      s_gop_data
  ));
  a_gev_held :
  assert property (@(posedge clk) disable iff (rst)
      m_gev_valid && !m_gev_ready |=> m_gev_valid && $stable(
      m_gev_data
  ));
  a_prom_held :
  assert property (@(posedge clk) disable iff (rst)
      m_prom_valid && !m_prom_ready |=> m_prom_valid && $stable(
      m_prom_data
  ));

  a_scan_first :
  assert property (@(posedge clk) disable iff (rst) scan_valid |-> !s_texp_ready);
  a_scan_taken_valid :
  assert property (@(posedge clk) disable iff (rst) scan_take |-> scan_valid && admit);

  // timer wheel handshakes
  a_texp_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_texp_valid && !s_texp_ready |=> s_texp_valid && $stable(
      s_texp_slot
  ) && $stable(
      s_texp_time
  ));
  a_tarm_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_tarm_valid && !m_tarm_ready |=> m_tarm_valid && $stable(
      m_tarm_slot
  ) && $stable(
      m_tarm_deadline
  ));

  a_answer_per_read :
  assert property (@(posedge clk) disable iff (rst) m_prom_valid |-> m_prom_data[1:0] == 2'd0);

  // output handshakes
  a_rel_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_rel_valid && !m_rel_ready |=> m_rel_valid && $stable(
      m_rel_data
  ));
  a_creq_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_creq_valid && !m_creq_ready |=> m_creq_valid && $stable(
      m_creq_data
  ));
  a_rxd_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_rxd_valid && !m_rxd_ready |=> m_rxd_valid && $stable(
      m_rxd_data
  ));
  a_cpl_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_cpl_valid && !m_cpl_ready |=> m_cpl_valid && $stable(
      m_cpl_data
  ));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {
        s_iop_ready,
        s_gop_ready,
        s_texp_ready,
        m_gev_valid,
        m_prom_valid,
        m_rel_valid,
        m_creq_valid,
        m_rxd_valid,
        m_cpl_valid,
        m_tarm_valid,
        init_done,
        busy
      }
  ));

  // init
  a_nothing_before_init :
  assert property (@(posedge clk) disable iff (rst) (s_iop_ready || s_gop_ready || s_texp_ready) |-> init_done);
  a_init_stays :
  assert property (@(posedge clk) disable iff (rst) init_done |=> init_done);
  a_idle_after_reset :
  assert property (@(posedge clk) rst |=> !s_iop_ready && !s_gop_ready && !s_texp_ready && !m_gev_valid &&
      !m_prom_valid && !m_rel_valid && !m_creq_valid && !m_rxd_valid && !m_cpl_valid && !m_tarm_valid &&
      !init_done);

  // admission
  a_known_kind :
  assert property (@(posedge clk) disable iff (rst)
      admit |-> admit_kind >= `BLN_IOP_NEW && admit_kind <= KIND_SCAN);
  a_admit_other_slot :
  assert property (@(posedge clk) disable iff (rst) s1_valid && s2_valid |-> s1_slot != s2_slot);
  c_admit_back_to_back :
  cover property (@(posedge clk) disable iff (rst) admit && s1_valid);

  a_write_after_init :
  assert property (@(posedge clk) disable iff (rst) (row_write || bitmap_write) |-> init_done);

  // forwarding source is in the write stage
  a_forward_source :
  assert property (@(posedge clk) disable iff (rst) s1_valid && s1_forward |-> s3_valid);

  // answers that repeat the grant or wait come from a PROBE or a NOT_SENT, and never meet a search
  a_answer_kind :
  assert property (@(posedge clk) disable iff (rst)
      s6_valid && (s6_regrant || s6_waiting) |-> (s6_kind == `BLN_IOP_PROBE || s6_kind == `BLN_IOP_NOT_SENT) &&
      !s6_resend && !(s6_regrant && s6_waiting));
  a_waiting_probe :
  assert property (@(posedge clk) disable iff (rst) s6_valid && s6_waiting |-> s6_kind == `BLN_IOP_PROBE);

  // every BUSY WAITING is counted once, three stages before its record
  a_waiting_counted :
  assert property (@(posedge clk) disable iff (rst) ev_busy_sent |-> ##3 s6_valid && s6_waiting);
  a_waiting_count_source :
  assert property (@(posedge clk) disable iff (rst) s6_valid && s6_waiting |-> $past(
      ev_busy_sent, 3
  ));
  a_resend_by_timer :
  assert property (@(posedge clk) disable iff (rst) s6_valid && s6_resend |-> s6_kind == KIND_TIMER);

  // a RESEND names whole packets: aligned start, end aligned or at the length
  a_resend_range :
  assert property (@(posedge clk) disable iff (rst)
      s6_valid && s6_resend |-> gap_start[`BLN_MTU_LOG2-1:0] == 0 && gap_bytes != 0 &&
      gap_end <= s6_msg_len && (gap_end[`BLN_MTU_LOG2-1:0] == 0 || gap_end == s6_msg_len));
  a_gap_nonempty :
  assert property (@(posedge clk) disable iff (rst)
      s6_valid && s6_resend |-> {1'b0, search_first} < search_bound && gap_bytes != 0);

  // every descriptor names the incarnation its message was numbered under, which is never 0
  a_rxd_incarnation :
  assert property (@(posedge clk) disable iff (rst)
      m_rxd_valid |-> m_rxd_data[`BLN_RXD_SRC_INC] != 0 && m_rxd_data[`BLN_RXD_RSVD] == 0);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (rst)
      !busy |-> !m_rel_valid && !m_creq_valid && !m_rxd_valid && !m_cpl_valid && !m_gev_valid &&
      !m_prom_valid && !s6_valid);

endmodule

module bln_inbound_output_checker #(
    parameter RXD_DEPTH    = 16,
    parameter CREQ_DEPTH   = 8,
    parameter CPL_DEPTH    = 4,
    parameter REL_DEPTH    = 8,
    parameter RXD_COUNT_W  = 5,
    parameter CREQ_COUNT_W = 4,
    parameter CPL_COUNT_W  = 3,
    parameter REL_COUNT_W  = 4,
    parameter GEV_DEPTH    = 8,
    parameter PROM_DEPTH   = 2,
    parameter GEV_COUNT_W  = 4,
    parameter PROM_COUNT_W = 2,
    parameter TARM_DEPTH   = 8,
    parameter SCAN_DEPTH   = 4,
    parameter TARM_COUNT_W = 4,
    parameter SCAN_COUNT_W = 3
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    rxd_push,
    input logic                    rxd_accept,
    input logic                    s_creq_valid,
    input logic                    creq_accept,
    input logic                    s_valid,
    input logic                    s_held_rxd,
    input logic                    s_held_creq,
    input logic                    s_held_cpl,
    input logic                    s_event_held,
    input logic                    s_end_valid,
    input logic                    s_cpl_valid,
    input logic                    cpl_accept,
    input logic                    s_rel_valid,
    input logic                    rel_accept,
    input logic [ RXD_COUNT_W-1:0] rxd_count,
    input logic [ RXD_COUNT_W-1:0] rxd_reserved,
    input logic [CREQ_COUNT_W-1:0] creq_count,
    input logic [CREQ_COUNT_W-1:0] creq_reserved,
    input logic [ CPL_COUNT_W-1:0] cpl_count,
    input logic [ CPL_COUNT_W-1:0] cpl_reserved,
    input logic [ REL_COUNT_W-1:0] rel_count,
    input logic [ REL_COUNT_W-1:0] rel_reserved,
    input logic                    s_event_valid,
    input logic                    gev_accept,
    input logic                    s_promote_valid,
    input logic                    prom_accept,
    input logic [ GEV_COUNT_W-1:0] gev_count,
    input logic [ GEV_COUNT_W-1:0] gev_reserved,
    input logic [PROM_COUNT_W-1:0] prom_count,
    input logic [PROM_COUNT_W-1:0] prom_reserved,
    input logic                    s_arm_valid,
    input logic                    tarm_accept,
    input logic                    s_scan_valid,
    input logic                    scan_accept,
    input logic [TARM_COUNT_W-1:0] tarm_count,
    input logic [TARM_COUNT_W-1:0] tarm_reserved,
    input logic [SCAN_COUNT_W-1:0] scan_count,
    input logic [SCAN_COUNT_W-1:0] scan_reserved,
    input logic                    room_expiry
);

  // the pipeline never waits after admission
  a_rxd_room :
  assert property (@(posedge clk) disable iff (rst) rxd_push |-> rxd_accept);
  a_creq_room :
  assert property (@(posedge clk) disable iff (rst) s_creq_valid |-> creq_accept);
  a_cpl_room :
  assert property (@(posedge clk) disable iff (rst) s_cpl_valid |-> cpl_accept);

  // only an op that reserved a completion entry at admission ends its message
  a_end_reserved :
  assert property (@(posedge clk) disable iff (rst) (s_end_valid || s_cpl_valid) |-> s_valid && s_held_cpl);

  // every record that reaches an output was reserved at admission
  a_rxd_reserved :
  assert property (@(posedge clk) disable iff (rst) rxd_push |-> s_valid && s_held_rxd);
  a_creq_reserved :
  assert property (@(posedge clk) disable iff (rst) s_creq_valid |-> s_valid && s_held_creq);
  a_gev_reserved :
  assert property (@(posedge clk) disable iff (rst) s_event_valid |-> s_event_held);

  // an expiry waits for the queues that drain into other units, never for one behind an output
  a_expiry_room :
  assert property (@(posedge clk) disable iff (rst)
      rel_count + rel_reserved < REL_DEPTH && tarm_count + tarm_reserved < TARM_DEPTH &&
      scan_count + scan_reserved < SCAN_DEPTH |-> room_expiry);
  a_end_with_completion :
  assert property (@(posedge clk) disable iff (rst) s_end_valid == s_cpl_valid);
  a_rel_room :
  assert property (@(posedge clk) disable iff (rst) s_rel_valid |-> rel_accept);
  a_gev_room :
  assert property (@(posedge clk) disable iff (rst) s_event_valid |-> gev_accept);
  a_prom_room :
  assert property (@(posedge clk) disable iff (rst) s_promote_valid |-> prom_accept);
  a_gev_bound :
  assert property (@(posedge clk) disable iff (rst) gev_count + gev_reserved <= GEV_DEPTH);
  a_prom_bound :
  assert property (@(posedge clk) disable iff (rst) prom_count + prom_reserved <= PROM_DEPTH);
  a_tarm_room :
  assert property (@(posedge clk) disable iff (rst) s_arm_valid |-> tarm_accept);
  a_scan_room :
  assert property (@(posedge clk) disable iff (rst) s_scan_valid |-> scan_accept);
  a_tarm_bound :
  assert property (@(posedge clk) disable iff (rst) tarm_count + tarm_reserved <= TARM_DEPTH);
  a_scan_bound :
  assert property (@(posedge clk) disable iff (rst) scan_count + scan_reserved <= SCAN_DEPTH);

  // queued plus promised records fit
  a_rxd_bound :
  assert property (@(posedge clk) disable iff (rst) rxd_count + rxd_reserved <= RXD_DEPTH);
  a_creq_bound :
  assert property (@(posedge clk) disable iff (rst) creq_count + creq_reserved <= CREQ_DEPTH);
  a_cpl_bound :
  assert property (@(posedge clk) disable iff (rst) cpl_count + cpl_reserved <= CPL_DEPTH);
  a_rel_bound :
  assert property (@(posedge clk) disable iff (rst) rel_count + rel_reserved <= REL_DEPTH);

endmodule

module bln_inbound_admit_checker (
    input logic clk,
    input logic rst,
    input logic gop_free,
    input logic s_iop_valid,
    input logic s_iop_ready,
    input logic s_gop_valid,
    input logic s_gop_ready,
    input logic admit_timer,
    input logic gop_room,
    input logic share_due,
    input logic gop_first,
    input logic timer_wants,
    input logic timer_due
);

  // one admission a cycle, and the scheduler's and the timer's turn after three others while they waited
  a_one_admission :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {s_iop_valid && s_iop_ready, s_gop_valid && s_gop_ready, admit_timer}
  ));
  a_scheduler_share :
  assert property (@(posedge clk) disable iff (rst)
      s_gop_valid && gop_room && share_due && gop_free |-> s_gop_ready);
  a_timer_share :
  assert property (@(posedge clk) disable iff (rst)
      timer_wants && timer_due && !gop_first |-> admit_timer);

endmodule

bind bln_inbound_admit bln_inbound_admit_checker u_inbound_admit_checker (
    .clk        (clk),
    .rst        (rst),
    .gop_free   (gop_free),
    .s_iop_valid(s_iop_valid),
    .s_iop_ready(s_iop_ready),
    .s_gop_valid(s_gop_valid),
    .s_gop_ready(s_gop_ready),
    .admit_timer(admit_timer),
    .gop_room   (gop_room),
    .share_due  (share_due),
    .gop_first  (gop_first),
    .timer_wants(timer_wants),
    .timer_due  (timer_due)
);

module bln_inbound_buffer_checker #(
    parameter ROW_W    = 249,
    parameter BITMAP_W = 256,
    parameter ENTRIES  = 6
) (
    input logic                            clk,
    input logic                            rst,
    input logic                            init_done,
    input logic [         `BLN_SLOT_W-1:0] init_slot,
    input logic                            row_read,
    input logic                            bitmap_read,
    input logic [         `BLN_SLOT_W-1:0] read_slot,
    input logic                            s1_valid,
    input logic [               ROW_W-1:0] stored_row,
    input logic [            BITMAP_W-1:0] stored_bitmap,
    input logic                            row_write,
    input logic                            bitmap_write,
    input logic [         `BLN_SLOT_W-1:0] write_slot,
    input logic [               ROW_W-1:0] write_row,
    input logic [            BITMAP_W-1:0] write_bitmap,
    input logic [`BLN_POSTED_COUNT_W-1:0]  row_held_next,
    input logic [                   2:0]  row_writers_next,
    input logic [`BLN_POSTED_COUNT_W-1:0]  bitmap_held_next,
    input logic [                   2:0]  bitmap_writers_next,
    input logic                            row_room,
    input logic                            bitmap_room
);

  localparam SLOTS = `BLN_N_SLOTS;

  // room for every op in flight that may still write, so no write meets a full buffer
  a_row_buffer_room :
  assert property (@(posedge clk) disable iff (rst) row_held_next + row_writers_next <= ENTRIES);
  a_bitmap_buffer_room :
  assert property (@(posedge clk) disable iff (rst) bitmap_held_next + bitmap_writers_next <= ENTRIES);
  c_row_buffer_full :
  cover property (@(posedge clk) disable iff (rst) init_done && !row_room);
  c_bitmap_buffer_full :
  cover property (@(posedge clk) disable iff (rst) init_done && !bitmap_room);

  // every row and bitmap as the ops before it left them
  logic [ROW_W-1:0] row_shadow[SLOTS];
  logic [BITMAP_W-1:0] bitmap_shadow[SLOTS];
  logic [SLOTS-1:0] bitmap_known_reg;
  logic row_check_reg;
  logic bitmap_check_reg;
  logic [`BLN_SLOT_W-1:0] check_slot_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      bitmap_known_reg <= '0;
      row_check_reg    <= 1'b0;
      bitmap_check_reg <= 1'b0;
    end else begin
      row_check_reg    <= row_read && init_done;
      bitmap_check_reg <= bitmap_read;
      check_slot_reg   <= read_slot;
      if (!init_done) row_shadow[init_slot] <= '0;
      if (row_write) row_shadow[write_slot] <= write_row;
      if (bitmap_write) begin
        bitmap_shadow[write_slot]    <= write_bitmap;
        bitmap_known_reg[write_slot] <= 1'b1;
      end
    end
  end

  // the op two ahead writes while this one is at stage 1 and reaches it by forwarding
  wire row_landing = row_write && write_slot == check_slot_reg;
  wire bitmap_landing = bitmap_write && write_slot == check_slot_reg;
  wire [ROW_W-1:0] row_expected = row_landing ? write_row : row_shadow[check_slot_reg];
  wire [BITMAP_W-1:0] bitmap_expected = bitmap_landing ? write_bitmap : bitmap_shadow[check_slot_reg];

  a_row_read_latest :
  assert property (@(posedge clk) disable iff (rst) s1_valid && row_check_reg |-> stored_row == row_expected);
  a_bitmap_read_latest :
  assert property (@(posedge clk) disable iff (rst)
      s1_valid && bitmap_check_reg && (bitmap_known_reg[check_slot_reg] || bitmap_landing) |->
      stored_bitmap == bitmap_expected);

endmodule

bind bln_inbound_state bln_inbound_buffer_checker #(
    .ROW_W   (ROW_W),
    .BITMAP_W(BITMAP_W),
    .ENTRIES (`BLN_POSTED_ENTRIES)
) u_inbound_buffer_checker (
    .clk                (clk),
    .rst                (rst),
    .init_done          (init_done_reg),
    .init_slot          (init_slot_reg),
    .row_read           (row_read),
    .bitmap_read        (bitmap_read),
    .read_slot          (in_slot),
    .s1_valid           (s1_valid_reg),
    .stored_row         (stored_row),
    .stored_bitmap      (stored_bitmap),
    .row_write          (row_write),
    .bitmap_write       (bitmap_write),
    .write_slot         (s3_slot),
    .write_row          (s3_row_reg),
    .write_bitmap       (s3_bitmap_reg),
    .row_held_next      (row_held_next),
    .row_writers_next   (row_writers_next),
    .bitmap_held_next   (bitmap_held_next),
    .bitmap_writers_next(bitmap_writers_next),
    .row_room           (row_room_reg),
    .bitmap_room        (bitmap_room_reg)
);

bind bln_inbound_state bln_inbound_state_checker #(
    .GEV_W(GEV_W),
    .GOP_W(GOP_W)
) u_inbound_state_checker (
    .clk            (clk),
    .rst            (rst),
    .s_iop_valid    (s_iop_valid),
    .s_iop_ready    (s_iop_ready),
    .s_iop_data     (s_iop_data),
    .s_gop_valid    (s_gop_valid),
    .s_gop_ready    (s_gop_ready),
    .s_gop_data     (s_gop_data),
    .m_gev_valid    (m_gev_valid),
    .m_gev_ready    (m_gev_ready),
    .m_gev_data     (m_gev_data),
    .m_prom_valid   (m_prom_valid),
    .m_prom_ready   (m_prom_ready),
    .m_prom_data    (m_prom_data),
    .admit          (admit),
    .admit_kind     (in_kind),
    .m_rel_valid    (m_rel_valid),
    .m_rel_ready    (m_rel_ready),
    .m_rel_data     (m_rel_data),
    .m_creq_valid   (m_creq_valid),
    .m_creq_ready   (m_creq_ready),
    .m_creq_data    (m_creq_data),
    .m_rxd_valid    (m_rxd_valid),
    .m_rxd_ready    (m_rxd_ready),
    .m_rxd_data     (m_rxd_data),
    .m_cpl_valid    (m_cpl_valid),
    .m_cpl_ready    (m_cpl_ready),
    .m_cpl_data     (m_cpl_data),
    .init_done      (init_done),
    .busy           (busy),
    .row_read       (row_read),
    .row_write      (row_write),
    .bitmap_read    (bitmap_read),
    .bitmap_write   (bitmap_write),
    .s1_valid       (s1_valid_reg),
    .s1_forward     (s1_forward_reg),
    .s1_slot        (s1_slot),
    .s2_valid       (s2_valid_reg),
    .s2_slot        (s2_slot),
    .s3_valid       (s3_valid),
    .s6_valid       (s6_valid),
    .s6_kind        (s6_kind),
    .s6_regrant     (s6_regrant),
    .s6_waiting     (s6_waiting),
    .ev_busy_sent   (ev_busy_sent),
    .search_found   (search_found),
    .search_bound   (search_bound),
    .search_first   (search_first),
    .gap_bytes      (gap_bytes),
    .gap_start      (gap_start),
    .gap_end        (gap_end),
    .s6_msg_len     (s6_msg_len),
    .s6_resend      (s6_resend),
    .m_tarm_valid   (m_tarm_valid),
    .m_tarm_ready   (m_tarm_ready),
    .m_tarm_slot    (m_tarm_slot),
    .m_tarm_deadline(m_tarm_deadline),
    .s_texp_valid   (s_texp_valid),
    .s_texp_ready   (s_texp_ready),
    .s_texp_slot    (s_texp_slot),
    .s_texp_time    (s_texp_time),
    .scan_valid     (scan_valid),
    .scan_take      (scan_take)
);

bind bln_inbound_output bln_inbound_output_checker #(
    .RXD_DEPTH   (RXD_DEPTH),
    .CREQ_DEPTH  (CREQ_DEPTH),
    .CPL_DEPTH   (CPL_DEPTH),
    .REL_DEPTH   (REL_DEPTH),
    .RXD_COUNT_W (RXD_COUNT_W),
    .CREQ_COUNT_W(CREQ_COUNT_W),
    .CPL_COUNT_W (CPL_COUNT_W),
    .REL_COUNT_W (REL_COUNT_W),
    .GEV_DEPTH   (GEV_DEPTH),
    .PROM_DEPTH  (PROM_DEPTH),
    .GEV_COUNT_W (GEV_COUNT_W),
    .PROM_COUNT_W(PROM_COUNT_W),
    .TARM_DEPTH  (TARM_DEPTH),
    .SCAN_DEPTH  (SCAN_DEPTH),
    .TARM_COUNT_W(TARM_COUNT_W),
    .SCAN_COUNT_W(SCAN_COUNT_W)
) u_inbound_output_checker (
    .clk            (clk),
    .rst            (rst),
    .rxd_push       (rxd_push),
    .rxd_accept     (rxd_accept),
    .s_creq_valid   (s_creq_valid),
    .creq_accept    (creq_accept),
    .s_valid        (s_valid),
    .s_held_rxd     (s_held_rxd),
    .s_held_creq    (s_held_creq),
    .s_held_cpl     (s_held_cpl),
    .s_event_held   (s_event_held),
    .s_end_valid    (s_end_valid),
    .s_cpl_valid    (s_cpl_valid),
    .cpl_accept     (cpl_accept),
    .s_rel_valid    (s_rel_valid),
    .rel_accept     (rel_accept),
    .rxd_count      (rxd_count),
    .rxd_reserved   (rxd_reserved_reg),
    .creq_count     (creq_count),
    .creq_reserved  (creq_reserved_reg),
    .cpl_count      (cpl_count),
    .cpl_reserved   (cpl_reserved_reg),
    .rel_count      (rel_count),
    .rel_reserved   (rel_reserved_reg),
    .s_event_valid  (s_event_valid),
    .gev_accept     (gev_accept),
    .s_promote_valid(s_promote_valid),
    .prom_accept    (prom_accept),
    .gev_count      (gev_count),
    .gev_reserved   (gev_reserved_reg),
    .prom_count     (prom_count),
    .prom_reserved  (prom_reserved_reg),
    .s_arm_valid    (s_arm_valid),
    .tarm_accept    (tarm_accept),
    .s_scan_valid   (s_scan_valid),
    .scan_accept    (scan_accept),
    .tarm_count     (tarm_count),
    .tarm_reserved  (tarm_reserved_reg),
    .scan_count     (scan_count),
    .scan_reserved  (scan_reserved_reg),
    .room_expiry    (room_expiry)
);

module bln_inbound_expiry_checker #(
    parameter ROW_W        = 249,
    parameter ROW_DEADLINE = 0
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   s2_valid,
    input logic                   s2_issue,
    input logic                   s2_rounds_spent,
    input logic                   s2_scheduled,
    input logic                   s2_held_rxd,
    input logic                   s2_held_creq,
    input logic                   s2_held_cpl,
    input logic                   s2_held_event,
    input logic                   s2_postpone,
    input logic                   s2_scan_start,
    input logic                   s2_timeout,
    input logic                   s2_event,
    input logic                   s2_arm,
    input logic [      ROW_W-1:0] s2_row,
    input logic [      ROW_W-1:0] s2_next_row,
    input logic [`BLN_TIME_W-1:0] s2_drain_deadline,
    input logic                   s3_valid,
    input logic                   s3_arm,
    input logic [`BLN_TIME_W-1:0] s3_arm_deadline,
    input logic                   s3_event_valid,
    input logic                   s3_bitmap_write,
    input logic                   s6_valid,
    input logic                   s6_verdict,
    input logic                   s6_end,
    input logic                   s6_release,
    input logic                   s6_creq,
    input logic                   s6_resend
);

  localparam [ROW_W-1:0] DEADLINE_MASK = {{(ROW_W - `BLN_TIME_W) {1'b0}}, {`BLN_TIME_W{1'b1}}} << ROW_DEADLINE;

  // a pass goes ahead only with a control request entry, an abort only with every entry it writes
  wire end_entries = s2_held_rxd && s2_held_creq && s2_held_cpl && (s2_held_event || !s2_scheduled);

  a_pass_entries :
  assert property (@(posedge clk) disable iff (rst) s2_valid && s2_scan_start |-> s2_held_creq);
  a_abort_entries :
  assert property (@(posedge clk) disable iff (rst) s2_valid && s2_timeout |-> end_entries);
  a_postpone_cause :
  assert property (@(posedge clk) disable iff (rst)
      s2_valid && s2_issue |-> s2_postpone == (s2_rounds_spent ? !end_entries : !s2_held_creq));

  // a put-off expiry moves its deadline on by DRAIN_TICKS, keeps the rest of the row and writes nothing else
  a_postpone_row :
  assert property (@(posedge clk) disable iff (rst)
      s2_valid && s2_postpone |-> !s2_scan_start && !s2_timeout && !s2_event && s2_arm &&
      (s2_next_row & ~DEADLINE_MASK) == (s2_row & ~DEADLINE_MASK) &&
      s2_next_row[ROW_DEADLINE+:`BLN_TIME_W] == s2_drain_deadline);
  a_postpone_arm :
  assert property (@(posedge clk) disable iff (rst)
      s2_valid && s2_postpone |=> s3_valid && s3_arm && !s3_event_valid && !s3_bitmap_write &&
      s3_arm_deadline == $past(
      s2_drain_deadline
  ));
  wire s6_records = s6_verdict || s6_end || s6_release || s6_creq || s6_resend;

  a_postpone_records :
  assert property (@(posedge clk) disable iff (rst) s2_valid && s2_postpone |-> ##4 s6_valid && !s6_records);

  c_pass_postponed :
  cover property (@(posedge clk) disable iff (rst) s2_valid && s2_postpone && !s2_rounds_spent);
  c_abort_postponed_event :
  cover property (@(posedge clk) disable iff (rst)
      s2_valid && s2_postpone && s2_rounds_spent && s2_held_cpl && !s2_held_event);

endmodule

bind bln_inbound_state bln_inbound_expiry_checker #(
    .ROW_W       (ROW_W),
    .ROW_DEADLINE(ROW_DEADLINE)
) u_inbound_expiry_checker (
    .clk              (clk),
    .rst              (rst),
    .s2_valid         (s2_valid_reg),
    .s2_issue         (s2_issue),
    .s2_rounds_spent  (s2_rounds_spent_reg),
    .s2_scheduled     (s2_scheduled),
    .s2_held_rxd      (s2_held_rxd_reg),
    .s2_held_creq     (s2_held_creq_reg),
    .s2_held_cpl      (s2_held_reg),
    .s2_held_event    (s2_held_event_reg),
    .s2_postpone      (s2_postpone),
    .s2_scan_start    (s2_scan_start),
    .s2_timeout       (s2_timeout),
    .s2_event         (s2_event),
    .s2_arm           (s2_arm),
    .s2_row           (s2_row_reg),
    .s2_next_row      (s2_next_row),
    .s2_drain_deadline(s2_drain_deadline_reg),
    .s3_valid         (s3_valid),
    .s3_arm           (s3_arm_reg),
    .s3_arm_deadline  (s3_arm_deadline_reg),
    .s3_event_valid   (s3_event_valid_reg),
    .s3_bitmap_write  (s3_bitmap_write_reg),
    .s6_valid         (s6_valid),
    .s6_verdict       (s6_info[INFO_VERDICT]),
    .s6_end           (s6_info[INFO_END]),
    .s6_release       (s6_info[INFO_RELEASE]),
    .s6_creq          (s6_creq),
    .s6_resend        (s6_resend)
);

module bln_drain_monitor_checker #(
    parameter LEVELS = 8
) (
    input logic                   clk,
    input logic                   rst,
    input logic [`BLN_TIME_W-1:0] now,
    input logic [       LEVELS:0] fresh,
    input logic [`BLN_TIME_W-1:0] any_stamp,
    input logic [     LEVELS-1:0] drained
);

  // an arrival below a level is one below every level above it and an arrival at all, and nothing lies
  // below level 0
  a_fresh_nested :
  assert property (@(posedge clk) disable iff (rst) (fresh & ~{1'b1, fresh[LEVELS:1]}) == 0 && !fresh[0]);
  a_drained_nested :
  assert property (@(posedge clk) disable iff (rst) (drained & ~{1'b1, drained[LEVELS-1:1]}) == 0);
  a_drained_after_reset :
  assert property (@(posedge clk) rst |=> drained == {LEVELS{1'b1}} && fresh == 0);

  // a stamp is dropped once DRAIN_TICKS old, and now moves by at most one tick a cycle
  logic [`BLN_TIME_W-1:0] any_age;
  assign any_age = now - any_stamp;

  a_fresh_age :
  assert property (@(posedge clk) disable iff (rst) fresh[LEVELS] |-> any_age <= `BLN_DRAIN_TICKS);

endmodule

bind bln_drain_monitor bln_drain_monitor_checker #(
    .LEVELS(LEVELS)
) u_drain_monitor_checker (
    .clk      (clk),
    .rst      (rst),
    .now      (now),
    .fresh    (fresh_reg),
    .any_stamp(stamp_reg[LEVELS]),
    .drained  (drained)
);

module bln_inbound_output_cover (
    input logic                   clk,
    input logic                   rst,
    input logic                   s_valid,
    input logic [            3:0] s_kind,
    input logic                   s_creq_valid,
    input logic [`BLN_CREQ_W-1:0] s_creq_data,
    input logic                   s_rel_valid,
    input logic                   m_rxd_valid,
    input logic                   m_rxd_ready,
    input logic [ `BLN_RXD_W-1:0] m_rxd_data
);

  // a BUSY NOT_SENT past the allowance answered with the grant offset again
  c_resend_not_sent_regrant :
  cover property (@(posedge clk) disable iff (rst)
      s_valid && s_kind == `BLN_IOP_NOT_SENT && s_creq_valid && s_creq_data[`BLN_CREQ_TYPE] == `BLN_TYPE_GRANT);

  // resend rounds run out
  c_timer_rounds_exhausted :
  cover property (@(posedge clk) disable iff (rst)
      m_rxd_valid && m_rxd_ready && m_rxd_data[`BLN_RXD_KIND] == `BLN_RXD_END &&
      m_rxd_data[`BLN_RXD_STATUS] == `BLN_ST_TIMEOUT);

  // a timer operation releases a slot only when its tombstone expires
  c_timer_tombstone_expiry :
  cover property (@(posedge clk) disable iff (rst) s_valid && s_kind == `BLN_IOP_TIMER && s_rel_valid);

endmodule

bind bln_inbound_output bln_inbound_output_cover u_inbound_output_cover (
    .clk         (clk),
    .rst         (rst),
    .s_valid     (s_valid),
    .s_kind      (s_kind),
    .s_creq_valid(s_creq_valid),
    .s_creq_data (s_creq_data),
    .s_rel_valid (s_rel_valid),
    .m_rxd_valid (m_rxd_valid),
    .m_rxd_ready (m_rxd_ready),
    .m_rxd_data  (m_rxd_data)
);

module bln_inbound_state_cover (
    input logic                    clk,
    input logic                    rst,
    input logic [             7:0] drained,
    input logic                    s1_valid,
    input logic                    s2_valid,
    input logic [             3:0] s2_kind,
    input logic [ `BLN_SLOT_W-1:0] s2_slot,
    input logic                    s2_active,
    input logic                    s2_done,
    input logic                    s2_pass,
    input logic                    s2_defer,
    input logic                    s2_scan_start,
    input logic                    s2_drained,
    input logic                    s2_shed,
    input logic                    s2_postpone,
    input logic                    s2_peer_abort,
    input logic                    s2_held,
    input logic                    s6_valid,
    input logic [             3:0] s6_kind,
    input logic [ `BLN_SLOT_W-1:0] s6_slot,
    input logic [`BLN_EP_ID_W-1:0] s6_src_id,
    input logic [  `BLN_MSN_W-1:0] s6_msn,
    input logic                    s6_end,
    input logic                    s6_release
);

  localparam SLOTS = `BLN_N_SLOTS;

  // slots ended by a sender's ACK ABORTED and not yet reused
  logic [SLOTS-1:0] aborted_reg;

  always_ff @(posedge clk) begin
    if (rst) aborted_reg <= '0;
    else if (s2_valid && s2_kind == `BLN_IOP_NEW) aborted_reg[s2_slot] <= 1'b0;
    else if (s2_valid && s2_active && s2_kind == `BLN_IOP_PEER_ABORT) aborted_reg[s2_slot] <= 1'b1;
  end

  c_abort_then_data :
  cover property (@(posedge clk) disable iff (rst)
      s2_valid && s2_kind == `BLN_IOP_DATA && s2_done && aborted_reg[s2_slot]);
  c_abort_then_probe :
  cover property (@(posedge clk) disable iff (rst)
      s2_valid && s2_kind == `BLN_IOP_PROBE && s2_done && aborted_reg[s2_slot]);

  // live slots by src id and MSN, from allocation to release
  logic [SLOTS-1:0] live_reg;
  logic [`BLN_EP_ID_W+`BLN_MSN_W-1:0] key_reg[SLOTS];
  logic paired_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      live_reg   <= '0;
      paired_reg <= 1'b0;
    end else begin
      paired_reg <= 1'b0;
      if (s6_valid && s6_end) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (live_reg[slot] && slot != int'(s6_slot) && key_reg[slot] == {s6_src_id, s6_msn}) paired_reg <= 1'b1;
        end
      end
      if (s6_valid && s6_kind == `BLN_IOP_NEW) begin
        live_reg[s6_slot] <= 1'b1;
        key_reg[s6_slot]  <= {s6_src_id, s6_msn};
      end else if (s6_valid && s6_release) begin
        live_reg[s6_slot] <= 1'b0;
      end
    end
  end

  // an END while another live message has the same src id and MSN
  c_end_pairing :
  cover property (@(posedge clk) disable iff (rst) paired_reg);

  // drained[0] is set only by an idle downlink, so a drained level with level 0 starved was drained by an
  // arrival below it
  logic idle_reg;

  always_ff @(posedge clk) if (s1_valid) idle_reg <= drained[0];

  c_pass_deferred :
  cover property (@(posedge clk) disable iff (rst) s2_valid && s2_pass && s2_defer);
  c_pass_issued_arrival :
  cover property (@(posedge clk) disable iff (rst) s2_valid && s2_scan_start && s2_drained && !idle_reg);
  c_pass_issued_idle :
  cover property (@(posedge clk) disable iff (rst) s2_valid && s2_scan_start && s2_drained && idle_reg);

  // ends that found no completion entry
  c_last_packet_dropped :
  cover property (@(posedge clk) disable iff (rst) s2_valid && s2_shed);
  c_abort_postponed :
  cover property (@(posedge clk) disable iff (rst) s2_valid && s2_postpone);
  c_peer_abort_dropped :
  cover property (@(posedge clk) disable iff (rst) s2_valid && s2_peer_abort && s2_active && !s2_held);

endmodule

bind bln_inbound_state bln_inbound_state_cover u_inbound_state_cover (
    .clk          (clk),
    .rst          (rst),
    .drained      (drained),
    .s1_valid     (s1_valid_reg),
    .s2_valid     (s2_valid_reg),
    .s2_kind      (s2_kind),
    .s2_slot      (s2_slot),
    .s2_active    (s2_active),
    .s2_done      (s2_done),
    .s2_pass      (s2_pass),
    .s2_defer     (s2_defer),
    .s2_scan_start(s2_scan_start),
    .s2_drained   (s2_drained_reg),
    .s2_shed      (s2_shed),
    .s2_postpone  (s2_postpone),
    .s2_peer_abort(s2_peer_abort),
    .s2_held      (s2_held_reg),
    .s6_valid     (s6_valid),
    .s6_kind      (s6_kind),
    .s6_slot      (s6_info[INFO_SLOT+:SLOT_W]),
    .s6_src_id    (s6_src_id),
    .s6_msn       (s6_msn),
    .s6_end       (s6_info[INFO_END]),
    .s6_release   (s6_info[INFO_RELEASE])
);
