`include "bln_defs.vh"

module bln_timer_wheel (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [           15:0] cfg_tick_cycles,
    output wire [`BLN_TIME_W-1:0] now,
    input  wire                   s_arm_valid,
    output wire                   s_arm_ready,
    input  wire                   s_arm_owner,
    input  wire [`BLN_SLOT_W-1:0] s_arm_slot,
    input  wire [`BLN_TIME_W-1:0] s_arm_deadline,
    output wire                   m_exp_valid,
    input  wire                   m_exp_ready,
    output wire                   m_exp_owner,
    output wire [`BLN_SLOT_W-1:0] m_exp_slot,
    output wire [`BLN_TIME_W-1:0] m_exp_time,
    output wire                   init_done,
    output wire                   busy
);

  localparam TIME_W = `BLN_TIME_W;
  localparam SLOT_W = `BLN_SLOT_W;
  localparam LINK_W = SLOT_W + 1;
  localparam LINKS = 2 * `BLN_N_SLOTS;
  localparam BUCKET_W = 8;
  localparam BUCKETS = 256;
  localparam GROUP_W = 4;
  localparam GROUPS = 16;
  localparam GROUP_SIZE = 16;
  localparam EXP_W = LINK_W + TIME_W;
  localparam WORD_W = 6;
  localparam WORD_BITS = 1 << WORD_W;
  localparam [BUCKET_W-1:0] DUE_MAX = {BUCKET_W{1'b1}};

  localparam [2:0] ST_WAIT = 3'd0;
  localparam [2:0] ST_DRAIN = 3'd1;
  localparam [2:0] ST_FIND = 3'd2;
  localparam [2:0] ST_DECIDE = 3'd3;
  localparam [2:0] ST_VISIT = 3'd4;

  // lowest set bit of a group
  // a - b in 16-bit serial order as a parallel prefix network, because synthesis maps a plain
  // subtract to a ripple borrow chain
  function [TIME_W-1:0] time_difference;
    input [TIME_W-1:0] minuend;
    input [TIME_W-1:0] subtrahend;
    reg [TIME_W-1:0] generate_bits;
    reg [TIME_W-1:0] propagate_bits;
    reg [TIME_W-1:0] generate_next;
    reg [TIME_W-1:0] propagate_next;
    integer span;
    integer bit_index;
    begin
      generate_bits = minuend & ~subtrahend;
      propagate_bits = ~(minuend ^ subtrahend);
      generate_bits[0] = generate_bits[0] | propagate_bits[0];
      for (span = 1; span < TIME_W; span = span * 2) begin
        generate_next  = generate_bits;
        propagate_next = propagate_bits;
        for (bit_index = span; bit_index < TIME_W; bit_index = bit_index + 1) begin
          generate_next[bit_index] = generate_bits[bit_index] |
              (propagate_bits[bit_index] & generate_bits[bit_index-span]);
          propagate_next[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-span];
        end
        generate_bits  = generate_next;
        propagate_bits = propagate_next;
      end
      time_difference = ~(minuend ^ subtrahend) ^ {generate_bits[TIME_W-2:0], 1'b1};
    end
  endfunction

  // one-hot of the lowest set bit
  function [GROUPS-1:0] lowest_hot;
    input [GROUPS-1:0] bits;
    integer i;
    begin
      for (i = 0; i < GROUPS; i = i + 1) begin
        lowest_hot[i] = bits[i] && !(|(bits & ~({GROUPS{1'b1}} << i)));
      end
    end
  endfunction

  function [GROUP_W-1:0] first_bit;
    input [GROUP_SIZE-1:0] bits;
    integer i;
    begin
      first_bit = {GROUP_W{1'b0}};
      for (i = GROUP_SIZE - 1; i >= 0; i = i - 1) begin
        if (bits[i]) first_bit = i[GROUP_W-1:0];
      end
    end
  endfunction

  reg init_done_reg;

  reg [15:0] tick_count_reg;
  reg [TIME_W-1:0] now_reg;

  reg [2:0] state_reg;
  reg [TIME_W-1:0] wheel_time_reg;
  reg [BUCKETS-1:0] nonempty_reg;
  reg any_nonempty_reg;
  reg [LINKS-1:0] linked_reg;
  reg [LINK_W-1:0] head_mem[0:BUCKETS-1];
  reg [LINK_W-1:0] tail_mem[0:BUCKETS-1];

  reg arm_a_valid_reg;
  reg [WORD_BITS-1:0] arm_a_word_reg;
  reg [BUCKETS-1:0] arm_a_ahead_hot_reg;
  reg [BUCKETS-1:0] arm_a_behind_hot_reg;
  reg [BUCKETS-1:0] arm_b_bucket_hot_reg;
  reg [LINK_W-1:0] arm_a_link_reg;
  reg [TIME_W-1:0] arm_a_deadline_reg;
  reg arm_b_valid_reg;
  reg arm_b_append_reg;
  reg [LINK_W-1:0] arm_b_tail_reg;
  reg [LINK_W-1:0] arm_b_link_reg;
  reg [BUCKET_W-1:0] arm_b_bucket_reg;

  reg [GROUPS-1:0] find_any_upper_reg;
  reg [GROUPS-1:0] find_any_reg;
  reg [GROUP_W-1:0] find_first_upper_reg[0:GROUPS-1];
  reg [GROUP_W-1:0] find_first_reg[0:GROUPS-1];
  reg pick_found_reg;
  reg [BUCKET_W-1:0] pick_bucket_reg;
  reg [BUCKET_W-1:0] pick_distance_reg;
  reg [BUCKET_W-1:0] pick_due_reg;

  reg visit_active_reg;
  reg visit_from_ram_reg;
  reg [LINK_W-1:0] visit_cur_reg;
  reg [LINK_W-1:0] visit_last_reg;
  reg [TIME_W-1:0] visit_time_reg;

  wire [LINK_W-1:0] ram_rdata;
  wire exp_fifo_ready;
  wire exp_fifo_valid;
  wire [EXP_W-1:0] exp_fifo_data;

  // timebase
  wire [15:0] tick_reload = (cfg_tick_cycles == 16'd0) ? 16'd0 : cfg_tick_cycles - 16'd1;

  always @(posedge clk) begin
    if (rst) begin
      tick_count_reg <= 16'd0;
      now_reg        <= {TIME_W{1'b0}};
    end else if (tick_count_reg == 16'd0) begin
      tick_count_reg <= tick_reload;
      now_reg        <= now_reg + 1'b1;
    end else begin
      tick_count_reg <= tick_count_reg - 16'd1;
    end
  end

  assign now = now_reg;

  always @(posedge clk) begin
    if (rst) init_done_reg <= 1'b0;
    else init_done_reg <= 1'b1;
  end

  assign init_done = init_done_reg;

  // linked check and bucket choice
  wire arm_accept = s_arm_valid && s_arm_ready;
  wire [LINK_W-1:0] exp_link = exp_fifo_data[EXP_W-1-:LINK_W];
  wire exp_taken = m_exp_valid && m_exp_ready;

  // the pointer reaches the arm, decide and search arithmetic only in their own cycles, so
  // those nets hold while the wheel merely follows the timebase
  wire [TIME_W-1:0] arm_wheel_time = wheel_time_reg & {TIME_W{arm_a_valid_reg}};
  wire arm_a_forward = arm_b_valid_reg && (arm_b_link_reg == arm_a_link_reg);
  wire arm_a_linked = arm_a_word_reg[arm_a_link_reg[WORD_W-1:0]] || arm_a_forward;
  wire [TIME_W-1:0] arm_a_lead = time_difference(arm_a_deadline_reg, arm_wheel_time);
  wire arm_a_behind = arm_a_lead[TIME_W-1];
  wire [BUCKET_W-1:0] arm_a_bucket = arm_a_behind ? arm_wheel_time[BUCKET_W-1:0] :
                                                    arm_a_deadline_reg[BUCKET_W-1:0];

  // both bucket choices are looked up beside the lead and picked by it
  wire arm_a_same_ahead = arm_b_valid_reg && |(arm_b_bucket_hot_reg & arm_a_ahead_hot_reg);
  wire arm_a_same_behind = arm_b_valid_reg && |(arm_b_bucket_hot_reg & arm_a_behind_hot_reg);
  wire arm_a_same = arm_a_behind ? arm_a_same_behind : arm_a_same_ahead;
  wire arm_a_append = arm_a_same || (arm_a_behind ? arm_a_nonempty_behind : arm_a_nonempty_ahead);

  always @(posedge clk) begin
    if (rst) begin
      arm_a_valid_reg <= 1'b0;
      arm_b_valid_reg <= 1'b0;
    end else begin
      arm_a_valid_reg <= arm_accept;
      arm_b_valid_reg <= arm_a_valid_reg && !arm_a_linked;
    end
  end

  // The linked bits of the arm's word are taken at the port, with this cycle's changes applied,
  // so the linked check after it looks at one word only.
  wire [LINK_W-1:0] arm_link = {s_arm_owner, s_arm_slot};
  wire [LINK_W-WORD_W-1:0] arm_word_index = arm_link[LINK_W-1:WORD_W];
  localparam [WORD_BITS-1:0] WORD_ONE = 1;
  wire arm_word_cleared = exp_taken && (exp_link[LINK_W-1:WORD_W] == arm_word_index);
  wire arm_word_placed = arm_b_valid_reg && (arm_b_link_reg[LINK_W-1:WORD_W] == arm_word_index);
  wire [WORD_BITS-1:0] arm_word_clear = arm_word_cleared ? WORD_ONE << exp_link[WORD_W-1:0] :
      {WORD_BITS{1'b0}};
  wire [WORD_BITS-1:0] arm_word_set = arm_word_placed ? WORD_ONE << arm_b_link_reg[WORD_W-1:0] :
      {WORD_BITS{1'b0}};
  wire [WORD_BITS-1:0] arm_word = (linked_reg[arm_word_index*WORD_BITS+:WORD_BITS] &
      ~arm_word_clear) | arm_word_set;

  // Both buckets the arm may take, the deadline's and the pointer's, are decoded at the port and
  // looked up a cycle later through one-hot selects. The pointer does not move while an arm
  // could append, and no bucket is emptied while arms are in flight.
  reg [LINK_W-1:0] arm_ahead_tail;
  reg [LINK_W-1:0] arm_behind_tail;
  integer lookup;

  always @(*) begin
    arm_ahead_tail  = {LINK_W{1'b0}};
    arm_behind_tail = {LINK_W{1'b0}};
    for (lookup = 0; lookup < BUCKETS; lookup = lookup + 1) begin
      arm_ahead_tail = arm_ahead_tail | (tail_mem[lookup] & {LINK_W{arm_a_ahead_hot_reg[lookup]}});
      arm_behind_tail = arm_behind_tail |
          (tail_mem[lookup] & {LINK_W{arm_a_behind_hot_reg[lookup]}});
    end
  end

  always @(posedge clk) begin
    if (arm_accept) begin
      arm_a_link_reg       <= arm_link;
      arm_a_deadline_reg   <= s_arm_deadline;
      arm_a_word_reg       <= arm_word;
      arm_a_ahead_hot_reg  <= {{(BUCKETS - 1) {1'b0}}, 1'b1} << s_arm_deadline[BUCKET_W-1:0];
      arm_a_behind_hot_reg <= {{(BUCKETS - 1) {1'b0}}, 1'b1} << wheel_time_reg[BUCKET_W-1:0];
    end
  end

  wire arm_a_nonempty_ahead = |(nonempty_reg & arm_a_ahead_hot_reg);
  wire arm_a_nonempty_behind = |(nonempty_reg & arm_a_behind_hot_reg);

  // the tail an append writes behind, picked by the lead
  wire [LINK_W-1:0] arm_a_tail = arm_a_same ? arm_b_link_reg :
      arm_a_behind ? arm_behind_tail : arm_ahead_tail;

  always @(posedge clk) begin
    if (arm_a_valid_reg) begin
      arm_b_link_reg <= arm_a_link_reg;
      arm_b_bucket_reg <= arm_a_bucket;
      arm_b_append_reg <= arm_a_append;
      arm_b_tail_reg <= arm_a_tail;
      arm_b_bucket_hot_reg <= {{(BUCKETS - 1) {1'b0}}, 1'b1} << arm_a_bucket;
    end
  end

  // link into the bucket
  wire arm_b_write = arm_b_valid_reg && arm_b_append_reg;

  integer bucket_index;

  always @(posedge clk) begin
    for (bucket_index = 0; bucket_index < BUCKETS; bucket_index = bucket_index + 1) begin
      if (arm_b_valid_reg && arm_b_bucket_hot_reg[bucket_index]) begin
        tail_mem[bucket_index] <= arm_b_link_reg;
        if (!arm_b_append_reg) head_mem[bucket_index] <= arm_b_link_reg;
      end
    end
  end

  // first set bit of each group
  wire [BUCKET_W-1:0] pointer = wheel_time_reg[BUCKET_W-1:0];
  wire [BUCKET_W-1:0] search_pointer = pointer & {BUCKET_W{state_reg == ST_DRAIN}};
  wire [GROUP_W-1:0] pointer_group = search_pointer[BUCKET_W-1:GROUP_W];
  wire [GROUP_SIZE-1:0] pointer_mask = {GROUP_SIZE{1'b1}} << search_pointer[GROUP_W-1:0];
  wire [GROUPS-1:0] group_at = {{(GROUPS - 1) {1'b0}}, 1'b1} << pointer_group;
  wire [GROUPS-1:0] groups_after = {{(GROUPS - 1) {1'b1}}, 1'b0} << pointer_group;
  wire search_launch = (state_reg == ST_DRAIN) && !arm_a_valid_reg && !arm_b_valid_reg;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [GROUP_SIZE-1:0] bits = nonempty_reg[group*GROUP_SIZE+:GROUP_SIZE];
      wire [GROUP_SIZE-1:0] upper = groups_after[group] ? bits :
                                    group_at[group] ? bits & pointer_mask : {GROUP_SIZE{1'b0}};

      always @(posedge clk) begin
        if (search_launch) begin
          find_any_upper_reg[group]   <= |upper;
          find_first_upper_reg[group] <= first_bit(upper);
          find_any_reg[group]         <= |bits;
          find_first_reg[group]       <= first_bit(bits);
        end
      end
    end
  endgenerate

  // first non-empty bucket from the pointer
  wire [GROUP_W-1:0] upper_group = first_bit(find_any_upper_reg);
  wire [GROUP_W-1:0] lower_group = first_bit(find_any_reg);
  wire found_upper = |find_any_upper_reg;
  wire [BUCKET_W-1:0] found_bucket = found_upper ?
      {upper_group, find_first_upper_reg[upper_group]} :
      {lower_group, find_first_reg[lower_group]};
  wire [TIME_W-1:0] found_distance = time_difference(
      {{(TIME_W - BUCKET_W) {1'b0}}, found_bucket}, {{(TIME_W - BUCKET_W) {1'b0}}, pointer}
  );
  wire [TIME_W-1:0] lag = now_reg - wheel_time_reg;
  wire lag_large = |lag[TIME_W-1:BUCKET_W];

  always @(posedge clk) begin
    if (state_reg == ST_FIND) begin
      pick_found_reg    <= |find_any_reg;
      pick_bucket_reg   <= found_bucket;
      pick_distance_reg <= found_distance[BUCKET_W-1:0];
      pick_due_reg      <= lag_large ? DUE_MAX : lag[BUCKET_W-1:0];
    end
  end

  // take the bucket or skip empty ones
  wire pick_take = pick_found_reg && (pick_distance_reg <= pick_due_reg);
  wire [TIME_W-1:0] decide_time = wheel_time_reg & {TIME_W{state_reg == ST_DECIDE}};
  wire [TIME_W-1:0] pick_time = decide_time + {{(TIME_W - BUCKET_W) {1'b0}}, pick_distance_reg};
  wire [TIME_W-1:0] pick_after = decide_time + {{(TIME_W - BUCKET_W) {1'b0}}, pick_distance_reg} + 1'b1;
  wire [TIME_W-1:0] skip_after = decide_time + {{(TIME_W - BUCKET_W) {1'b0}}, pick_due_reg} + 1'b1;
  wire due = !lag[TIME_W-1];
  wire nothing_linked = !any_nonempty_reg && !arm_a_valid_reg && !arm_b_valid_reg;

  // visit one entry a cycle
  // An arm write takes the RAM port ahead of the visit, even for the last entry of a bucket, so
  // a visit step never waits on the RAM read. The port refuses a new arm in every cycle where an
  // arm holds the visit up, and the visit therefore steps at least once in every three cycles
  // whatever the arm load.
  wire [LINK_W-1:0] visit_cur = visit_from_ram_reg ? ram_rdata : visit_cur_reg;
  wire visit_at_last = (visit_cur == visit_last_reg);
  wire visit_step = visit_active_reg && exp_fifo_ready && !arm_b_write;
  wire visit_read = visit_step && !visit_at_last;
  wire visit_done = visit_step && visit_at_last;
  wire visit_held = visit_active_reg && exp_fifo_ready && arm_b_write;

  always @(posedge clk) begin
    if (rst) begin
      state_reg          <= ST_WAIT;
      wheel_time_reg     <= {TIME_W{1'b0}};
      visit_active_reg   <= 1'b0;
      visit_from_ram_reg <= 1'b0;
    end else begin
      case (state_reg)
        ST_WAIT: begin
          if (due && nothing_linked) wheel_time_reg <= now_reg + 1'b1;
          else if (due) state_reg <= ST_DRAIN;
        end
        ST_DRAIN: begin
          if (search_launch) state_reg <= ST_FIND;
        end
        ST_FIND: begin
          state_reg <= ST_DECIDE;
        end
        ST_DECIDE: begin
          if (pick_take) begin
            wheel_time_reg     <= pick_after;
            visit_active_reg   <= 1'b1;
            visit_from_ram_reg <= 1'b0;
            state_reg          <= ST_VISIT;
          end else begin
            wheel_time_reg <= skip_after;
            state_reg      <= ST_WAIT;
          end
        end
        ST_VISIT: begin
          if (visit_done) begin
            visit_active_reg   <= 1'b0;
            visit_from_ram_reg <= 1'b0;
            state_reg          <= ST_WAIT;
          end else if (visit_read) begin
            visit_from_ram_reg <= 1'b1;
          end
        end
        default: state_reg <= ST_WAIT;
      endcase
    end
  end

  // The found bucket is also kept one-hot, so the head and tail are read through an AND-OR
  // tree with no decode in front of it.
  reg [BUCKETS-1:0] pick_bucket_hot_reg;
  reg [BUCKETS-1:0] found_bucket_hot;
  wire [GROUPS-1:0] found_group_hot = found_upper ? lowest_hot(
      find_any_upper_reg
  ) : lowest_hot(
      find_any_reg
  );
  integer hot_group;

  // each group decodes its own first bucket, and the found group gates it
  always @(*) begin
    for (hot_group = 0; hot_group < GROUPS; hot_group = hot_group + 1) begin
      found_bucket_hot[hot_group*GROUP_SIZE+:GROUP_SIZE] = {GROUP_SIZE{found_group_hot[hot_group]}} &
          ({{(GROUP_SIZE - 1) {1'b0}}, 1'b1} << (found_upper ? find_first_upper_reg[hot_group] :
          find_first_reg[hot_group]));
    end
  end

  reg [LINK_W-1:0] found_head;
  reg [LINK_W-1:0] found_tail;
  integer candidate;

  always @(posedge clk) begin
    if (state_reg == ST_FIND) pick_bucket_hot_reg <= found_bucket_hot;
  end

  always @(*) begin
    found_head = {LINK_W{1'b0}};
    found_tail = {LINK_W{1'b0}};
    for (candidate = 0; candidate < BUCKETS; candidate = candidate + 1) begin
      found_head = found_head | (head_mem[candidate] & {LINK_W{pick_bucket_hot_reg[candidate]}});
      found_tail = found_tail | (tail_mem[candidate] & {LINK_W{pick_bucket_hot_reg[candidate]}});
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_DECIDE && pick_take) begin
      visit_cur_reg  <= found_head;
      visit_last_reg <= found_tail;
      visit_time_reg <= pick_time;
    end
  end

  // bucket bitmap, with a flop that tells whether any bucket is non-empty
  reg [BUCKETS-1:0] nonempty_next;

  always @(*) begin
    nonempty_next = nonempty_reg;
    if (state_reg == ST_DECIDE && pick_take) nonempty_next[pick_bucket_reg] = 1'b0;
    if (arm_b_valid_reg) nonempty_next[arm_b_bucket_reg] = 1'b1;
  end

  always @(posedge clk) begin
    if (rst) begin
      nonempty_reg     <= {BUCKETS{1'b0}};
      any_nonempty_reg <= 1'b0;
    end else if ((state_reg == ST_DECIDE) || arm_b_valid_reg) begin
      nonempty_reg     <= nonempty_next;
      any_nonempty_reg <= |nonempty_next;
    end
  end

  // linked bits
  always @(posedge clk) begin
    if (rst) begin
      linked_reg <= {LINKS{1'b0}};
    end else begin
      if (exp_taken) linked_reg[exp_link] <= 1'b0;
      if (arm_b_valid_reg) linked_reg[arm_b_link_reg] <= 1'b1;
    end
  end

  // next pointers
  bln_ram_sp #(
      .DEPTH(LINKS),
      .WIDTH(LINK_W)
  ) u_links (
      .clk  (clk),
      .en   (arm_b_write || visit_read),
      .we   (arm_b_write),
      .addr (arm_b_write ? arm_b_tail_reg : visit_cur),
      .wdata(arm_b_link_reg),
      .rdata(ram_rdata)
  );

  // expiries, leaving from flops
  bln_skid_buffer #(
      .WIDTH(EXP_W)
  ) u_expiries (
      .clk    (clk),
      .rst    (rst),
      .s_valid(visit_step),
      .s_ready(exp_fifo_ready),
      .s_data ({visit_cur, visit_time_reg}),
      .m_valid(exp_fifo_valid),
      .m_ready(m_exp_ready && !rst),
      .m_data (exp_fifo_data)
  );

  assign m_exp_valid = exp_fifo_valid && !rst;
  assign m_exp_owner = exp_fifo_data[EXP_W-1];
  assign m_exp_slot = exp_fifo_data[TIME_W+:SLOT_W];
  assign m_exp_time = exp_fifo_data[TIME_W-1:0];

  assign s_arm_ready = !rst && init_done_reg &&
      ((state_reg == ST_WAIT) || ((state_reg == ST_VISIT) && !visit_held));

  assign busy = (state_reg != ST_WAIT) || !nothing_linked || visit_active_reg || exp_fifo_valid ||
                !exp_fifo_ready;

endmodule
