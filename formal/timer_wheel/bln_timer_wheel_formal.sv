module bln_timer_wheel_formal #(
    parameter BUCKET_W = 2,
    parameter TICK_CYCLES = 16,
    parameter LAG_LIMIT = 1,
    parameter LEAD_LIMIT = 8,
    parameter LATE_LIMIT = 4,
    parameter STALL_LIMIT = 2
) (
    input wire                   clk,
    input wire                   rst,
    input wire [           15:0] cfg_tick_cycles,
    input wire                   s_arm_valid,
    input wire                   s_arm_owner,
    input wire [`BLN_SLOT_W-1:0] s_arm_slot,
    input wire [`BLN_TIME_W-1:0] s_arm_deadline,
    input wire                   m_exp_ready,
    input wire                   watch_pick
);

  localparam TIME_W = `BLN_TIME_W;
  localparam SLOT_W = `BLN_SLOT_W;
  localparam LINK_W = SLOT_W + 1;
  localparam LINKS = 2 * `BLN_N_SLOTS;
  localparam BUCKETS = 1 << BUCKET_W;
  // the specification's lateness bound for every link and bucket
  localparam WAIT_LIMIT = 3 * LINKS + 6 * BUCKETS + 4;
  localparam WAIT_W = $clog2(WAIT_LIMIT + 1);

  wire [TIME_W-1:0] now;
  wire              s_arm_ready;
  wire              m_exp_valid;
  wire              m_exp_owner;
  wire [SLOT_W-1:0] m_exp_slot;
  wire [TIME_W-1:0] m_exp_time;
  wire              init_done;
  wire              busy;

  bln_timer_wheel #(
      .BUCKET_W(BUCKET_W)
  ) u_wheel (
      .clk            (clk),
      .rst            (rst),
      .cfg_tick_cycles(cfg_tick_cycles),
      .now            (now),
      .s_arm_valid    (s_arm_valid),
      .s_arm_ready    (s_arm_ready),
      .s_arm_owner    (s_arm_owner),
      .s_arm_slot     (s_arm_slot),
      .s_arm_deadline (s_arm_deadline),
      .m_exp_valid    (m_exp_valid),
      .m_exp_ready    (m_exp_ready),
      .m_exp_owner    (m_exp_owner),
      .m_exp_slot     (m_exp_slot),
      .m_exp_time     (m_exp_time),
      .init_done      (init_done),
      .busy           (busy)
  );

  // environment
  reg started_reg = 1'b0;
  reg held_reg;
  reg [LINK_W+TIME_W-1:0] held_arm_reg;

  always @(posedge clk) begin
    started_reg  <= 1'b1;
    held_reg     <= !rst && s_arm_valid && !s_arm_ready;
    held_arm_reg <= {s_arm_owner, s_arm_slot, s_arm_deadline};
  end

  assume_reset_first :
  assume property (@(posedge clk) started_reg || rst);
  assume_arm_held :
  assume property (@(posedge clk)
      !held_reg || rst || (s_arm_valid && {s_arm_owner, s_arm_slot, s_arm_deadline} == held_arm_reg));

  // A tick longer than the visit of every link and an owner that takes each expiry within
  // STALL_LIMIT cycles keep the wheel within one tick of now.
  wire [TIME_W-1:0] arm_lead = s_arm_deadline - now;
  reg [3:0] stall_reg;

  always @(posedge clk) begin
    if (rst || !m_exp_valid || m_exp_ready) stall_reg <= 4'd0;
    else stall_reg <= stall_reg + 4'd1;
  end

  assume_tick :
  assume property (@(posedge clk) cfg_tick_cycles == TICK_CYCLES);
  assume_near_deadline :
  assume property (@(posedge clk) !(s_arm_valid && s_arm_ready) || arm_lead < LEAD_LIMIT ||
      arm_lead > {TIME_W{1'b1}} - LATE_LIMIT);
  assume_owner_takes :
  assume property (@(posedge clk) rst || !m_exp_valid || m_exp_ready || stall_reg < STALL_LIMIT);

  // armed links, a second arm of an armed link is dropped
  wire [LINK_W-1:0] arm_link = {s_arm_owner, s_arm_slot};
  wire [LINK_W-1:0] exp_link = {m_exp_owner, m_exp_slot};
  wire              arm_accept = s_arm_valid && s_arm_ready;
  wire              exp_taken = m_exp_valid && m_exp_ready;

  reg  [ LINKS-1:0] armed_reg;

  wire [ LINKS-1:0] arm_bit = {{(LINKS - 1) {1'b0}}, 1'b1} << arm_link;
  wire [ LINKS-1:0] exp_bit = {{(LINKS - 1) {1'b0}}, 1'b1} << exp_link;
  wire [ LINKS-1:0] armed_left = armed_reg & ~(exp_taken ? exp_bit : {LINKS{1'b0}});
  wire              arm_new = arm_accept && !armed_left[arm_link];

  always @(posedge clk) begin
    if (rst) armed_reg <= {LINKS{1'b0}};
    else armed_reg <= armed_left | (arm_new ? arm_bit : {LINKS{1'b0}});
  end

  // one watched timer, picked among the arms, and the cycles it waits past its deadline with
  // neither an arm nor a stalled expiry in the way
  reg               watch_valid_reg;
  reg  [LINK_W-1:0] watch_link_reg;
  reg  [TIME_W-1:0] watch_deadline_reg;
  reg  [WAIT_W-1:0] watch_wait_reg;

  wire [TIME_W-1:0] watch_late = now - watch_deadline_reg;
  wire              watch_overdue = watch_valid_reg && !watch_late[TIME_W-1];
  wire              watch_done = watch_valid_reg && exp_taken && (exp_link == watch_link_reg);
  wire              watch_start = !watch_valid_reg && arm_new && watch_pick;
  wire              watch_held_off = arm_accept || (m_exp_valid && !m_exp_ready);

  always @(posedge clk) begin
    if (rst) begin
      watch_valid_reg <= 1'b0;
      watch_wait_reg  <= {WAIT_W{1'b0}};
    end else begin
      if (watch_start) begin
        watch_valid_reg    <= 1'b1;
        watch_link_reg     <= arm_link;
        watch_deadline_reg <= s_arm_deadline;
      end else if (watch_done) begin
        watch_valid_reg <= 1'b0;
      end
      if (watch_overdue && !watch_done && !watch_held_off) watch_wait_reg <= watch_wait_reg + 1'b1;
      else watch_wait_reg <= {WAIT_W{1'b0}};
    end
  end

  // wheel state
  localparam [2:0] ST_WAIT = 3'd0;
  localparam [2:0] ST_DRAIN = 3'd1;
  localparam [2:0] ST_FIND = 3'd2;
  localparam [2:0] ST_DECIDE = 3'd3;
  localparam [2:0] ST_VISIT = 3'd4;

  wire [2:0] state = u_wheel.state_reg;
  wire [BUCKETS-1:0] nonempty = u_wheel.nonempty;
  wire [LINKS-1:0] linked = u_wheel.linked;
  wire arm_a_valid = u_wheel.arm_a_valid_reg;
  wire [LINK_W-1:0] arm_a_link = u_wheel.arm_a_link_reg;
  wire arm_b_valid = u_wheel.arm_b_valid_reg;
  wire [LINK_W-1:0] arm_b_link = u_wheel.arm_b_link_reg;
  wire [BUCKET_W-1:0] arm_b_bucket = u_wheel.arm_b_bucket_reg;
  wire arm_b_append = u_wheel.arm_b_append_reg;
  wire arm_b_late = u_wheel.arm_b_late_reg;
  wire late_nonempty = u_wheel.late_nonempty_reg;
  wire [LINK_W-1:0] late_head = u_wheel.late_head_reg;
  wire [LINK_W-1:0] late_tail = u_wheel.late_tail_reg;
  wire visit_active = u_wheel.visit_active_reg;
  wire [LINK_W-1:0] visit_cur = u_wheel.visit_cur;
  wire [LINK_W-1:0] visit_last = u_wheel.visit_last_reg;
  wire [1:0] fifo_count = u_wheel.u_expiries.count_reg;
  wire fifo_read_ptr = u_wheel.u_expiries.read_ptr_reg;
  wire fifo_write_ptr = u_wheel.u_expiries.write_ptr_reg;
  wire [LINK_W-1:0] fifo_first = u_wheel.u_expiries.storage[fifo_read_ptr][LINK_W+TIME_W-1:TIME_W];
  wire [  LINK_W-1:0] fifo_second = u_wheel.u_expiries.storage[!fifo_read_ptr][LINK_W+TIME_W-1:TIME_W];

  wire [LINKS*LINK_W-1:0] next_flat;
  wire [BUCKETS*LINK_W-1:0] head_flat;
  wire [BUCKETS*LINK_W-1:0] tail_flat;

  genvar index;
  generate
    for (index = 0; index < LINKS; index = index + 1) begin : g_next
      assign next_flat[index*LINK_W+:LINK_W] = u_wheel.u_links.g_array.memory[index];
    end
    for (index = 0; index < BUCKETS; index = index + 1) begin : g_bucket
      assign head_flat[index*LINK_W+:LINK_W] = u_wheel.head_mem[index];
      assign tail_flat[index*LINK_W+:LINK_W] = u_wheel.tail_mem[index];
    end
  endgenerate

  // links on the chain from first to last, and bit LINKS set when the chain ends at last
  // without a repeat
  function [LINKS:0] chain;
    input [LINK_W-1:0] first;
    input [LINK_W-1:0] last;
    input [LINKS*LINK_W-1:0] next;
    reg [LINK_W-1:0] at;
    reg ended;
    reg repeated;
    integer step;
    begin
      chain = {(LINKS + 1) {1'b0}};
      at = first;
      ended = 1'b0;
      repeated = 1'b0;
      for (step = 0; step < LINKS; step = step + 1) begin
        if (!ended) begin
          if (chain[at]) repeated = 1'b1;
          chain[at] = 1'b1;
          if (at == last) ended = 1'b1;
          else at = next[at*LINK_W+:LINK_W];
        end
      end
      chain[LINKS] = ended && !repeated;
    end
  endfunction

  // where each linked entry sits: a bucket list, the late list, the visit or the expiry queue
  reg [LINKS-1:0] bucket_links[0:BUCKETS-1];
  reg [BUCKETS-1:0] bucket_whole;
  reg [LINKS:0] late_links;
  reg [LINKS:0] visit_links;
  reg [LINKS-1:0] fifo_links;
  reg [LINKS-1:0] placed_once;
  reg [LINKS-1:0] placed_twice;
  reg [LINKS:0] walk;
  integer bucket;

  always @(*) begin
    placed_once  = {LINKS{1'b0}};
    placed_twice = {LINKS{1'b0}};
    for (bucket = 0; bucket < BUCKETS; bucket = bucket + 1) begin
      walk = chain(head_flat[bucket*LINK_W+:LINK_W], tail_flat[bucket*LINK_W+:LINK_W], next_flat);
      bucket_links[bucket] = nonempty[bucket] ? walk[LINKS-1:0] : {LINKS{1'b0}};
      bucket_whole[bucket] = !nonempty[bucket] || walk[LINKS];
      placed_twice = placed_twice | (placed_once & bucket_links[bucket]);
      placed_once = placed_once | bucket_links[bucket];
    end
    late_links   = late_nonempty ? chain(late_head, late_tail, next_flat) : {1'b1, {LINKS{1'b0}}};
    placed_twice = placed_twice | (placed_once & late_links[LINKS-1:0]);
    placed_once  = placed_once | late_links[LINKS-1:0];
    visit_links  = visit_active ? chain(visit_cur, visit_last, next_flat) : {1'b1, {LINKS{1'b0}}};
    placed_twice = placed_twice | (placed_once & visit_links[LINKS-1:0]);
    placed_once  = placed_once | visit_links[LINKS-1:0];
    fifo_links   = {LINKS{1'b0}};
    if (fifo_count != 2'd0) fifo_links[fifo_first] = 1'b1;
    if (fifo_count == 2'd2 && fifo_links[fifo_second]) placed_twice[fifo_second] = 1'b1;
    if (fifo_count == 2'd2) fifo_links[fifo_second] = 1'b1;
    placed_twice = placed_twice | (placed_once & fifo_links);
    placed_once  = placed_once | fifo_links;
  end

  wire [LINKS-1:0] arm_a_bit = arm_a_valid ? ({{(LINKS - 1) {1'b0}}, 1'b1} << arm_a_link) : {LINKS{1'b0}};
  wire [LINKS-1:0] arm_b_bit = arm_b_valid ? ({{(LINKS - 1) {1'b0}}, 1'b1} << arm_b_link) : {LINKS{1'b0}};

  // invariants
  p_init_quiet :
  assert property (@(posedge clk) rst || u_wheel.init_done_reg ||
      (state == ST_WAIT && !visit_active && !arm_a_valid && !arm_b_valid && armed_reg == {LINKS{1'b0}} &&
       linked == {LINKS{1'b0}} && nonempty == {BUCKETS{1'b0}} && fifo_count == 2'd0 && !watch_valid_reg));
  p_state_known :
  assert property (@(posedge clk) rst || state <= ST_VISIT);
  p_visit_state :
  assert property (@(posedge clk) rst || visit_active == (state == ST_VISIT));
  p_arms_where_taken :
  assert property (@(posedge clk) rst || !(arm_a_valid || arm_b_valid) ||
      state == ST_WAIT || state == ST_DRAIN || state == ST_VISIT);
  p_link_once :
  assert property (@(posedge clk) rst || !arm_b_valid || !linked[arm_b_link]);
  p_append_matches_bitmap :
  assert property (@(posedge clk) rst || !arm_b_valid ||
      arm_b_append == (arm_b_late ? late_nonempty : nonempty[arm_b_bucket]));
  p_fifo_pointers :
  assert property (@(posedge clk) rst || (fifo_count <= 2'd2 && fifo_write_ptr == (fifo_read_ptr ^ fifo_count[0])));
  p_lists_whole :
  assert property (@(posedge clk) rst ||
      (bucket_whole == {BUCKETS{1'b1}} && late_links[LINKS] && visit_links[LINKS]));
  p_linked_once :
  assert property (@(posedge clk) rst || (placed_once == linked && placed_twice == {LINKS{1'b0}}));
  p_find_nonempty :
  assert property (@(posedge clk) rst || state != ST_FIND ||
      ((|u_wheel.find_any_reg) == (|nonempty) && (!(|nonempty) || nonempty[u_wheel.found_bucket])));
  p_pick_nonempty :
  assert property (@(posedge clk) rst || state != ST_DECIDE ||
      (u_wheel.pick_found_reg == (|nonempty) && (!u_wheel.pick_found_reg || nonempty[u_wheel.pick_bucket_reg])));
  p_shadow :
  assert property (@(posedge clk) rst || armed_reg == (linked | arm_a_bit | arm_b_bit));

  // the model's gate is always open, which stands for the real one while a shut gate meets no change
  p_word_gates :
  assert property (@(posedge clk)
      (u_wheel.g_link_word[0].u_gate.en || u_wheel.g_link_word[0].bits_next == u_wheel.g_link_word[0].bits_reg) &&
      (u_wheel.g_bucket_word[0].u_gate.en ||
       u_wheel.g_bucket_word[0].bits_next == u_wheel.g_bucket_word[0].bits_reg));

  // time
  wire [  TIME_W-1:0] wheel_time = u_wheel.wheel_time_reg;
  wire [  TIME_W-1:0] wheel_lead = wheel_time - now;
  wire [  TIME_W-1:0] lag = now - wheel_time;
  wire [BUCKET_W-1:0] pointer = u_wheel.pointer;

  p_tick_count :
  assert property (@(posedge clk) rst || u_wheel.tick_count_reg < TICK_CYCLES);
  p_wheel_near_now :
  assert property (@(posedge clk) rst || wheel_lead == 0 || wheel_lead == 1 || (lag >= 1 && lag <= LAG_LIMIT));
  p_wheel_due_in_search :
  assert property (@(posedge clk) rst || !(state == ST_DRAIN || state == ST_FIND || state == ST_DECIDE) ||
      !lag[TIME_W-1] || late_nonempty);
  p_early_pass_late :
  assert property (@(posedge clk) rst || state != ST_DECIDE || !u_wheel.pick_early_reg || late_nonempty);
  p_visit_time :
  assert property (@(posedge clk) rst || !visit_active || u_wheel.visit_time_reg == wheel_time - 1'b1);
  p_pick_distance :
  assert property (@(posedge clk) rst || state != ST_DECIDE ||
      (u_wheel.pick_distance_reg == u_wheel.pick_bucket_reg - pointer &&
       (u_wheel.pick_early_reg || {{(TIME_W - BUCKET_W) {1'b0}}, u_wheel.pick_due_reg} <= now - wheel_time)));

  // a waiting wheel with late entries starts a pass at the next edge, so a passed deadline never
  // waits for the tick
  reg wait_with_late_reg;

  always @(posedge clk) wait_with_late_reg <= !rst && state == ST_WAIT && late_nonempty;

  p_late_leaves_wait :
  assert property (@(posedge clk) rst || !wait_with_late_reg || state == ST_DRAIN);

  // where the watched timer sits: its deadline's bucket, or the late list once the wheel has
  // passed its deadline
  wire [LINK_W-1:0] watch_link = watch_link_reg;
  wire watch_in_a = arm_a_valid && arm_a_link == watch_link && !linked[watch_link] &&
      !(arm_b_valid && arm_b_link == watch_link);
  wire watch_in_b = arm_b_valid && arm_b_link == watch_link;
  wire [TIME_W-1:0] watch_ahead = watch_deadline_reg - wheel_time;
  wire watch_passed = watch_ahead[TIME_W-1];
  wire [BUCKET_W-1:0] watch_home = watch_deadline_reg[BUCKET_W-1:0];
  wire watch_on_late = late_links[watch_link];
  reg watch_listed;
  reg [BUCKET_W-1:0] watch_bucket;

  always @(*) begin
    watch_listed = 1'b0;
    watch_bucket = {BUCKET_W{1'b0}};
    for (bucket = 0; bucket < BUCKETS; bucket = bucket + 1) begin
      if (bucket_links[bucket][watch_link]) begin
        watch_listed = 1'b1;
        watch_bucket = bucket[BUCKET_W-1:0];
      end
    end
  end

  p_watch_armed :
  assert property (@(posedge clk) rst || !watch_valid_reg || armed_reg[watch_link]);
  p_watch_arm_deadline :
  assert property (@(posedge clk) rst || !(watch_valid_reg && watch_in_a) ||
      u_wheel.arm_a_deadline_reg == watch_deadline_reg);
  p_watch_arm_bucket :
  assert property (@(posedge clk) rst || !(watch_valid_reg && watch_in_b) ||
      (arm_b_late == watch_passed && (watch_passed || arm_b_bucket == watch_home)));
  p_watch_bucket :
  assert property (@(posedge clk) rst || !(watch_valid_reg && watch_listed) ||
      (!watch_passed && watch_bucket == watch_home));
  p_watch_late :
  assert property (@(posedge clk) rst || !(watch_valid_reg && watch_on_late) || watch_passed);

  // proof properties
  p_expiry_armed :
  assert property (@(posedge clk) rst || !m_exp_valid || armed_reg[exp_link]);
  p_idle_empty :
  assert property (@(posedge clk) rst || busy || armed_reg == {LINKS{1'b0}});
  p_watch_expires :
  assert property (@(posedge clk) rst || watch_wait_reg < WAIT_LIMIT);

  // reachability of the cases the invariants single out
  c_watch_late_expiry :
  cover property (@(posedge clk) !rst && watch_done && watch_overdue && watch_late != 0);
  c_all_armed_expiry :
  cover property (@(posedge clk) !rst && armed_reg == {LINKS{1'b1}} && m_exp_valid);
  c_fifo_full :
  cover property (@(posedge clk) !rst && fifo_count == 2'd2 && visit_active);
  c_watch_late_list :
  cover property (@(posedge clk) !rst && watch_valid_reg && watch_on_late && wheel_lead == 1 &&
      u_wheel.tick_count_reg == 0);
  c_early_bucket :
  cover property (@(posedge clk) !rst && watch_valid_reg && watch_listed && watch_ahead >= BUCKETS);
  c_late_joined :
  cover property (@(posedge clk) !rst && state == ST_DECIDE && late_nonempty && u_wheel.pick_take);

endmodule
