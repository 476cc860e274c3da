module bln_timer_wheel_checker (
    input logic          clk,
    input logic          rst,
    input logic [  15:0] now,
    input logic          s_arm_valid,
    input logic          s_arm_ready,
    input logic          s_arm_owner,
    input logic [   9:0] s_arm_slot,
    input logic [  15:0] s_arm_deadline,
    input logic          m_exp_valid,
    input logic          m_exp_ready,
    input logic          m_exp_owner,
    input logic [   9:0] m_exp_slot,
    input logic [  15:0] m_exp_time,
    input logic [   2:0] state_reg,
    input logic [  15:0] wheel_time_reg,
    input logic [ 255:0] nonempty_reg,
    input logic [2047:0] linked_reg,
    input logic          arm_a_valid_reg,
    input logic          arm_b_valid_reg,
    input logic          arm_b_append_reg,
    input logic [  10:0] arm_b_link_reg,
    input logic [   7:0] arm_b_bucket_reg,
    input logic          visit_active_reg,
    input logic          visit_held
);

  localparam logic [2:0] ST_FIND = 3'd2;
  localparam logic [2:0] ST_DECIDE = 3'd3;
  localparam logic [2:0] ST_VISIT = 3'd4;

  // a deadline that has passed may still wait this long at the port
  localparam logic [15:0] ARM_LATE_LIMIT = 16'd256;

  wire [15:0] exp_age = now - m_exp_time;
  wire [15:0] wheel_lead = wheel_time_reg - now;
  wire [15:0] arm_lead = s_arm_deadline - now;
  wire [15:0] arm_late = now - s_arm_deadline;

  // handshakes
  a_arm_held :
  assert property (@(posedge clk) disable iff (rst)
      s_arm_valid && !s_arm_ready |=> s_arm_valid && $stable(
      {s_arm_owner, s_arm_slot, s_arm_deadline}
  ));
  a_exp_held :
  assert property (@(posedge clk) disable iff (rst)
      m_exp_valid && !m_exp_ready |=> m_exp_valid && $stable(
      {m_exp_owner, m_exp_slot, m_exp_time}
  ));
  // deadlines 2^15 ticks or more ahead read as passed in serial order, so none is armed
  a_arm_not_far_ahead :
  assert property (@(posedge clk) disable iff (rst)
      s_arm_valid |-> !arm_lead[15] || arm_late <= ARM_LATE_LIMIT);
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !s_arm_ready && !m_exp_valid);

  // expiries
  a_exp_not_early :
  assert property (@(posedge clk) disable iff (rst) m_exp_valid |-> !exp_age[15]);
  a_exp_still_linked :
  assert property (@(posedge clk) disable iff (rst) m_exp_valid |-> linked_reg[{
    m_exp_owner, m_exp_slot
  }]);

  // wheel and search
  a_wheel_at_most_one_ahead :
  assert property (@(posedge clk) disable iff (rst) wheel_lead == 16'd0 || wheel_lead == 16'd1 || wheel_lead[15]);
  a_bitmap_still_during_search :
  assert property (@(posedge clk) disable iff (rst)
      state_reg == ST_FIND || state_reg == ST_DECIDE |-> $stable(
      nonempty_reg
  ));
  a_wheel_moves_with_arms_drained :
  assert property (@(posedge clk) disable iff (rst) !$stable(
      wheel_time_reg
  ) && !$past(
      rst
  ) |-> $past(
      !arm_a_valid_reg && !arm_b_valid_reg
  ));
  a_visit_share :
  assert property (@(posedge clk) disable iff (rst) visit_held && $past(
      visit_held
  ) |-> !$past(
      visit_held, 2
  ));
  a_arm_refused_while_held :
  assert property (@(posedge clk) disable iff (rst) visit_held |-> !s_arm_ready);
  a_visit_state :
  assert property (@(posedge clk) disable iff (rst) visit_active_reg == (state_reg == ST_VISIT));

  // linking
  a_link_once :
  assert property (@(posedge clk) disable iff (rst) arm_b_valid_reg |-> !linked_reg[arm_b_link_reg]);
  a_append_matches_bitmap :
  assert property (@(posedge clk) disable iff (rst)
      arm_b_valid_reg |-> arm_b_append_reg == nonempty_reg[arm_b_bucket_reg]);

endmodule

