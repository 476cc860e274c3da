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
    input logic          arm_b_late_reg,
    input logic [  10:0] arm_b_link_reg,
    input logic [   7:0] arm_b_bucket_reg,
    input logic          late_nonempty_reg,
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
      arm_b_valid_reg |-> arm_b_append_reg == (arm_b_late_reg ? late_nonempty_reg : nonempty_reg[arm_b_bucket_reg]));

endmodule

bind bln_timer_wheel bln_timer_wheel_checker u_timer_wheel_checker (
    .clk              (clk),
    .rst              (rst),
    .now              (now),
    .s_arm_valid      (s_arm_valid),
    .s_arm_ready      (s_arm_ready),
    .s_arm_owner      (s_arm_owner),
    .s_arm_slot       (s_arm_slot),
    .s_arm_deadline   (s_arm_deadline),
    .m_exp_valid      (m_exp_valid),
    .m_exp_ready      (m_exp_ready),
    .m_exp_owner      (m_exp_owner),
    .m_exp_slot       (m_exp_slot),
    .m_exp_time       (m_exp_time),
    .state_reg        (state_reg),
    .wheel_time_reg   (wheel_time_reg),
    .nonempty_reg     (nonempty),
    .linked_reg       (linked),
    .arm_a_valid_reg  (arm_a_valid_reg),
    .arm_b_valid_reg  (arm_b_valid_reg),
    .arm_b_append_reg (arm_b_append_reg),
    .arm_b_late_reg   (arm_b_late_reg),
    .arm_b_link_reg   (arm_b_link_reg),
    .arm_b_bucket_reg (arm_b_bucket_reg),
    .late_nonempty_reg(late_nonempty_reg),
    .visit_active_reg (visit_active_reg),
    .visit_held       (visit_held)
);

