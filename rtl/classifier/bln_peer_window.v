`include "bln_defs.vh"

module bln_peer_window (
    input  wire                           clk,
    input  wire                           rst,
    input  wire [        `BLN_TIME_W-1:0] now,
    input  wire [        `BLN_TIME_W-1:0] cfg_hole_timeout,
    output wire                           init_done,
    // read at stage 1
    input  wire                           s1_read,
    input  wire [       `BLN_EP_ID_W-1:0] s1_src,
    input  wire [                    4:0] s1_word_index,
    // stage 2
    input  wire                           s2_valid,
    input  wire [                   25:0] s2_word_number,
    input  wire [         `BLN_INC_W-1:0] s2_src_inc,
    input  wire                           s2_same_peer4,
    input  wire                           s2_same_word4,
    input  wire                           s2_same_peer3,
    input  wire                           s2_same_word3,
    input  wire [         `BLN_INC_W-1:0] s3_src_inc,
    // stage 3 classification
    input  wire                           s3_valid,
    input  wire [                   13:0] s3_msn,
    output wire                           s3_older,
    output wire                           s3_behind,
    output wire                           s3_in_window,
    output wire                           s3_seen,
    output wire                           s3_timeout,
    output wire                           s3_in_window_after_skip,
    // stage 3 update
    input  wire                           s3_active,
    input  wire                           s3_mark,
    input  wire                           s3_skip,
    input  wire [       `BLN_EP_ID_W-1:0] s3_src,
    output wire [`BLN_POSTED_COUNT_W-1:0] row_held_next,
    output wire [`BLN_POSTED_COUNT_W-1:0] word_held_next
);

  localparam MSN_W = `BLN_MSN_W;
  localparam INC_W = `BLN_INC_W;
  localparam TIME_W = `BLN_TIME_W;
  localparam SRC_W = `BLN_EP_ID_W;
  localparam WORDS = `BLN_WINDOW_BITS / 64;
  localparam WORD_INDEX_W = `BLN_WINDOW_LOG2 - 6;
  localparam BASE_W = MSN_W - 6;
  localparam STEP_W = WORD_INDEX_W + 1;
  localparam CURRENT_LO = 0;
  localparam FULL_LO = CURRENT_LO + WORDS;
  localparam HOLE_LO = FULL_LO + WORDS;
  localparam BASE_LO = HOLE_LO + TIME_W;
  localparam INC_LO = BASE_LO + BASE_W;
  localparam PAST_LO = INC_LO + INC_W;
  localparam ROW_W = PAST_LO + 1;
  localparam [SRC_W-1:0] LAST_ROW = {SRC_W{1'b1}};

  // row init, incarnation 0 marks an unused row
  reg init_active_reg;
  reg [SRC_W-1:0] init_row_reg;

  assign init_done = !init_active_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_active_reg <= 1'b1;
      init_row_reg    <= {SRC_W{1'b0}};
    end else if (init_active_reg) begin
      init_row_reg <= init_row_reg + 1'b1;
      if (init_row_reg == LAST_ROW) init_active_reg <= 1'b0;
    end
  end

  // stage 4 write-back
  reg                     s4_row_write_reg;
  reg                     s4_word_write_reg;
  reg  [       SRC_W-1:0] s4_src_reg;
  reg  [WORD_INDEX_W-1:0] s4_word_index_reg;
  reg  [       ROW_W-1:0] s4_row_reg;
  reg  [            63:0] s4_word_reg;
  reg                     s4_reset_reg;
  reg  [      STEP_W-1:0] s4_step_reg;
  reg                     s4_hole_set_reg;

  wire [       ROW_W-1:0] row_rdata;
  wire [            63:0] word_rdata;

  // writes are posted, so a read never waits for one and sees every write issued up to its own cycle; the
  // banks split even and odd peers, so consecutive peers read and write in one cycle
  bln_ram_posted #(
      .DEPTH  (`BLN_N_EP),
      .WIDTH   (ROW_W),
      .ENTRIES (`BLN_POSTED_ENTRIES),
      .BANK_BIT(0)
  ) u_rows (
      .clk       (clk),
      .rst       (rst),
      .clear     (init_active_reg),
      .clear_addr(init_row_reg),
      .read      (s1_read),
      .read_addr (s1_src),
      .rdata     (row_rdata),
      .write     (s4_row_write_reg),
      .write_addr(s4_src_reg),
      .write_data(s4_row_reg),
      .held_next (row_held_next)
  );

  // the seen words need no init, a word whose current bit is clear reads as zero
  bln_ram_posted #(
      .DEPTH  (`BLN_N_EP * WORDS),
      .WIDTH   (64),
      .ENTRIES (`BLN_POSTED_ENTRIES),
      .BANK_BIT(WORD_INDEX_W)
  ) u_seen (
      .clk       (clk),
      .rst       (rst),
      .clear     (1'b0),
      .clear_addr({(SRC_W + WORD_INDEX_W) {1'b0}}),
      .read      (s1_read),
      .read_addr ({s1_src, s1_word_index}),
      .rdata     (word_rdata),
      .write     (s4_word_write_reg),
      .write_addr({s4_src_reg, s4_word_index_reg}),
      .write_data(s4_word_reg),
      .held_next (word_held_next)
  );

  // stage 2: take the row and word written by the operation at stage 4
  wire [ROW_W-1:0] s2_row = (s2_same_peer4 && s4_row_write_reg) ? s4_row_reg : row_rdata;
  wire [63:0] s2_word = (s2_same_word4 && s4_word_write_reg) ? s4_word_reg : word_rdata;

  wire [INC_W-1:0] s2_row_inc = s2_row[INC_LO+:INC_W];

  // distances in three carry-select pieces, because the ram read leaves no time for a borrow chain
  // across all 26 bits
  function [25:0] distance_of;
    input [25:0] to;
    input [25:0] from;
    reg [9:0] low_part;
    reg [9:0] mid_part;
    reg [9:0] mid_part_borrowed;
    reg [7:0] high_part;
    reg [7:0] high_part_borrowed;
    begin
      low_part = {1'b0, to[8:0]} - {1'b0, from[8:0]};
      mid_part = {1'b0, to[17:9]} - {1'b0, from[17:9]};
      mid_part_borrowed = {1'b0, to[17:9]} - {1'b0, from[17:9]} - 10'd1;
      high_part = to[25:18] - from[25:18];
      high_part_borrowed = to[25:18] - from[25:18] - 8'd1;
      if (low_part[9])
        distance_of = {mid_part_borrowed[9] ? high_part_borrowed : high_part, mid_part_borrowed[8:0], low_part[8:0]};
      else distance_of = {mid_part[9] ? high_part_borrowed : high_part, mid_part[8:0], low_part[8:0]};
    end
  endfunction

  wire [BASE_W-1:0] ram_distance = distance_of(s2_word_number, row_rdata[BASE_LO+:BASE_W]);
  wire [BASE_W-1:0] ahead_distance = distance_of(s2_word_number, s4_row_reg[BASE_LO+:BASE_W]);
  wire [BASE_W-1:0] s2_distance = (s2_same_peer4 && s4_row_write_reg) ? ahead_distance : ram_distance;
  wire [INC_W-1:0] s2_inc_diff = s2_src_inc - s2_row_inc;
  wire [INC_W-1:0] s2_inc_diff3 = s2_src_inc - s3_src_inc;
  // the age is taken from both rows and selected late, like the distance
  wire [TIME_W-1:0] ram_age = now - row_rdata[HOLE_LO+:TIME_W];
  wire [TIME_W-1:0] ahead_age = now - s4_row_reg[HOLE_LO+:TIME_W];
  wire [TIME_W-1:0] s2_age = (s2_same_peer4 && s4_row_write_reg) ? ahead_age : ram_age;

  reg s3_row_newer_reg;
  reg s3_row_older_reg;
  reg s3_ahead_newer_reg;
  reg s3_ahead_older_reg;
  reg [TIME_W-1:0] s3_age_reg;
  reg s3_row_small_reg;
  reg s3_row_half_reg;
  reg s3_row_top_reg;
  reg [7:0] s3_row_low_reg;
  reg s3_zero_small_reg;
  reg s3_zero_half_reg;
  reg s3_zero_top_reg;
  reg s3_same_peer4_reg;
  reg s3_same_word4_reg;
  reg [ROW_W-1:0] s3_row_reg;
  reg [63:0] s3_word_reg;

  always @(posedge clk) begin
    if (s2_valid) begin
      s3_row_newer_reg   <= (s2_row_inc == 0) || (s2_inc_diff != 0 && !s2_inc_diff[INC_W-1]);
      s3_row_older_reg   <= (s2_row_inc != 0) && s2_inc_diff[INC_W-1];
      s3_ahead_newer_reg <= (s2_inc_diff3 != 0) && !s2_inc_diff3[INC_W-1];
      s3_ahead_older_reg <= s2_inc_diff3[INC_W-1];
      s3_age_reg         <= s2_age;
      s3_row_small_reg   <= (s2_distance[BASE_W-1:8] == 0);
      s3_row_half_reg    <= s2_distance[BASE_W-1] && (s2_distance[BASE_W-2:8] == 0);
      s3_row_top_reg     <= s2_distance[BASE_W-1];
      s3_row_low_reg     <= s2_distance[7:0];
      s3_zero_small_reg  <= (s2_word_number[BASE_W-1:8] == 0);
      s3_zero_half_reg   <= s2_word_number[BASE_W-1] && (s2_word_number[BASE_W-2:8] == 0);
      s3_zero_top_reg    <= s2_word_number[BASE_W-1];
      s3_same_peer4_reg  <= s2_same_peer3;
      s3_same_word4_reg  <= s2_same_word3;
      s3_row_reg         <= s2_row;
      s3_word_reg        <= s2_word;
    end
  end

  // the base word count one round further on, taken from either row
  wire [BASE_W-WORD_INDEX_W-1:0] s3_next_round = s3_row_reg[BASE_LO+WORD_INDEX_W+:BASE_W-WORD_INDEX_W] + 1'b1;
  wire [BASE_W-WORD_INDEX_W-1:0] s4_next_round = s4_row_reg[BASE_LO+WORD_INDEX_W+:BASE_W-WORD_INDEX_W] + 1'b1;

  // stage 3: the operation at stage 4 is one older, its row is the base of this one
  wire ahead_row = s3_same_peer4_reg && s4_row_write_reg;
  wire ahead_reset = ahead_row && s4_reset_reg;
  wire [ROW_W-1:0] row = ahead_row ? s4_row_reg : s3_row_reg;
  wire [63:0] stored_word = (s3_same_word4_reg && s4_word_write_reg) ? s4_word_reg : s3_word_reg;

  wire s3_newer = ahead_reset ? s3_ahead_newer_reg : s3_row_newer_reg;
  assign s3_older = ahead_reset ? s3_ahead_older_reg : s3_row_older_reg;
  wire own_reset = s3_newer;

  // a reset row has base 0, so the distance is the word number itself
  wire from_zero = own_reset || ahead_reset;
  wire [STEP_W-1:0] step = (own_reset || !ahead_row) ? {STEP_W{1'b0}} : s4_step_reg;
  wire close = from_zero ? s3_zero_small_reg : s3_row_small_reg;
  wire half_way = from_zero ? s3_zero_half_reg : s3_row_half_reg;
  wire upper = from_zero ? s3_zero_top_reg : s3_row_top_reg;
  wire [7:0] low = from_zero ? s3_msn[13:6] : s3_row_low_reg;
  wire [8:0] position = {1'b0, low} - {{(9 - STEP_W) {1'b0}}, step};

  assign s3_behind = close ? position[8] : half_way ? !position[8] : upper;
  assign s3_in_window = close && !position[8] && (position[7:5] == 0);
  wire base_word = close && (position == 0);
  wire near_ahead = close && (position[8:5] == 4'b0001);
  wire window_end = close && (position == 9'd32);
  wire past_base = !s3_behind && !base_word;

  // the hole clock runs only once a header past the base word has shown that the whole base word
  // was sent, and a header that starts it finds the hole fresh
  wire past = !own_reset && row[PAST_LO];
  wire hole_fresh = own_reset || (ahead_row && s4_hole_set_reg) || !past;

  // serial order puts a hole time older than 2^15 ticks ahead of now, so such an age counts as expired
  wire hole_expired = s3_age_reg[TIME_W-1] || (s3_age_reg >= cfg_hole_timeout);
  assign s3_timeout = hole_fresh ? (cfg_hole_timeout == 0) : hole_expired;

  // row as this header finds it
  wire [WORDS-1:0] full = own_reset ? {WORDS{1'b0}} : row[FULL_LO+:WORDS];
  wire [WORDS-1:0] current = own_reset ? {WORDS{1'b0}} : row[CURRENT_LO+:WORDS];
  wire [BASE_W-1:0] base = own_reset ? {BASE_W{1'b0}} : row[BASE_LO+:BASE_W];
  wire [WORD_INDEX_W-1:0] word_index = s3_msn[`BLN_WINDOW_LOG2-1:6];
  wire [5:0] bit_index = s3_msn[5:0];
  wire [63:0] word = current[word_index] ? stored_word : 64'd0;

  assign s3_seen = full[word_index] || word[bit_index];

  // base advance: the base word counts as full, the base moves to the next word that is not
  wire [WORD_INDEX_W-1:0] base_index = base[WORD_INDEX_W-1:0];
  wire [WORDS-1:0] base_bit = {{(WORDS - 1) {1'b0}}, 1'b1} << base_index;
  wire [WORDS-1:0] open_words = ~(full | base_bit);
  wire [WORDS-1:0] from_base = ~(base_bit - 1'b1);
  wire [WORDS-1:0] open_above = open_words & from_base;

  reg [WORD_INDEX_W-1:0] first_above;
  reg [WORD_INDEX_W-1:0] first_any;
  integer index;
  always @(*) begin
    first_above = {WORD_INDEX_W{1'b0}};
    first_any   = {WORD_INDEX_W{1'b0}};
    for (index = WORDS - 1; index >= 0; index = index - 1) begin
      if (open_above[index]) first_above = index[WORD_INDEX_W-1:0];
      if (open_words[index]) first_any = index[WORD_INDEX_W-1:0];
    end
  end

  wire found_above = |open_above;
  wire all_full = ~|open_words;
  wire [WORD_INDEX_W-1:0] next_index = found_above ? first_above : all_full ? base_index : first_any;
  wire [WORDS-1:0] next_bit = {{(WORDS - 1) {1'b0}}, 1'b1} << next_index;
  wire [WORDS-1:0] below_next = next_bit - 1'b1;
  wire [WORDS-1:0] leaving = all_full ? {WORDS{1'b1}} :
                             found_above ? (from_base & below_next) : (from_base | below_next);
  wire [BASE_W-WORD_INDEX_W-1:0] next_round = own_reset ? {{(BASE_W - WORD_INDEX_W - 1) {1'b0}}, 1'b1} :
                                             ahead_row ? s4_next_round : s3_next_round;
  wire [BASE_W-1:0] advanced_base = {found_above ? base[BASE_W-1:WORD_INDEX_W] : next_round, next_index};
  wire [STEP_W-1:0] advance_step = all_full ? {1'b1, {WORD_INDEX_W{1'b0}}} : {1'b0, next_index - base_index};

  // after a skip the header lands in the window only in a word that the base just left
  assign s3_in_window_after_skip = near_ahead && leaving[word_index];

  // update
  wire [WORDS-1:0] word_bit = {{(WORDS - 1) {1'b0}}, 1'b1} << word_index;
  wire [63:0] marked_word = (s3_skip ? 64'd0 : word) | ({63'd0, 1'b1} << bit_index);
  wire word_full = s3_mark && (&marked_word);
  wire advance = s3_skip || (word_full && (word_index == base_index));
  wire [WORDS-1:0] full_marked = full | (word_full ? word_bit : {WORDS{1'b0}});
  wire [WORDS-1:0] current_marked = current | (s3_mark ? word_bit : {WORDS{1'b0}});
  wire [WORDS-1:0] full_next = advance ? (full_marked & ~leaving) : full_marked;
  wire [WORDS-1:0] current_next = (advance ? (current_marked & ~leaving) : current_marked) |
                                  ((s3_skip && s3_mark) ? word_bit : {WORDS{1'b0}});
  // when all 32 words move, a header at the old window end lands in the new base word and leaves past clear
  wire past_next = advance ? (s3_skip && !(all_full && window_end)) : (past || past_base);

  // a header about a seen msn tells nothing of the unseen ones, so it leaves the hole time alone
  wire hole_set = own_reset || advance || (base_word && !s3_seen) || (past_base && !past);
  wire row_write = s3_valid && s3_active && (s3_mark || hole_set);

  always @(posedge clk) begin
    if (rst) begin
      s4_row_write_reg  <= 1'b0;
      s4_word_write_reg <= 1'b0;
    end else begin
      s4_row_write_reg  <= row_write;
      s4_word_write_reg <= s3_valid && s3_active && s3_mark;
    end
  end

  always @(posedge clk) begin
    if (s3_valid) begin
      s4_src_reg                    <= s3_src;
      s4_word_index_reg             <= word_index;
      s4_row_reg[PAST_LO]           <= past_next;
      s4_row_reg[INC_LO+:INC_W]     <= own_reset ? s3_src_inc : row[INC_LO+:INC_W];
      s4_row_reg[BASE_LO+:BASE_W]   <= advance ? advanced_base : base;
      s4_row_reg[HOLE_LO+:TIME_W]   <= hole_set ? now : row[HOLE_LO+:TIME_W];
      s4_row_reg[FULL_LO+:WORDS]    <= full_next;
      s4_row_reg[CURRENT_LO+:WORDS] <= current_next;
      s4_word_reg                   <= marked_word;
      s4_reset_reg                  <= own_reset;
      s4_step_reg                   <= advance ? advance_step : {STEP_W{1'b0}};
      s4_hole_set_reg               <= hole_set;
    end
  end

endmodule