bind bln_timer_wheel bln_timer_wheel_checker u_timer_wheel_checker (
    .clk             (clk),
    .rst             (rst),
    .now             (now),
    .s_arm_valid     (s_arm_valid),
    .s_arm_ready     (s_arm_ready),
    .s_arm_owner     (s_arm_owner),
    .s_arm_slot      (s_arm_slot),
    .s_arm_deadline  (s_arm_deadline),
    .m_exp_valid     (m_exp_valid),
    .m_exp_ready     (m_exp_ready),
    .m_exp_owner     (m_exp_owner),
    .m_exp_slot      (m_exp_slot),
    .m_exp_time      (m_exp_time),
    .state_reg       (state_reg),
    .wheel_time_reg  (wheel_time_reg),
    .nonempty_reg    (nonempty_reg),
    .linked_reg      (linked_reg),
    .arm_a_valid_reg (arm_a_valid_reg),
    .arm_b_valid_reg (arm_b_valid_reg),
    .arm_b_append_reg(arm_b_append_reg),
    .arm_b_link_reg  (arm_b_link_reg),
    .arm_b_bucket_reg(arm_b_bucket_reg),
    .visit_active_reg(visit_active_reg),
    .visit_held      (visit_held)
);

module bln_timer_wheel_ledger_checker #(
    parameter SLOT_W = 10,
    parameter TIME_W = 16,
    parameter LINKS = 2048,
    parameter WAIT_LIMIT = LINKS + 16
) (
    input logic              clk,
    input logic              rst,
    input logic [TIME_W-1:0] now,
    input logic              s_arm_valid,
    input logic              s_arm_ready,
    input logic              s_arm_owner,
    input logic [SLOT_W-1:0] s_arm_slot,
    input logic [TIME_W-1:0] s_arm_deadline,
    input logic              m_exp_valid,
    input logic              m_exp_ready,
    input logic              m_exp_owner,
    input logic [SLOT_W-1:0] m_exp_slot,
    input logic              busy
);

  localparam LINK_W = SLOT_W + 1;

  // armed links, a second arm of an armed link is dropped
  wire  [LINK_W-1:0] arm_link = {s_arm_owner, s_arm_slot};
  wire  [LINK_W-1:0] exp_link = {m_exp_owner, m_exp_slot};
  wire               arm_accept = s_arm_valid && s_arm_ready;
  wire               exp_taken = m_exp_valid && m_exp_ready;

  logic [ LINKS-1:0] armed_reg;

  wire  [ LINKS-1:0] armed_left = armed_reg & ~(exp_taken ? (LINKS'(1) << exp_link) : '0);
  wire               arm_new = arm_accept && !armed_left[arm_link];

  always_ff @(posedge clk) begin
    if (rst) armed_reg <= '0;
    else armed_reg <= armed_left | (arm_new ? (LINKS'(1) << arm_link) : '0);
  end

  // one watched timer at a time, the next one armed, and the cycles it waits past its deadline
  // with neither an arm nor a stalled expiry in the way
  logic              watch_valid_reg;
  logic [LINK_W-1:0] watch_link_reg;
  logic [TIME_W-1:0] watch_deadline_reg;
  logic [      15:0] watch_wait_reg;

  wire  [TIME_W-1:0] watch_late = now - watch_deadline_reg;
  wire watch_overdue = watch_valid_reg && !watch_late[TIME_W-1];
  wire watch_done = watch_valid_reg && exp_taken && (exp_link == watch_link_reg);
  wire watch_start = !watch_valid_reg && arm_new;
  wire watch_held_off = arm_accept || (m_exp_valid && !m_exp_ready);

  always_ff @(posedge clk) begin
    if (rst) begin
      watch_valid_reg <= 1'b0;
      watch_wait_reg  <= '0;
    end else begin
      if (watch_start) begin
        watch_valid_reg    <= 1'b1;
        watch_link_reg     <= arm_link;
        watch_deadline_reg <= s_arm_deadline;
      end else if (watch_done) begin
        watch_valid_reg <= 1'b0;
      end
      if (watch_overdue && !watch_done && !watch_held_off) watch_wait_reg <= watch_wait_reg + 16'd1;
      else watch_wait_reg <= '0;
    end
  end

  // no armed timer lost, and no expiry of one that is not armed
  a_wheel_expiry_armed :
  assert property (@(posedge clk) disable iff (rst) m_exp_valid |-> armed_reg[exp_link]);
  a_wheel_idle_empty :
  assert property (@(posedge clk) disable iff (rst) !busy |-> armed_reg == '0);
  a_wheel_watch_expires :
  assert property (@(posedge clk) disable iff (rst) watch_wait_reg < WAIT_LIMIT);

endmodule

bind bln_timer_wheel bln_timer_wheel_ledger_checker #(
    .SLOT_W(SLOT_W),
    .TIME_W(TIME_W),
    .LINKS (LINKS)
) u_timer_wheel_ledger_checker (
    .clk           (clk),
    .rst           (rst),
    .now           (now),
    .s_arm_valid   (s_arm_valid),
    .s_arm_ready   (s_arm_ready),
    .s_arm_owner   (s_arm_owner),
    .s_arm_slot    (s_arm_slot),
    .s_arm_deadline(s_arm_deadline),
    .m_exp_valid   (m_exp_valid),
    .m_exp_ready   (m_exp_ready),
    .m_exp_owner   (m_exp_owner),
    .m_exp_slot    (m_exp_slot),
    .busy          (busy)
);