module bln_timer_wheel_ledger_checker #(
    parameter SLOT_W = 10,
    parameter TIME_W = 16,
    parameter LINKS = 2048,
    parameter BUCKET_W = 8,
    parameter GROUPS = 16,
    parameter WAIT_LIMIT = LINKS + 16,
    parameter STALL_LIMIT = 2,
    parameter LAG_LIMIT = 1,
    parameter NEAR_LINKS = 4,
    parameter NEAR_TICKS_PER_LINK = 4
) (
    input logic                     clk,
    input logic                     rst,
    input logic [             15:0] cfg_tick_cycles,
    input logic [       TIME_W-1:0] now,
    input logic                     s_arm_valid,
    input logic                     s_arm_ready,
    input logic                     s_arm_owner,
    input logic [       SLOT_W-1:0] s_arm_slot,
    input logic [       TIME_W-1:0] s_arm_deadline,
    input logic                     m_exp_valid,
    input logic                     m_exp_ready,
    input logic                     m_exp_owner,
    input logic [       SLOT_W-1:0] m_exp_slot,
    input logic                     busy,
    input logic                     init_done,
    input logic [             15:0] tick_count_reg,
    input logic [              2:0] state_reg,
    input logic [       TIME_W-1:0] wheel_time_reg,
    input logic [(1<<BUCKET_W)-1:0] nonempty_reg,
    input logic [        LINKS-1:0] linked_reg,
    input logic [         SLOT_W:0] head_mem          [(1<<BUCKET_W)],
    input logic [         SLOT_W:0] tail_mem          [(1<<BUCKET_W)],
    input logic [         SLOT_W:0] next_mem          [        LINKS],
    input logic                     arm_a_valid_reg,
    input logic [         SLOT_W:0] arm_a_link_reg,
    input logic [       TIME_W-1:0] arm_a_deadline_reg,
    input logic                     arm_b_valid_reg,
    input logic [         SLOT_W:0] arm_b_link_reg,
    input logic [     BUCKET_W-1:0] arm_b_bucket_reg,
    input logic                     arm_b_late_reg,
    input logic                     late_nonempty_reg,
    input logic [         SLOT_W:0] late_head_reg,
    input logic [         SLOT_W:0] late_tail_reg,
    input logic                     visit_active_reg,
    input logic [         SLOT_W:0] visit_cur,
    input logic [         SLOT_W:0] visit_last_reg,
    input logic [       TIME_W-1:0] visit_time_reg,
    input logic [              1:0] fifo_count,
    input logic                     fifo_read_ptr,
    input logic                     fifo_write_ptr,
    input logic [         SLOT_W:0] fifo_first,
    input logic [         SLOT_W:0] fifo_second,
    input logic [       GROUPS-1:0] find_any_reg,
    input logic [     BUCKET_W-1:0] found_bucket,
    input logic                     pick_found_reg,
    input logic [     BUCKET_W-1:0] pick_bucket_reg,
    input logic [     BUCKET_W-1:0] pick_distance_reg,
    input logic [     BUCKET_W-1:0] pick_due_reg,
    input logic                     pick_early_reg
);

  localparam LINK_W = SLOT_W + 1;
  localparam BUCKETS = 1 << BUCKET_W;
  localparam logic [2:0] ST_WAIT = 3'd0;
  localparam logic [2:0] ST_DRAIN = 3'd1;
  localparam logic [2:0] ST_FIND = 3'd2;
  localparam logic [2:0] ST_DECIDE = 3'd3;
  localparam logic [2:0] ST_VISIT = 3'd4;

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
  wire               watch_overdue = watch_valid_reg && !watch_late[TIME_W-1];
  wire               watch_done = watch_valid_reg && exp_taken && (exp_link == watch_link_reg);
  wire               watch_start = !watch_valid_reg && arm_new;
  wire               watch_held_off = arm_accept || (m_exp_valid && !m_exp_ready);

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

  // how often each link sits on a bucket list, the late list, the visit or the expiry queue, its
  // bucket, and whether every walk ends at its last entry without a repeat
  logic [1:0] placed[LINKS];
  logic [BUCKET_W-1:0] home[LINKS];
  logic listed[LINKS];
  logic on_late[LINKS];
  logic lists_whole;
  int walk_steps;
  int visit_length;

  function automatic logic walk(input logic [LINK_W-1:0] first, input logic [LINK_W-1:0] last,
                                input logic in_bucket, input logic in_late,
                                input logic [BUCKET_W-1:0] bucket);
    logic [LINK_W-1:0] at;
    at = first;
    walk_steps = 0;
    walk = 1'b0;
    while (walk_steps < LINKS && !walk) begin
      if (placed[at] != 2'd3) placed[at] = placed[at] + 2'd1;
      listed[at]  = listed[at] || in_bucket;
      on_late[at] = on_late[at] || in_late;
      if (in_bucket) home[at] = bucket;
      if (at == last) walk = 1'b1;
      else at = next_mem[at];
      walk_steps++;
    end
  endfunction

  always_comb begin
    for (int link = 0; link < LINKS; link++) begin
      placed[link]  = 2'd0;
      listed[link]  = 1'b0;
      on_late[link] = 1'b0;
      home[link]    = '0;
    end
    lists_whole  = 1'b1;
    visit_length = 0;
    for (int bucket = 0; bucket < BUCKETS; bucket++) begin
      if (nonempty_reg[bucket] && !walk(
              head_mem[bucket], tail_mem[bucket], 1'b1, 1'b0, BUCKET_W'(bucket)
          ))
        lists_whole = 1'b0;
    end
    if (late_nonempty_reg && !walk(late_head_reg, late_tail_reg, 1'b0, 1'b1, '0))
      lists_whole = 1'b0;
    if (visit_active_reg) begin
      if (!walk(visit_cur, visit_last_reg, 1'b0, 1'b0, '0)) lists_whole = 1'b0;
      visit_length = walk_steps;
    end
    if (fifo_count != 2'd0) placed[fifo_first] = placed[fifo_first] + 2'd1;
    if (fifo_count == 2'd2) placed[fifo_second] = placed[fifo_second] + 2'd1;
  end

  logic linked_once;

  always_comb begin
    linked_once = 1'b1;
    for (int link = 0; link < LINKS; link++) begin
      if (placed[link] != {1'b0, linked_reg[link]}) linked_once = 1'b0;
    end
  end

  wire [LINKS-1:0] arm_a_bit = arm_a_valid_reg ? (LINKS'(1) << arm_a_link_reg) : '0;
  wire [LINKS-1:0] arm_b_bit = arm_b_valid_reg ? (LINKS'(1) << arm_b_link_reg) : '0;

  // lists, queue and armed shadow
  a_wheel_lists_whole :
  assert property (@(posedge clk) disable iff (rst) lists_whole);
  a_wheel_linked_once :
  assert property (@(posedge clk) disable iff (rst) linked_once);
  a_wheel_fifo_pointers :
  assert property (@(posedge clk) disable iff (rst)
      fifo_count <= 2'd2 && fifo_write_ptr == (fifo_read_ptr ^ fifo_count[0]));
  a_wheel_shadow :
  assert property (@(posedge clk) disable iff (rst) armed_reg == (linked_reg | arm_a_bit | arm_b_bit));

  // states
  a_wheel_init_quiet :
  assert property (@(posedge clk) disable iff (rst)
      !init_done |-> state_reg == ST_WAIT && !visit_active_reg && !arm_a_valid_reg && !arm_b_valid_reg &&
      armed_reg == '0 && linked_reg == '0 && nonempty_reg == '0 && fifo_count == 2'd0 && !watch_valid_reg);
  a_wheel_state_known :
  assert property (@(posedge clk) disable iff (rst) state_reg <= ST_VISIT);
  a_wheel_arms_where_taken :
  assert property (@(posedge clk) disable iff (rst)
      arm_a_valid_reg || arm_b_valid_reg |-> state_reg inside {ST_WAIT, ST_DRAIN, ST_VISIT});
  a_wheel_find_nonempty :
  assert property (@(posedge clk) disable iff (rst)
      state_reg == ST_FIND |-> (|find_any_reg) == (|nonempty_reg) && (!(|nonempty_reg) || nonempty_reg[found_bucket]));
  a_wheel_pick_nonempty :
  assert property (@(posedge clk) disable iff (rst)
      state_reg == ST_DECIDE |-> pick_found_reg == (|nonempty_reg) && (!pick_found_reg || nonempty_reg[pick_bucket_reg]));

  // time
  wire [TIME_W-1:0] wheel_lead = wheel_time_reg - now;
  wire [TIME_W-1:0] lag = now - wheel_time_reg;
  wire [BUCKET_W-1:0] pointer = wheel_time_reg[BUCKET_W-1:0];
  wire [15:0] tick_reload = (cfg_tick_cycles == 16'd0) ? 16'd0 : cfg_tick_cycles - 16'd1;
  logic [15:0] last_reload_reg;

  always_ff @(posedge clk) begin
    if (rst) last_reload_reg <= '0;
    else if (tick_count_reg == 16'd0) last_reload_reg <= tick_reload;
  end

  wire [15:0] since_tick = last_reload_reg - tick_count_reg;

  a_wheel_tick_count :
  assert property (@(posedge clk) disable iff (rst) tick_count_reg <= last_reload_reg);
  a_wheel_due_in_search :
  assert property (@(posedge clk) disable iff (rst)
      state_reg inside {ST_DRAIN, ST_FIND, ST_DECIDE} |-> !lag[TIME_W-1] || late_nonempty_reg);
  a_wheel_early_pass_late :
  assert property (@(posedge clk) disable iff (rst)
      state_reg == ST_DECIDE && pick_early_reg |-> late_nonempty_reg);
  a_wheel_late_leaves_wait :
  assert property (@(posedge clk) disable iff (rst)
      state_reg == ST_WAIT && late_nonempty_reg |=> state_reg == ST_DRAIN);
  a_wheel_visit_time :
  assert property (@(posedge clk) disable iff (rst) visit_active_reg |-> visit_time_reg == wheel_time_reg - 1'b1);
  a_wheel_pick_distance :
  assert property (@(posedge clk) disable iff (rst)
      state_reg == ST_DECIDE |-> pick_distance_reg == pick_bucket_reg - pointer &&
      (pick_early_reg || TIME_W'(pick_due_reg) <= lag));

  // The wheel stays within LAG_LIMIT ticks of now while every tick outlasts the visit of all
  // armed timers and the owner takes each expiry within STALL_LIMIT cycles. The check stops for
  // good at the first cycle outside that environment.
  logic [15:0] stall_reg;
  logic [15:0] armed_most_reg;
  logic near_env_reg;

  wire [15:0] armed_count = 16'($countones(armed_reg));
  wire [15:0] armed_most = (armed_count > armed_most_reg) ? armed_count : armed_most_reg;
  wire  [31:0] near_ticks = NEAR_TICKS_PER_LINK * ((armed_most > NEAR_LINKS) ? armed_most : NEAR_LINKS);
  wire         near_env = near_env_reg && cfg_tick_cycles >= near_ticks &&
                          !(m_exp_valid && !m_exp_ready && stall_reg >= STALL_LIMIT);

  always_ff @(posedge clk) begin
    if (rst) begin
      stall_reg      <= '0;
      armed_most_reg <= '0;
      near_env_reg   <= 1'b1;
    end else begin
      stall_reg      <= (m_exp_valid && !m_exp_ready) ? stall_reg + 16'd1 : '0;
      armed_most_reg <= armed_most;
      near_env_reg   <= near_env;
    end
  end

  a_wheel_near_now :
  assert property (@(posedge clk) disable iff (rst)
      near_env |-> wheel_lead == '0 || wheel_lead == TIME_W'(1) || (lag >= 1 && lag <= LAG_LIMIT));

  // where the watched timer sits: its deadline's bucket, or the late list once the wheel has
  // passed its deadline
  wire [LINK_W-1:0] watch_link = watch_link_reg;
  wire watch_in_a = arm_a_valid_reg && arm_a_link_reg == watch_link && !linked_reg[watch_link] &&
      !(arm_b_valid_reg && arm_b_link_reg == watch_link);
  wire watch_in_b = arm_b_valid_reg && arm_b_link_reg == watch_link;
  wire [TIME_W-1:0] watch_ahead = watch_deadline_reg - wheel_time_reg;
  wire watch_passed = watch_ahead[TIME_W-1];
  wire [BUCKET_W-1:0] watch_home = watch_deadline_reg[BUCKET_W-1:0];

  a_wheel_watch_armed :
  assert property (@(posedge clk) disable iff (rst) watch_valid_reg |-> armed_reg[watch_link]);
  a_wheel_watch_arm_deadline :
  assert property (@(posedge clk) disable iff (rst)
      watch_valid_reg && watch_in_a |-> arm_a_deadline_reg == watch_deadline_reg);
  a_wheel_watch_arm_bucket :
  assert property (@(posedge clk) disable iff (rst)
      watch_valid_reg && watch_in_b |-> arm_b_late_reg == watch_passed &&
      (watch_passed || arm_b_bucket_reg == watch_home));
  a_wheel_watch_bucket :
  assert property (@(posedge clk) disable iff (rst)
      watch_valid_reg && listed[watch_link] |-> !watch_passed && home[watch_link] == watch_home);
  a_wheel_watch_late :
  assert property (@(posedge clk) disable iff (rst)
      watch_valid_reg && on_late[watch_link] |-> watch_passed);

  // cases the tests must reach
  wire [TIME_W-1:0] arm_lead = s_arm_deadline - now;
  wire [TIME_W-1:0] arm_behind = now - s_arm_deadline;
  wire arm_passed = !arm_behind[TIME_W-1];
  wire arms_drained = !arm_a_valid_reg && !arm_b_valid_reg;
  wire pick_take = pick_found_reg && !pick_early_reg && pick_distance_reg <= pick_due_reg;

  c_wheel_passed_arm_tick_start :
  cover property (@(posedge clk) disable iff (rst) arm_accept && arm_passed && since_tick == 16'd0);
  c_wheel_passed_arm_after_wheel :
  cover property (@(posedge clk) disable iff (rst)
      arm_accept && arm_passed && wheel_lead == TIME_W'(1) && tick_count_reg == 16'd0 && last_reload_reg >= 16'd2);
  c_wheel_late_alone :
  cover property (@(posedge clk) disable iff (rst) state_reg == ST_DECIDE && late_nonempty_reg && pick_early_reg);
  c_wheel_late_before_bucket :
  cover property (@(posedge clk) disable iff (rst) state_reg == ST_DECIDE && late_nonempty_reg && pick_take);
  c_wheel_skip_buckets :
  cover property (@(posedge clk) disable iff (rst) state_reg == ST_DECIDE && !pick_take && !pick_early_reg && pick_due_reg >= 2);
  c_wheel_take_ahead :
  cover property (@(posedge clk) disable iff (rst) state_reg == ST_DECIDE && pick_take && pick_distance_reg != 0);
  c_wheel_due_ticks :
  cover property (@(posedge clk) disable iff (rst) state_reg == ST_DECIDE && pick_take && pick_due_reg >= 2);
  c_wheel_many_due :
  cover property (@(posedge clk) disable iff (rst) visit_active_reg && visit_length >= LINKS / 2);
  c_wheel_owner_holds :
  cover property (@(posedge clk) disable iff (rst)
      m_exp_valid && !m_exp_ready && stall_reg >= 16'd2 && fifo_count == 2'd2);
  c_wheel_arm_far_ahead :
  cover property (@(posedge clk) disable iff (rst) arm_accept && !arm_lead[TIME_W-1] && arm_lead >= TIME_W'(BUCKETS));
  c_wheel_arm_just_behind :
  cover property (@(posedge clk) disable iff (rst) arm_accept && arm_behind >= 1 && arm_behind <= 4);
  c_wheel_watch_late :
  cover property (@(posedge clk) disable iff (rst) watch_valid_reg && on_late[watch_link] && watch_overdue);
  c_wheel_near_now_loaded :
  cover property (@(posedge clk) disable iff (rst)
      near_env && armed_count >= 16 && m_exp_valid && !m_exp_ready);

endmodule

bind bln_timer_wheel bln_timer_wheel_ledger_checker #(
    .SLOT_W  (SLOT_W),
    .TIME_W  (TIME_W),
    .LINKS   (LINKS),
    .BUCKET_W(BUCKET_W),
    .GROUPS  (GROUPS)
) u_timer_wheel_ledger_checker (
    .clk               (clk),
    .rst               (rst),
    .cfg_tick_cycles   (cfg_tick_cycles),
    .now               (now),
    .s_arm_valid       (s_arm_valid),
    .s_arm_ready       (s_arm_ready),
    .s_arm_owner       (s_arm_owner),
    .s_arm_slot        (s_arm_slot),
    .s_arm_deadline    (s_arm_deadline),
    .m_exp_valid       (m_exp_valid),
    .m_exp_ready       (m_exp_ready),
    .m_exp_owner       (m_exp_owner),
    .m_exp_slot        (m_exp_slot),
    .busy              (busy),
    .init_done         (init_done_reg),
    .tick_count_reg    (tick_count_reg),
    .state_reg         (state_reg),
    .wheel_time_reg    (wheel_time_reg),
    .nonempty_reg      (nonempty),
    .linked_reg        (linked),
    .head_mem          (head_mem),
    .tail_mem          (tail_mem),
    .next_mem          (u_links.g_array.memory),
    .arm_a_valid_reg   (arm_a_valid_reg),
    .arm_a_link_reg    (arm_a_link_reg),
    .arm_a_deadline_reg(arm_a_deadline_reg),
    .arm_b_valid_reg   (arm_b_valid_reg),
    .arm_b_link_reg    (arm_b_link_reg),
    .arm_b_bucket_reg  (arm_b_bucket_reg),
    .arm_b_late_reg    (arm_b_late_reg),
    .late_nonempty_reg (late_nonempty_reg),
    .late_head_reg     (late_head_reg),
    .late_tail_reg     (late_tail_reg),
    .visit_active_reg  (visit_active_reg),
    .visit_cur         (visit_cur),
    .visit_last_reg    (visit_last_reg),
    .visit_time_reg    (visit_time_reg),
    .fifo_count        (u_expiries.count_reg),
    .fifo_read_ptr     (u_expiries.read_ptr_reg),
    .fifo_write_ptr    (u_expiries.write_ptr_reg),
    .fifo_first        (u_expiries.storage[u_expiries.read_ptr_reg][EXP_W-1-:LINK_W]),
    .fifo_second       (u_expiries.storage[!u_expiries.read_ptr_reg][EXP_W-1-:LINK_W]),
    .find_any_reg      (find_any_reg),
    .found_bucket      (found_bucket),
    .pick_found_reg    (pick_found_reg),
    .pick_bucket_reg   (pick_bucket_reg),
    .pick_distance_reg (pick_distance_reg),
    .pick_due_reg      (pick_due_reg),
    .pick_early_reg    (pick_early_reg)
);
