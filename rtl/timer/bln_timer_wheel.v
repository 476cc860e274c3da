`include "bln_defs.vh"

module bln_timer_wheel #(
    parameter BUCKET_W = 8
) (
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
  localparam BUCKETS = 1 << BUCKET_W;
  // the search splits the bitmap into as many groups as a group has buckets, so BUCKET_W is even
  localparam GROUP_W = BUCKET_W / 2;
  localparam GROUPS = 1 << GROUP_W;
  localparam GROUP_SIZE = 1 << GROUP_W;
  localparam EXP_W = LINK_W + TIME_W;
  localparam [BUCKET_W-1:0] DUE_MAX = {BUCKET_W{1'b1}};
  // the flag vectors are written in words of up to 64 bits, one clock gate each
  localparam BUCKET_WORD_BITS = (BUCKET_W < 6) ? BUCKET_W : 6;
  localparam BUCKET_WORD_W = 1 << BUCKET_WORD_BITS;
  localparam BUCKET_WORDS = BUCKETS >> BUCKET_WORD_BITS;
  localparam LINK_WORD_BITS = (LINK_W < 6) ? LINK_W : 6;
  localparam LINK_WORD_W = 1 << LINK_WORD_BITS;
  localparam LINK_WORDS = LINKS >> LINK_WORD_BITS;

  localparam [2:0] ST_WAIT = 3'd0;
  localparam [2:0] ST_DRAIN = 3'd1;
  localparam [2:0] ST_FIND = 3'd2;
  localparam [2:0] ST_DECIDE = 3'd3;
  localparam [2:0] ST_VISIT = 3'd4;

  // lowest set bit of a group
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
  wire [BUCKETS-1:0] nonempty;
  wire [LINKS-1:0] linked;
  reg [LINK_W-1:0] head_mem[0:BUCKETS-1];
  reg [LINK_W-1:0] tail_mem[0:BUCKETS-1];

  reg arm_a_valid_reg;
  reg [LINK_W-1:0] arm_a_link_reg;
  reg [TIME_W-1:0] arm_a_deadline_reg;
  reg arm_b_valid_reg;
  reg arm_b_append_reg;
  reg arm_b_late_reg;
  reg [LINK_W-1:0] arm_b_link_reg;
  reg [BUCKET_W-1:0] arm_b_bucket_reg;

  reg late_nonempty_reg;
  reg [LINK_W-1:0] late_head_reg;
  reg [LINK_W-1:0] late_tail_reg;

  reg [GROUPS-1:0] find_any_upper_reg;
  reg [GROUPS-1:0] find_any_reg;
  reg [GROUP_W-1:0] find_first_upper_reg[0:GROUPS-1];
  reg [GROUP_W-1:0] find_first_reg[0:GROUPS-1];
  reg pick_found_reg;
  reg [BUCKET_W-1:0] pick_bucket_reg;
  reg [BUCKET_W-1:0] pick_distance_reg;
  reg [BUCKET_W-1:0] pick_due_reg;
  reg pick_early_reg;

  reg visit_active_reg;
  reg visit_from_ram_reg;
  reg [LINK_W-1:0] visit_cur_reg;
  reg [LINK_W-1:0] visit_last_reg;
  reg [TIME_W-1:0] visit_time_reg;

  wire [LINK_W-1:0] ram_rdata;
  wire exp_fifo_ready;
  wire exp_fifo_valid;
  wire [EXP_W-1:0] exp_fifo_data;
  wire [1:0] exp_fifo_count;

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
  wire arm_a_linked = linked[arm_a_link_reg] || arm_a_forward;
  wire [TIME_W-1:0] arm_a_lead = arm_a_deadline_reg - arm_wheel_time;
  wire [BUCKET_W-1:0] arm_a_bucket = arm_a_deadline_reg[BUCKET_W-1:0];

  // A deadline behind the wheel goes on the late list, which the next pass visits ahead of any
  // bucket. In the pointer's bucket it would wait for the next tick once the wheel has left now.
  wire arm_a_late = arm_a_lead[TIME_W-1];
  wire arm_a_append_bucket = nonempty[arm_a_bucket] ||
      (arm_b_valid_reg && !arm_b_late_reg && (arm_b_bucket_reg == arm_a_bucket));
  wire arm_a_append_late = late_nonempty_reg || (arm_b_valid_reg && arm_b_late_reg);
  wire arm_a_append = arm_a_late ? arm_a_append_late : arm_a_append_bucket;

  always @(posedge clk) begin
    if (rst) begin
      arm_a_valid_reg <= 1'b0;
      arm_b_valid_reg <= 1'b0;
    end else begin
      arm_a_valid_reg <= arm_accept;
      arm_b_valid_reg <= arm_a_valid_reg && !arm_a_linked;
    end
  end

  always @(posedge clk) begin
    if (arm_accept) begin
      arm_a_link_reg     <= {s_arm_owner, s_arm_slot};
      arm_a_deadline_reg <= s_arm_deadline;
    end
  end

  always @(posedge clk) begin
    if (arm_a_valid_reg) begin
      arm_b_link_reg   <= arm_a_link_reg;
      arm_b_bucket_reg <= arm_a_bucket;
      arm_b_append_reg <= arm_a_append;
      arm_b_late_reg   <= arm_a_late;
    end
  end

  // link into the bucket
  wire arm_b_write = arm_b_valid_reg && arm_b_append_reg;

  always @(posedge clk) begin
    if (arm_b_valid_reg && !arm_b_late_reg) begin
      tail_mem[arm_b_bucket_reg] <= arm_b_link_reg;
      if (!arm_b_append_reg) head_mem[arm_b_bucket_reg] <= arm_b_link_reg;
    end
  end

  always @(posedge clk) begin
    if (arm_b_valid_reg && arm_b_late_reg) begin
      late_tail_reg <= arm_b_link_reg;
      if (!arm_b_append_reg) late_head_reg <= arm_b_link_reg;
    end
  end

  wire arm_b_late_write = arm_b_write && arm_b_late_reg;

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
      wire [GROUP_SIZE-1:0] bits = nonempty[group*GROUP_SIZE+:GROUP_SIZE];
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
  wire [TIME_W-1:0] lag = now_reg - wheel_time_reg;
  wire lag_large = |lag[TIME_W-1:BUCKET_W];

  always @(posedge clk) begin
    if (state_reg == ST_FIND) begin
      pick_found_reg    <= |find_any_reg;
      pick_bucket_reg   <= found_bucket;
      pick_distance_reg <= found_bucket - pointer;
      pick_due_reg      <= lag_large ? DUE_MAX : lag[BUCKET_W-1:0];
      pick_early_reg    <= lag[TIME_W-1];
    end
  end

  // take the bucket or skip empty ones, with the late list ahead of either
  // A pass that finds the wheel ahead of now takes no bucket and visits only the late list.
  wire pick_take = pick_found_reg && !pick_early_reg && (pick_distance_reg <= pick_due_reg);
  wire pick_skip = !pick_take && !pick_early_reg;
  wire late_take = (state_reg == ST_DECIDE) && late_nonempty_reg;
  wire splice = late_take && pick_take;
  wire [TIME_W-1:0] decide_time = wheel_time_reg & {TIME_W{state_reg == ST_DECIDE}};
  wire [TIME_W-1:0] pick_time = decide_time + {{(TIME_W - BUCKET_W) {1'b0}}, pick_distance_reg};
  wire [TIME_W-1:0] pick_after = decide_time + {{(TIME_W - BUCKET_W) {1'b0}}, pick_distance_reg} + 1'b1;
  wire [TIME_W-1:0] skip_time = decide_time + {{(TIME_W - BUCKET_W) {1'b0}}, pick_due_reg};
  wire [TIME_W-1:0] skip_after = decide_time + {{(TIME_W - BUCKET_W) {1'b0}}, pick_due_reg} + 1'b1;
  wire [TIME_W-1:0] early_time = decide_time - 1'b1;
  wire due = !lag[TIME_W-1];
  wire nothing_linked = !(|nonempty) && !late_nonempty_reg && !arm_a_valid_reg && !arm_b_valid_reg;

  // visit one entry a cycle
  // An arm takes the RAM port ahead of the visit, but the port refuses a new arm in every cycle
  // where an arm holds the visit up. The visit therefore steps at least once in every three
  // cycles whatever the arm load.
  wire [LINK_W-1:0] visit_cur = visit_from_ram_reg ? ram_rdata : visit_cur_reg;
  wire visit_at_last = (visit_cur == visit_last_reg);
  wire visit_step = visit_active_reg && exp_fifo_ready && (visit_at_last || !arm_b_write);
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
          else if (due || late_nonempty_reg) state_reg <= ST_DRAIN;
        end
        ST_DRAIN: begin
          if (search_launch) state_reg <= ST_FIND;
        end
        ST_FIND: begin
          state_reg <= ST_DECIDE;
        end
        ST_DECIDE: begin
          if (pick_take) wheel_time_reg <= pick_after;
          else if (pick_skip) wheel_time_reg <= skip_after;
          if (pick_take || late_take) begin
            visit_active_reg   <= 1'b1;
            visit_from_ram_reg <= 1'b0;
            state_reg          <= ST_VISIT;
          end else begin
            state_reg <= ST_WAIT;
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

  // a pass that only skips empty buckets leaves the visit registers alone
  always @(posedge clk) begin
    if (state_reg == ST_DECIDE && (pick_found_reg || late_nonempty_reg)) begin
      visit_cur_reg  <= late_nonempty_reg ? late_head_reg : head_mem[pick_bucket_reg];
      visit_last_reg <= pick_take ? tail_mem[pick_bucket_reg] : late_tail_reg;
      visit_time_reg <= pick_take ? pick_time : pick_early_reg ? early_time : skip_time;
    end
  end

  // bucket bitmap and linked bits, a gated word of 64 each
  wire bucket_clear = (state_reg == ST_DECIDE) && pick_take;
  wire bucket_set = arm_b_valid_reg && !arm_b_late_reg;
  wire [BUCKET_WORD_W-1:0] bucket_clear_bit = {{(BUCKET_WORD_W - 1) {1'b0}}, 1'b1} <<
      pick_bucket_reg[BUCKET_WORD_BITS-1:0];
  wire [BUCKET_WORD_W-1:0] bucket_set_bit = {{(BUCKET_WORD_W - 1) {1'b0}}, 1'b1} <<
      arm_b_bucket_reg[BUCKET_WORD_BITS-1:0];

  genvar word;
  generate
    for (word = 0; word < BUCKET_WORDS; word = word + 1) begin : g_bucket_word
      wire clear_word = bucket_clear && ((pick_bucket_reg >> BUCKET_WORD_BITS) == word);
      wire set_word = bucket_set && ((arm_b_bucket_reg >> BUCKET_WORD_BITS) == word);
      reg [BUCKET_WORD_W-1:0] bits_reg;
      wire [BUCKET_WORD_W-1:0] bits_next = (bits_reg & ~(bucket_clear_bit & {BUCKET_WORD_W{clear_word}})) |
          (bucket_set_bit & {BUCKET_WORD_W{set_word}});

      wire word_clk;

      bln_clock_gate u_gate (
          .clk    (clk),
          .en     (rst || clear_word || set_word),
          .test_en(1'b0),
          .gclk   (word_clk)
      );

      always @(posedge word_clk) begin
        if (rst) bits_reg <= {BUCKET_WORD_W{1'b0}};
        else bits_reg <= bits_next;
      end

      assign nonempty[word*BUCKET_WORD_W+:BUCKET_WORD_W] = bits_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) late_nonempty_reg <= 1'b0;
    else if (late_take) late_nonempty_reg <= 1'b0;
    else if (arm_b_valid_reg && arm_b_late_reg) late_nonempty_reg <= 1'b1;
  end

  wire [LINK_WORD_W-1:0] link_clear_bit = {{(LINK_WORD_W - 1) {1'b0}}, 1'b1} << exp_link[LINK_WORD_BITS-1:0];
  wire [LINK_WORD_W-1:0] link_set_bit = {{(LINK_WORD_W - 1) {1'b0}}, 1'b1} <<
      arm_b_link_reg[LINK_WORD_BITS-1:0];

  generate
    for (word = 0; word < LINK_WORDS; word = word + 1) begin : g_link_word
      wire clear_word = exp_taken && ((exp_link >> LINK_WORD_BITS) == word);
      wire set_word = arm_b_valid_reg && ((arm_b_link_reg >> LINK_WORD_BITS) == word);
      reg [LINK_WORD_W-1:0] bits_reg;
      wire [LINK_WORD_W-1:0] bits_next = (bits_reg & ~(link_clear_bit & {LINK_WORD_W{clear_word}})) |
          (link_set_bit & {LINK_WORD_W{set_word}});

      wire word_clk;

      bln_clock_gate u_gate (
          .clk    (clk),
          .en     (rst || clear_word || set_word),
          .test_en(1'b0),
          .gclk   (word_clk)
      );

      always @(posedge word_clk) begin
        if (rst) bits_reg <= {LINK_WORD_W{1'b0}};
        else bits_reg <= bits_next;
      end

      assign linked[word*LINK_WORD_W+:LINK_WORD_W] = bits_reg;
    end
  endgenerate

  // next pointers, and the late list's tail joined to the taken bucket
  wire links_to_late_tail = arm_b_late_write || splice;
  wire [LINK_W-1:0] links_addr = links_to_late_tail ? late_tail_reg :
                                 arm_b_write ? tail_mem[arm_b_bucket_reg] : visit_cur;

  bln_ram_sp #(
      .DEPTH(LINKS),
      .WIDTH(LINK_W)
  ) u_links (
      .clk  (clk),
      .en   (arm_b_write || visit_read || splice),
      .we   (arm_b_write || splice),
      .addr (links_addr),
      .wdata(splice ? head_mem[pick_bucket_reg] : arm_b_link_reg),
      .rdata(ram_rdata)
  );

  // expiries
  bln_fifo #(
      .WIDTH(EXP_W),
      .DEPTH(2)
  ) u_expiries (
      .clk    (clk),
      .rst    (rst),
      .s_valid(visit_step),
      .s_ready(exp_fifo_ready),
      .s_data ({visit_cur, visit_time_reg}),
      .m_valid(exp_fifo_valid),
      .m_ready(m_exp_ready && !rst),
      .m_data (exp_fifo_data),
      .count  (exp_fifo_count)
  );

  assign m_exp_valid = exp_fifo_valid && !rst;
  assign m_exp_owner = exp_fifo_data[EXP_W-1];
  assign m_exp_slot = exp_fifo_data[TIME_W+:SLOT_W];
  assign m_exp_time = exp_fifo_data[TIME_W-1:0];

  assign s_arm_ready = !rst && init_done_reg &&
      ((state_reg == ST_WAIT) || ((state_reg == ST_VISIT) && !visit_held));

  assign busy = (state_reg != ST_WAIT) || !nothing_linked || visit_active_reg ||
                (exp_fifo_count != 2'd0);

endmodule
