`include "bln_defs.vh"

// Every level runs this module with the same ports and state fields. The entry stage, the
// root and the last levels leave some of them unconnected inside, so unused bits are expected.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */

module bln_srpt_heap_level #(
    parameter LEVELS = 10,
    parameter SLOT_W = 10,
    parameter LEVEL = 0,
    // derived, not for override
    parameter ITEM_W = 1 + `BLN_KEY_W + `BLN_ARRIVAL_W + SLOT_W,
    parameter ENTRY_W = ITEM_W + LEVELS,
    parameter QUAD_W = 4 * ENTRY_W,
    parameter STATE_W = 4 + 2 * ITEM_W + LEVELS + 2 * QUAD_W + 14 * 8 + 8,
    parameter DECISION_W = 3 + LEVELS + 3 * ITEM_W
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire [   STATE_W-1:0] in_state,
    input  wire [   ENTRY_W-1:0] root_entry,
    input  wire [    QUAD_W-1:0] own_wr_quad,
    input  wire [    QUAD_W-1:0] child_wr_quad,
    input  wire [    QUAD_W-1:0] fresh_wr_quad,
    input  wire                  own_wr_valid_next,
    input  wire [    LEVELS-1:0] own_wr_row_next,
    input  wire                  child_wr_valid_next,
    input  wire [    LEVELS-1:0] child_wr_row_next,
    input  wire                  fresh_wr_valid_next,
    input  wire [    LEVELS-1:0] fresh_wr_row_next,
    input  wire [    QUAD_W-1:0] fresh_rdata,
    input  wire [DECISION_W-1:0] pending,
    output wire [   STATE_W-1:0] out_state,
    output wire                  read_en,
    output wire [    LEVELS-1:0] read_row,
    output wire                  write_en,
    output wire [    LEVELS-1:0] write_row,
    output wire [    QUAD_W-1:0] write_quad,
    output wire [DECISION_W-1:0] decision,
    output wire                  res_valid,
    output wire                  res_empty,
    output wire [    ITEM_W-1:0] res_item
);

  localparam KEY_W = `BLN_KEY_W;
  localparam HALF_W = `BLN_ARRIVAL_W / 2;
  localparam OCC_W = LEVELS;
  localparam CODE_W = 8;

  // item fields, valid bit on top
  localparam VALID_BIT = ITEM_W - 1;
  localparam KEY_LSB = 2 * HALF_W + SLOT_W;
  localparam HIGH_LSB = HALF_W + SLOT_W;
  localparam LOW_LSB = SLOT_W;

  localparam [1:0] OP_INSERT = `BLN_HEAP_OP_INSERT;
  localparam [1:0] OP_EXTRACT = `BLN_HEAP_OP_EXTRACT;
  localparam [1:0] OP_REPLACE = `BLN_HEAP_OP_REPLACE;

  // what the deciding node receives
  localparam [1:0] SEL_KEEP = 2'd0;
  localparam [1:0] SEL_NEW = 2'd1;
  localparam [1:0] SEL_LEFT = 2'd2;
  localparam [1:0] SEL_RIGHT = 2'd3;

  localparam [OCC_W-1:0] CHILD_SIZE = (LEVEL + 1 < LEVELS) ? ((1 << (LEVELS - LEVEL - 1)) - 1) : 0;
  localparam CHILD_IS_LEAF = (LEVEL + 1 == LEVELS - 1);
  localparam HAS_CHILD = (LEVEL + 1 <= LEVELS - 1);
  localparam HAS_FRESH = (LEVEL + 2 <= LEVELS - 1);
  localparam HAS_READ = (LEVEL + 3 <= LEVELS - 1);

  // state fields, low to high
  localparam S_ACT = 0;
  localparam S_KIND = 1;
  localparam S_DISPLACED = 3;
  localparam S_X = 4;
  localparam S_CARRY = S_X + ITEM_W;
  localparam S_PATH = S_CARRY + ITEM_W;
  localparam S_OWN = S_PATH + LEVELS;
  localparam S_CHILD = S_OWN + QUAD_W;
  localparam S_BASE = S_CHILD + QUAD_W;
  localparam S_INSERT = S_BASE + 6 * CODE_W;
  localparam S_ALT_X = S_INSERT + 2 * CODE_W;
  localparam S_ALT_S = S_ALT_X + 3 * CODE_W;
  localparam S_PEND_HIT = S_ALT_S + 3 * CODE_W;
  localparam S_PEND_POS = S_PEND_HIT + 1;
  localparam S_PEND_SEL = S_PEND_POS + 2;
  localparam S_OWN_HIT = S_PEND_SEL + 2;
  localparam S_CHILD_HIT = S_OWN_HIT + 1;
  localparam S_FRESH_HIT = S_CHILD_HIT + 1;

  // decision fields, low to high
  localparam D_ACT = 0;
  localparam D_SEL = 1;
  localparam D_PATH = 3;
  localparam D_X = D_PATH + LEVELS;

  function [CODE_W-1:0] compare_code;
    input [ITEM_W-1:0] a;
    input [ITEM_W-1:0] b;
    begin
      compare_code = {
        a[VALID_BIT],
        b[VALID_BIT],
        a[KEY_LSB+:KEY_W] < b[KEY_LSB+:KEY_W],
        a[KEY_LSB+:KEY_W] == b[KEY_LSB+:KEY_W],
        a[HIGH_LSB+:HALF_W] < b[HIGH_LSB+:HALF_W],
        a[HIGH_LSB+:HALF_W] == b[HIGH_LSB+:HALF_W],
        a[LOW_LSB+:HALF_W] < b[LOW_LSB+:HALF_W],
        a[LOW_LSB+:HALF_W] == b[LOW_LSB+:HALF_W]
      };
    end
  endfunction

  // an empty place orders after every item
  function code_less;
    input [CODE_W-1:0] code;
    begin
      code_less = code[7] & (!code[6] | code[5] | (code[4] & (code[3] | (code[2] & code[1]))));
    end
  endfunction

  function code_same;
    input [CODE_W-1:0] code;
    begin
      code_same = (!code[7] & !code[6]) | (code[7] & code[6] & code[4] & code[2] & code[0]);
    end
  endfunction

  function [ENTRY_W-1:0] entry_of;
    input [QUAD_W-1:0] quad;
    input [1:0] index;
    begin
      case (index)
        2'd0: entry_of = quad[0+:ENTRY_W];
        2'd1: entry_of = quad[ENTRY_W+:ENTRY_W];
        2'd2: entry_of = quad[2*ENTRY_W+:ENTRY_W];
        default: entry_of = quad[3*ENTRY_W+:ENTRY_W];
      endcase
    end
  endfunction

  function [CODE_W-1:0] code_of;
    input [3*CODE_W-1:0] codes;
    input [1:0] index;
    begin
      case (index)
        2'd0: code_of = codes[0+:CODE_W];
        2'd1: code_of = codes[CODE_W+:CODE_W];
        default: code_of = codes[2*CODE_W+:CODE_W];
      endcase
    end
  endfunction

  // incoming state
  wire                in_act = in_state[S_ACT];
  wire [         1:0] in_kind = in_state[S_KIND+:2];
  wire                in_displaced = in_state[S_DISPLACED];
  wire [  ITEM_W-1:0] in_x = in_state[S_X+:ITEM_W];
  wire [  ITEM_W-1:0] in_carry = in_state[S_CARRY+:ITEM_W];
  wire [  LEVELS-1:0] in_path = in_state[S_PATH+:LEVELS];
  wire [  QUAD_W-1:0] in_own = in_state[S_OWN+:QUAD_W];
  wire [  QUAD_W-1:0] in_child = in_state[S_CHILD+:QUAD_W];
  wire [6*CODE_W-1:0] in_base = in_state[S_BASE+:6*CODE_W];
  wire [2*CODE_W-1:0] in_insert = in_state[S_INSERT+:2*CODE_W];
  wire [3*CODE_W-1:0] in_alt_x = in_state[S_ALT_X+:3*CODE_W];
  wire [3*CODE_W-1:0] in_alt_s = in_state[S_ALT_S+:3*CODE_W];
  wire                in_pend_hit = in_state[S_PEND_HIT];
  wire [         1:0] in_pend_pos = in_state[S_PEND_POS+:2];
  wire [         1:0] in_pend_sel = in_state[S_PEND_SEL+:2];
  wire                in_own_hit = in_state[S_OWN_HIT];
  wire                in_child_hit = in_state[S_CHILD_HIT];
  wire                in_fresh_hit = in_state[S_FRESH_HIT];

  wire                inserting = (in_kind == OP_INSERT);

  // Rows as they stand this cycle: own level, child level, grandchild level. Whether a pending
  // write covers a row was decided one stage up, so the wide row muxes select on a flop.
  wire [  QUAD_W-1:0] own_quad;
  wire [  QUAD_W-1:0] child_quad;
  wire [  QUAD_W-1:0] fresh_quad;

  generate
    if (LEVEL == 0) begin : g_own_root
      assign own_quad = {{(3 * ENTRY_W) {1'b0}}, root_entry};
    end else begin : g_own_row
      assign own_quad = in_own_hit ? own_wr_quad : in_own;
    end

    if (LEVEL < 0) begin : g_child_root
      assign child_quad = {{(3 * ENTRY_W) {1'b0}}, root_entry};
    end else if (HAS_CHILD) begin : g_child_row
      assign child_quad = in_child_hit ? child_wr_quad : in_child;
    end else begin : g_child_none
      assign child_quad = {QUAD_W{1'b0}};
    end

    if (HAS_FRESH) begin : g_fresh_row
      assign fresh_quad = in_fresh_hit ? fresh_wr_quad : fresh_rdata;
    end else begin : g_fresh_none
      assign fresh_quad = {QUAD_W{1'b0}};
    end
  endgenerate

  // node and its children
  wire half = in_path[0];
  wire [1:0] pos = in_path[1:0];
  wire [ENTRY_W-1:0] node = entry_of(own_quad, pos);
  wire [ITEM_W-1:0] node_item = node[OCC_W+:ITEM_W];
  wire [OCC_W-1:0] node_occ = node[OCC_W-1:0];
  wire [ENTRY_W-1:0] left = entry_of(child_quad, {half, 1'b0});
  wire [ENTRY_W-1:0] right = entry_of(child_quad, {half, 1'b1});
  wire [ITEM_W-1:0] left_item = left[OCC_W+:ITEM_W];
  wire [ITEM_W-1:0] right_item = right[OCC_W+:ITEM_W];

  // finish the compares started one stage up
  wire [3*CODE_W-1:0] base_codes = half ? in_base[3*CODE_W+:3*CODE_W] : in_base[0+:3*CODE_W];
  wire [CODE_W-1:0] base_lx = base_codes[0+:CODE_W];
  wire [CODE_W-1:0] base_rx = base_codes[CODE_W+:CODE_W];
  wire [CODE_W-1:0] base_rl = base_codes[2*CODE_W+:CODE_W];
  wire [CODE_W-1:0] code_xn = half ? in_insert[CODE_W+:CODE_W] : in_insert[0+:CODE_W];
  wire [1:0] alt_index = in_pend_sel - 2'd1;
  wire [CODE_W-1:0] alt_x = code_of(in_alt_x, alt_index);
  wire [CODE_W-1:0] alt_s = code_of(in_alt_s, alt_index);

  // The previous operation wrote one of these children in the cycle the compares ran,
  // so its compares against the written candidate replace the stale ones.
  wire pend_here = in_pend_hit && (in_pend_pos[1] == half) && (in_pend_sel != SEL_KEEP);
  wire [CODE_W-1:0] code_lx = (pend_here && !in_pend_pos[0]) ? alt_x : base_lx;
  wire [CODE_W-1:0] code_rx = (pend_here && in_pend_pos[0]) ? alt_x : base_rx;
  wire [CODE_W-1:0] code_rl = pend_here ? alt_s : base_rl;

  wire go_right = code_less(code_rl);
  wire child_wins = go_right ? code_less(code_rx) : code_less(code_lx);
  wire x_first = code_less(code_xn);
  wire root_before_x = !code_less(code_xn) && !code_same(code_xn);

  // root decides whether anything moves
  wire start_ok;
  generate
    if (LEVEL == 0) begin : g_root_gate
      assign start_ok = inserting
          || (in_kind == OP_EXTRACT && node_item[VALID_BIT])
          || (in_kind == OP_REPLACE && root_before_x);
    end else begin : g_no_gate
      assign start_ok = 1'b1;
    end
  endgenerate

  wire active = in_act && start_ok;

  // new node value
  wire [ITEM_W-1:0] sift_item = child_wins ? (go_right ? right_item : left_item) : in_x;
  wire [ITEM_W-1:0] insert_item = in_displaced ? in_carry : (x_first ? in_x : node_item);
  wire [ITEM_W-1:0] new_item = inserting ? insert_item : sift_item;
  wire [OCC_W-1:0] occ_step = inserting ? {{(OCC_W - 1) {1'b0}}, 1'b1} :
      (in_kind == OP_EXTRACT) ? {OCC_W{1'b1}} : {OCC_W{1'b0}};
  wire [OCC_W-1:0] new_occ = node_occ + occ_step;
  wire [ENTRY_W-1:0] new_entry = {new_item, new_occ};

  wire [1:0] sift_sel = child_wins ? (go_right ? SEL_RIGHT : SEL_LEFT) : SEL_NEW;
  wire [1:0] insert_sel = in_displaced ? SEL_LEFT : (x_first ? SEL_NEW : SEL_KEEP);

  // next place
  wire left_full = CHILD_IS_LEAF ? left_item[VALID_BIT] : (left[OCC_W-1:0] == CHILD_SIZE);
  wire continues;
  wire dir;
  generate
    if (LEVEL < 0) begin : g_enter
      assign continues = 1'b1;
      assign dir = 1'b0;
    end else begin : g_descend
      assign continues = (LEVEL < LEVELS - 1) && (inserting ? node_item[VALID_BIT] : child_wins);
      assign dir = inserting ? left_full : go_right;
    end
  endgenerate

  wire next_act = active && continues;
  wire [LEVELS-1:0] next_path = {in_path[LEVELS-2:0], dir};

  // pending writes that will cover the next place's rows
  wire [LEVELS-1:0] path_zero = {in_path[LEVELS-2:0], 1'b0};
  wire [LEVELS-1:0] path_one = {in_path[LEVELS-2:0], 1'b1};
  wire next_own_hit = own_wr_valid_next && (own_wr_row_next == (path_zero >> 2));
  wire next_child_hit = child_wr_valid_next && (child_wr_row_next == (path_zero >> 1));
  wire fresh_hit_zero = fresh_wr_valid_next && (fresh_wr_row_next == path_zero);
  wire fresh_hit_one = fresh_wr_valid_next && (fresh_wr_row_next == path_one);
  wire next_fresh_hit = dir ? fresh_hit_one : fresh_hit_zero;

  // compares for the next place, for both candidates
  wire [6*CODE_W-1:0] next_base;
  wire [2*CODE_W-1:0] next_insert;
  genvar candidate;
  generate
    for (candidate = 0; candidate < 2; candidate = candidate + 1) begin : g_candidate
      wire [ ITEM_W-1:0] grand_left = fresh_quad[(2*candidate)*ENTRY_W+OCC_W+:ITEM_W];
      wire [ ITEM_W-1:0] grand_right = fresh_quad[(2*candidate+1)*ENTRY_W+OCC_W+:ITEM_W];
      wire [ENTRY_W-1:0] child = entry_of(child_quad, {half, candidate == 1});
      wire [ ITEM_W-1:0] child_item = child[OCC_W+:ITEM_W];
      assign next_base[(3*candidate+0)*CODE_W+:CODE_W] = compare_code(grand_left, in_x);
      assign next_base[(3*candidate+1)*CODE_W+:CODE_W] = compare_code(grand_right, in_x);
      assign next_base[(3*candidate+2)*CODE_W+:CODE_W] = compare_code(grand_right, grand_left);
      assign next_insert[candidate*CODE_W+:CODE_W] = compare_code(in_x, child_item);
    end
  endgenerate

  // the operation one level below decides a grandchild row this cycle
  wire pend_act = pending[D_ACT];
  wire [1:0] pend_sel = pending[D_SEL+:2];
  wire [LEVELS-1:0] pend_path = pending[D_PATH+:LEVELS];
  wire pend_hit = pend_act && ((pend_path >> 2) == in_path);
  wire [1:0] pend_pos = pend_path[1:0];
  wire [1:0] pend_other = pend_pos ^ 2'd1;
  wire [ENTRY_W-1:0] pend_sibling_entry = entry_of(fresh_quad, pend_other);
  wire [ITEM_W-1:0] pend_sibling = pend_sibling_entry[OCC_W+:ITEM_W];
  wire [3*CODE_W-1:0] next_alt_x;
  wire [3*CODE_W-1:0] next_alt_s;
  genvar alternative;
  generate
    for (alternative = 0; alternative < 3; alternative = alternative + 1) begin : g_alternative
      wire [ITEM_W-1:0] value = pending[D_X+alternative*ITEM_W+:ITEM_W];
      assign next_alt_x[alternative*CODE_W+:CODE_W] = compare_code(value, in_x);
      assign next_alt_s[alternative*CODE_W+:CODE_W] = pend_pos[0] ? compare_code(
          value, pend_sibling
      ) : compare_code(
          pend_sibling, value
      );
    end
  endgenerate

  // next stage registers
  reg                act_reg;
  reg [         1:0] kind_reg;
  reg                displaced_reg;
  reg [  ITEM_W-1:0] x_reg;
  reg [  ITEM_W-1:0] carry_reg;
  reg [  LEVELS-1:0] path_reg;
  reg [  QUAD_W-1:0] own_reg;
  reg [  QUAD_W-1:0] child_reg;
  reg [6*CODE_W-1:0] base_reg;
  reg [2*CODE_W-1:0] insert_reg;
  reg [3*CODE_W-1:0] alt_x_reg;
  reg [3*CODE_W-1:0] alt_s_reg;
  reg                pend_hit_reg;
  reg [         1:0] pend_pos_reg;
  reg [         1:0] pend_sel_reg;
  reg                own_hit_reg;
  reg                child_hit_reg;
  reg                fresh_hit_reg;

  always @(posedge clk) begin
    if (rst) begin
      act_reg <= 1'b0;
    end else begin
      act_reg <= next_act;
    end
  end

  // The data flops load with the stage's own valid bit, not with next_act, which comes late
  // through the compares and would have to reach every flop of the stage.
  always @(posedge clk) begin
    if (in_act) begin
      kind_reg      <= in_kind;
      displaced_reg <= in_displaced || x_first;
      x_reg         <= in_x;
      carry_reg     <= node_item;
      path_reg      <= next_path;
      own_reg       <= child_quad;
      child_reg     <= fresh_quad;
      base_reg      <= next_base;
      insert_reg    <= next_insert;
      alt_x_reg     <= next_alt_x;
      alt_s_reg     <= next_alt_s;
      pend_hit_reg  <= pend_hit;
      pend_pos_reg  <= pend_pos;
      pend_sel_reg  <= pend_sel;
      own_hit_reg   <= next_own_hit;
      child_hit_reg <= next_child_hit;
      fresh_hit_reg <= next_fresh_hit;
    end
  end

  assign out_state = {
    fresh_hit_reg,
    child_hit_reg,
    own_hit_reg,
    pend_sel_reg,
    pend_pos_reg,
    pend_hit_reg,
    alt_s_reg,
    alt_x_reg,
    insert_reg,
    base_reg,
    child_reg,
    own_reg,
    path_reg,
    carry_reg,
    x_reg,
    displaced_reg,
    kind_reg,
    act_reg
  };

  // grandchild row of the next place
  assign read_en = HAS_READ && next_act;
  assign read_row = next_path;

  // this level's row
  wire writes = (LEVEL >= 0) && active;
  reg [QUAD_W-1:0] updated_quad;
  integer slot;
  always @(*) begin
    for (slot = 0; slot < 4; slot = slot + 1) begin
      updated_quad[slot*ENTRY_W+:ENTRY_W] = (pos == slot[1:0]) ? new_entry : own_quad[slot*ENTRY_W+:ENTRY_W];
    end
  end

  assign write_en   = writes;
  assign write_row  = in_path >> 2;
  assign write_quad = updated_quad;

  // seen by the operation two stages up
  wire [1:0] decision_sel = inserting ? insert_sel : sift_sel;
  wire [ITEM_W-1:0] decision_second = inserting ? in_carry : left_item;
  assign decision = {right_item, decision_second, in_x, in_path, decision_sel, writes};

  // result at the root
  generate
    if (LEVEL == 0) begin : g_result
      assign res_valid = in_act && !inserting;
      assign res_empty = (in_kind == OP_EXTRACT) && !node_item[VALID_BIT];
      assign res_item  = (in_kind == OP_REPLACE && !root_before_x) ? in_x : node_item;
    end else begin : g_no_result
      assign res_valid = 1'b0;
      assign res_empty = 1'b0;
      assign res_item  = {ITEM_W{1'b0}};
    end
  endgenerate

endmodule
