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
