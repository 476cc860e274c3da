`include "bln_defs.vh"

module bln_srpt_heap_checker #(
    parameter LEVELS  = 10,
    parameter SLOT_W  = 10,
    parameter ENTRY_W = 1 + `BLN_KEY_W + `BLN_ARRIVAL_W + SLOT_W + LEVELS,
    parameter LEMMA_LEVELS = 7
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      s_op_valid,
    input logic                      s_op_ready,
    input logic [               1:0] s_op_code,
    input logic [    `BLN_KEY_W-1:0] s_op_key,
    input logic [`BLN_ARRIVAL_W-1:0] s_op_arrival,
    input logic [        SLOT_W-1:0] s_op_slot,
    input logic                      m_res_valid,
    input logic                      m_res_empty,
    input logic [    `BLN_KEY_W-1:0] m_res_key,
    input logic [`BLN_ARRIVAL_W-1:0] m_res_arrival,
    input logic [        SLOT_W-1:0] m_res_slot,
    input logic [          LEVELS:0] count,
    input logic                      empty,
    input logic                      full,
    input logic                      init_done,
    input logic                      busy,
    input logic [        LEVELS-1:0] level_read_en,
    input logic [        LEVELS-1:0] level_ram_write,
    input logic                      phase,
    input logic [       ENTRY_W-1:0] root_entry
);

  localparam logic [1:0] OP_INSERT = 2'd1;
  localparam logic [1:0] OP_EXTRACT = 2'd2;
  localparam logic [1:0] OP_REPLACE = 2'd3;
  localparam logic [LEVELS:0] CAPACITY = {1'b0, {LEVELS{1'b1}}};
  localparam int RESULT_DELAY = 4;
  localparam int ITEM_W = `BLN_KEY_W + `BLN_ARRIVAL_W + SLOT_W;

  wire accepted = s_op_valid && s_op_ready;
  wire wants_result = (s_op_code == OP_EXTRACT) || (s_op_code == OP_REPLACE);
  wire [ITEM_W-1:0] op_item = {s_op_key, s_op_arrival, s_op_slot};
  wire [ITEM_W-1:0] res_item = {m_res_key, m_res_arrival, m_res_slot};

  // handshakes
  // A refused insert may be withdrawn while the heap is full, because the same port must
  // carry the extract that makes room.
  a_op_held :
  assert property (@(posedge clk) disable iff (rst)
      s_op_valid && !s_op_ready && !(full && s_op_code == OP_INSERT)
      |=> s_op_valid && $stable(
      {s_op_code, s_op_key, s_op_arrival, s_op_slot}
  ));
  a_no_insert_when_full :
  assert property (@(posedge clk) disable iff (rst) full && s_op_code == OP_INSERT |-> !s_op_ready);
  a_no_ready_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !s_op_ready);
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |=> !m_res_valid && !s_op_ready);
  a_alternate_cycles :
  assert property (@(posedge clk) disable iff (rst) accepted |=> !s_op_ready);
  // nothing toggles in an idle heap, and an idle heap takes an operation at once
  a_phase_holds_idle :
  assert property (@(posedge clk) disable iff (rst) init_done && !busy && !accepted |=> $stable(
      phase
  ));
  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (rst)
      init_done && !busy && !(full && s_op_code == OP_INSERT) |-> s_op_ready);

  // occupancy
  a_count_bound :
  assert property (@(posedge clk) disable iff (rst) count <= CAPACITY);
  a_count_step :
  assert property (@(posedge clk) disable iff (rst) accepted |=> count == $past(
      count
  ) + (($past(
      s_op_code
  ) == OP_INSERT) ? 1 : 0) - (($past(
      s_op_code
  ) == OP_EXTRACT && $past(
      count
  ) != 0) ? 1 : 0));
  a_count_hold :
  assert property (@(posedge clk) disable iff (rst) !accepted |=> $stable(count));
  a_flags :
  assert property (@(posedge clk) disable iff (rst) empty == (count == 0) && full == (count == CAPACITY));

  // level rows
  a_one_port_access :
  assert property (@(posedge clk) disable iff (rst) (level_read_en & level_ram_write) == '0);
  a_no_read_during_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> level_read_en == '0);

  // results in operation order, a fixed delay after acceptance
  logic [RESULT_DELAY-1:0] result_due_reg;
  always_ff @(posedge clk) begin
    if (rst) result_due_reg <= '0;
    else result_due_reg <= {result_due_reg[RESULT_DELAY-2:0], accepted && wants_result};
  end

  a_result_when_due :
  assert property (@(posedge clk) disable iff (rst) m_res_valid == result_due_reg[RESULT_DELAY-1]);
  a_idle_means_no_result :
  assert property (@(posedge clk) disable iff (rst) !busy |-> !m_res_valid && result_due_reg == '0);

  // Tagged entry: count the copies of one watched item that the heap must hold, as seen at
  // the ports. A new item is watched when it enters an empty heap with no result due.
  logic [ITEM_W-1:0] watch_reg;
  logic watch_set_reg;
  logic [LEVELS:0] watch_count_reg;
  logic [LEVELS:0] snapshot_reg[RESULT_DELAY];
  logic [RESULT_DELAY-1:0] snapshot_valid_reg;

  wire op_is_watch = (op_item == watch_reg) && (s_op_code == OP_INSERT || s_op_code == OP_REPLACE);
  wire res_is_watch = m_res_valid && !m_res_empty && (res_item == watch_reg);
  wire watch_idle = (count == 0) && (snapshot_valid_reg == '0);
  wire [LEVELS:0] result_snapshot = snapshot_reg[RESULT_DELAY-1];
  wire watch_before_result = (watch_reg[ITEM_W-1:SLOT_W] < res_item[ITEM_W-1:SLOT_W]);

  always_ff @(posedge clk) begin
    if (rst) begin
      watch_reg <= '0;
      watch_set_reg <= 1'b0;
      watch_count_reg <= '0;
      snapshot_valid_reg <= '0;
    end else begin
      if (watch_idle && accepted && s_op_code == OP_INSERT) begin
        watch_reg <= op_item;
        watch_set_reg <= 1'b1;
        watch_count_reg <= 1;
      end else begin
        watch_count_reg <= watch_count_reg + ((accepted && op_is_watch) ? 1 : 0) - (res_is_watch ? 1 : 0);
      end
      snapshot_valid_reg <= {snapshot_valid_reg[RESULT_DELAY-2:0], accepted && wants_result};
      snapshot_reg[0] <= watch_count_reg + ((op_is_watch && s_op_code == OP_REPLACE) ? 1 : 0)
          - (res_is_watch ? 1 : 0);
      for (int stage = 1; stage < RESULT_DELAY; stage++) begin
        snapshot_reg[stage] <= snapshot_reg[stage-1] - (res_is_watch ? 1 : 0);
      end
    end
  end

  a_result_is_minimum :
  assert property (@(posedge clk) disable iff (rst)
      m_res_valid && !m_res_empty && result_snapshot != 0 |-> !watch_before_result);
  a_result_was_held :
  assert property (@(posedge clk) disable iff (rst) res_is_watch |-> result_snapshot != 0);
  a_empty_only_when_empty :
  assert property (@(posedge clk) disable iff (rst)
      m_res_valid && m_res_empty |-> result_snapshot == 0);

  // The place and model-heap checks hold a copy of every place, which at 2,047 places takes
  // gigabytes in a top-level run with four heaps, so they are made only for heaps of up to
  // LEMMA_LEVELS levels: the heap's own small testbench and the transmit scheduler's
  // seven-level one.
  if (LEVELS <= LEMMA_LEVELS) begin : g_lemmas
    // Places of the heap, 1 the root and 2p, 2p + 1 the children of p. The rows are read
    // through the hierarchy and checked only with nothing in flight, when every level write
    // has landed.
    localparam int PLACES = (1 << LEVELS) - 1;
    localparam int ORDER_W = `BLN_KEY_W + `BLN_ARRIVAL_W;

    wire [PLACES:1] place_valid;
    wire [ITEM_W-1:0] place_item[1:PLACES];
    wire [LEVELS-1:0] place_occ[1:PLACES];
    wire [LEVELS:0] subtree[1:PLACES];
    wire [LEVELS:0] watch_copies[1:PLACES];
    wire [PLACES:1] order_ok;
    wire [PLACES:1] occ_ok;

    assign place_valid[1] = root_entry[LEVELS+ITEM_W];
    assign place_item[1]  = root_entry[LEVELS+:ITEM_W];
    assign place_occ[1]   = root_entry[LEVELS-1:0];

    for (genvar level = 1; level < LEVELS; level++) begin : g_level
      localparam int OCC_BITS = (level < LEVELS - 1) ? (LEVELS - level) : 0;
      localparam int STORED_W = 1 + ITEM_W + OCC_BITS;
      for (genvar node = 0; node < (1 << level); node++) begin : g_node
        localparam int PLACE = (1 << level) + node;
        wire [STORED_W-1:0] stored =
            bln_srpt_heap.g_row[level].u_ram.g_array.memory[node/4][(node%4)*STORED_W+:STORED_W];
        assign place_valid[PLACE] = stored[OCC_BITS+ITEM_W];
        assign place_item[PLACE]  = stored[OCC_BITS+:ITEM_W];
        if (OCC_BITS > 0) begin : g_occ
          assign place_occ[PLACE] = {{(LEVELS - OCC_BITS) {1'b0}}, stored[OCC_BITS-1:0]};
        end else begin : g_leaf
          assign place_occ[PLACE] = '0;
        end
      end
    end

    for (genvar place = PLACES; place >= 1; place--) begin : g_place
      wire holds_watch = place_valid[place] && (place_item[place] == watch_reg);
      if (2 * place > PLACES) begin : g_leaf
        assign subtree[place] = place_valid[place];
        assign watch_copies[place] = holds_watch;
        assign occ_ok[place] = 1'b1;
      end else begin : g_inner
        assign subtree[place] = place_valid[place] + subtree[2*place] + subtree[2*place+1];
        assign watch_copies[place] = holds_watch + watch_copies[2*place] + watch_copies[2*place+1];
        assign occ_ok[place] = ({1'b0, place_occ[place]} == subtree[place]);
      end
      if (place == 1) begin : g_root
        assign order_ok[place] = 1'b1;
      end else begin : g_below
        wire [ORDER_W-1:0] own_order = place_item[place][ITEM_W-1:SLOT_W];
        wire [ORDER_W-1:0] parent_order = place_item[place/2][ITEM_W-1:SLOT_W];
        assign order_ok[place] = !place_valid[place] ||
            (place_valid[place/2] && !(own_order < parent_order));
      end
    end

    wire settled = init_done && !busy;

    a_settled_order :
    assert property (@(posedge clk) disable iff (rst) settled |-> &order_ok);
    a_settled_occupancy :
    assert property (@(posedge clk) disable iff (rst) settled |-> &occ_ok);
    a_settled_count :
    assert property (@(posedge clk) disable iff (rst) settled |-> count == subtree[1]);
    a_settled_watch_copies :
    assert property (@(posedge clk) disable iff (rst)
        settled && watch_set_reg |-> watch_count_reg == watch_copies[1]);

    // Model heap, changed in the cycle an operation is accepted by the same steps that the
    // levels take one after another. A leaf keeps no occupancy.
    localparam int HEAP_ITEM_W = 1 + ITEM_W;
    localparam int PLACE_W = HEAP_ITEM_W + LEVELS;
    localparam int ROW_W = 4 * PLACE_W;
    localparam int HISTORY = LEVELS + 4;
    localparam int RECORDS = 1 << $clog2(HISTORY + 1);
    localparam int RECORD_W = $clog2(RECORDS);

    logic [PLACE_W-1:0] model_reg[1:PLACES];

    function automatic logic comes_first(logic [HEAP_ITEM_W-1:0] a, logic [HEAP_ITEM_W-1:0] b);
      return a[ITEM_W] && (!b[ITEM_W] || a[ITEM_W-1:SLOT_W] < b[ITEM_W-1:SLOT_W]);
    endfunction

    // the row of four places that holds the given place, empty past the level
    function automatic logic [ROW_W-1:0] row_of(int first, int count);
      logic [ROW_W-1:0] row = '0;
      for (int slot = 0; slot < 4; slot++) begin
        if (slot < count && first + slot <= PLACES)
          row[slot*PLACE_W+:PLACE_W] = model_reg[first+slot];
      end
      return row;
    endfunction

    // one step of the accepted operation at every level
    logic [LEVELS-1:0] step_moving;
    logic [LEVELS-1:0] step_displaced;
    logic [LEVELS-1:0] step_right;
    logic [LEVELS-1:0] step_wins;
    logic [LEVELS-1:0] step_first;
    logic [LEVELS-1:0] step_path[LEVELS];
    logic [HEAP_ITEM_W-1:0] step_carry[LEVELS];
    logic [PLACE_W-1:0] step_old[LEVELS];
    logic [PLACE_W-1:0] step_new[LEVELS];
    logic [ROW_W-1:0] step_own[LEVELS];
    logic [ROW_W-1:0] step_child[LEVELS];
    logic [ROW_W-1:0] step_fresh[LEVELS];
    logic step_empty;
    logic [ITEM_W-1:0] step_result;

    always_comb begin
      logic [HEAP_ITEM_W-1:0] x;
      logic [HEAP_ITEM_W-1:0] carry;
      logic [PLACE_W-1:0] current;
      logic [PLACE_W-1:0] left;
      logic [PLACE_W-1:0] right;
      logic [HEAP_ITEM_W-1:0] child;
      logic [HEAP_ITEM_W-1:0] chosen;
      logic [LEVELS-1:0] occ;
      logic moving;
      logic displaced;
      logic left_full;
      int index;
      x = {s_op_code != OP_EXTRACT, op_item};
      current = model_reg[1];
      step_empty = (s_op_code == OP_EXTRACT) && !current[PLACE_W-1];
      step_result = current[LEVELS+:ITEM_W];
      if (s_op_code == OP_REPLACE && !comes_first(current[LEVELS+:HEAP_ITEM_W], x))
        step_result = op_item;
      carry = x;
      displaced = 1'b0;
      index = 1;
      moving = (s_op_code == OP_INSERT) || (s_op_code == OP_EXTRACT && current[PLACE_W-1])
          || (s_op_code == OP_REPLACE && comes_first(current[LEVELS+:HEAP_ITEM_W], x));
      for (int depth = 0; depth < LEVELS; depth++) begin
        current = model_reg[index];
        left = '0;
        right = '0;
        if (depth < LEVELS - 1) begin
          left  = model_reg[2*index];
          right = model_reg[2*index+1];
        end
        step_moving[depth] = moving;
        step_displaced[depth] = displaced;
        step_right[depth] = comes_first(right[LEVELS+:HEAP_ITEM_W], left[LEVELS+:HEAP_ITEM_W]);
        child = step_right[depth] ? right[LEVELS+:HEAP_ITEM_W] : left[LEVELS+:HEAP_ITEM_W];
        step_wins[depth] = comes_first(child, x);
        step_first[depth] = comes_first(x, current[LEVELS+:HEAP_ITEM_W]);
        step_path[depth] = LEVELS'(index - (1 << depth));
        step_carry[depth] = carry;
        step_old[depth] = current;
        step_own[depth] = row_of(
          (depth == 0) ? 1 : (1 << depth) + 4 * ((index - (1 << depth)) / 4),
          (depth == 0) ? 1 : (depth == 1) ? 2 : 4
        );
        step_child[depth] = row_of((depth == 0) ? 2 : (2 << depth) + 4 * ((index - (1 << depth)) / 2),
                                   (depth == 0) ? 2 : 4);
        step_fresh[depth] = row_of((4 << depth) + 4 * (index - (1 << depth)), 4);
        if (depth + 1 == LEVELS - 1) left_full = left[PLACE_W-1];
        else left_full = (left[LEVELS-1:0] == LEVELS'((1 << (LEVELS - depth - 1)) - 1));
        if (s_op_code == OP_INSERT) begin
          chosen = displaced ? carry : (step_first[depth] ? x : current[LEVELS+:HEAP_ITEM_W]);
          occ = current[LEVELS-1:0] + 1'b1;
        end else begin
          chosen = step_wins[depth] ? child : x;
          occ = current[LEVELS-1:0] - ((s_op_code == OP_EXTRACT) ? 1'b1 : 1'b0);
        end
        if (depth == LEVELS - 1) occ = '0;
        step_new[depth] = {chosen, occ};
        if (moving) begin
          if (s_op_code == OP_INSERT) begin
            displaced = displaced || step_first[depth];
            carry = current[LEVELS+:HEAP_ITEM_W];
            moving = (depth < LEVELS - 1) && current[PLACE_W-1];
            index = 2 * index + (left_full ? 1 : 0);
          end else begin
            moving = (depth < LEVELS - 1) && step_wins[depth];
            index  = 2 * index + (step_right[depth] ? 1 : 0);
          end
        end
      end
    end

    wire recorded = accepted && s_op_code != 2'd0;

    always_ff @(posedge clk) begin
      if (rst) begin
        for (int place = 1; place <= PLACES; place++) model_reg[place] <= '0;
      end else if (recorded) begin
        for (int depth = 0; depth < LEVELS; depth++) begin
          if (step_moving[depth]) model_reg[(1<<depth)+step_path[depth]] <= step_new[depth];
        end
      end
    end

    // Steps of the operations of the last cycles, kept by the cycle of acceptance. Position p
    // is the operation accepted p + 1 cycles back.
    logic [RECORD_W-1:0] cycle_reg;
    logic [RECORDS-1:0] record_valid_reg;
    logic [1:0] record_code_reg[RECORDS];
    logic [ITEM_W-1:0] record_item_reg[RECORDS];
    logic record_empty_reg[RECORDS];
    logic [ITEM_W-1:0] record_result_reg[RECORDS];
    logic [LEVELS-1:0] record_moving_reg[RECORDS];
    logic [LEVELS-1:0] record_displaced_reg[RECORDS];
    logic [LEVELS-1:0] record_right_reg[RECORDS];
    logic [LEVELS-1:0] record_wins_reg[RECORDS];
    logic [LEVELS-1:0] record_first_reg[RECORDS];
    logic [LEVELS-1:0] record_path_reg[RECORDS][LEVELS];
    logic [HEAP_ITEM_W-1:0] record_carry_reg[RECORDS][LEVELS];
    logic [PLACE_W-1:0] record_old_reg[RECORDS][LEVELS];
    logic [PLACE_W-1:0] record_new_reg[RECORDS][LEVELS];
    logic [ROW_W-1:0] record_own_reg[RECORDS][LEVELS];
    logic [ROW_W-1:0] record_child_reg[RECORDS][LEVELS];
    logic [ROW_W-1:0] record_fresh_reg[RECORDS][LEVELS];

    always_ff @(posedge clk) begin
      if (rst) begin
        cycle_reg <= '0;
        record_valid_reg <= '0;
      end else begin
        cycle_reg <= cycle_reg + 1'b1;
        record_valid_reg[cycle_reg] <= recorded;
      end
      if (recorded) begin
        record_code_reg[cycle_reg] <= s_op_code;
        record_item_reg[cycle_reg] <= op_item;
        record_empty_reg[cycle_reg] <= step_empty;
        record_result_reg[cycle_reg] <= step_result;
        record_moving_reg[cycle_reg] <= step_moving;
        record_displaced_reg[cycle_reg] <= step_displaced;
        record_right_reg[cycle_reg] <= step_right;
        record_wins_reg[cycle_reg] <= step_wins;
        record_first_reg[cycle_reg] <= step_first;
        for (int depth = 0; depth < LEVELS; depth++) begin
          record_path_reg[cycle_reg][depth]  <= step_path[depth];
          record_carry_reg[cycle_reg][depth] <= step_carry[depth];
          record_old_reg[cycle_reg][depth]   <= step_old[depth];
          record_new_reg[cycle_reg][depth]   <= step_new[depth];
          record_own_reg[cycle_reg][depth]   <= step_own[depth];
          record_child_reg[cycle_reg][depth] <= step_child[depth];
          record_fresh_reg[cycle_reg][depth] <= step_fresh[depth];
        end
      end
    end

    function automatic logic [RECORD_W-1:0] record_at(int position);
      return cycle_reg - RECORD_W'(position + 1);
    endfunction

    wire [HISTORY-1:0] position_valid;
    wire [HISTORY-1:0] position_due;
    wire [HISTORY-1:0] position_code_ok;
    wire [HISTORY-1:0] position_due_watch;
    wire [HISTORY-1:0] position_adds_watch;
    wire [HISTORY-1:0] position_removes_watch;
    for (genvar position = 0; position < HISTORY; position++) begin : g_position_record
      wire [RECORD_W-1:0] index = record_at(position);
      wire [1:0] code = record_code_reg[index];
      wire moved = record_moving_reg[index][0];
      assign position_valid[position] = record_valid_reg[index];
      assign position_due[position] = position_valid[position] && code != OP_INSERT;
      assign position_code_ok[position] = !position_valid[position] || code != 2'd0;
      assign position_due_watch[position] = position_due[position] && !record_empty_reg[index]
          && record_result_reg[index] == watch_reg;
      assign position_adds_watch[position] = position_valid[position] && moved
          && code != OP_EXTRACT && record_item_reg[index] == watch_reg;
      assign position_removes_watch[position] = position_valid[position] && moved
          && code != OP_INSERT && record_result_reg[index] == watch_reg;
    end

    // Places against the model as it stood when their last write was decided: the root three
    // cycles back, a pending row write 3 + level back and a level row 5 + level back.
    // copy_reg[0] follows the pending writes and the root, copy_reg[1] the level rows.
    logic [PLACE_W-1:0] copy_reg[2][1:PLACES];

    always_ff @(posedge clk) begin
      if (rst) begin
        for (int place = 1; place <= PLACES; place++) begin
          copy_reg[0][place] <= '0;
          copy_reg[1][place] <= '0;
        end
      end else begin
        for (int depth = 0; depth < LEVELS; depth++) begin
          for (int late = 0; late < 2; late++) begin
            logic [RECORD_W-1:0] index;
            index = record_at(2 + depth + 2 * late);
            if ((depth > 0 || late == 0) && record_valid_reg[index]
                && record_moving_reg[index][depth]) begin
              copy_reg[late][(1<<depth)+record_path_reg[index][depth]] <=
                  record_new_reg[index][depth];
            end
          end
        end
      end
    end

    function automatic logic place_matches(logic [PLACE_W-1:0] model, logic valid,
                                           logic [ITEM_W-1:0] item, logic [LEVELS-1:0] occ,
                                           logic check_occ);
      return (valid == model[PLACE_W-1]) && (!valid || item == model[LEVELS+:ITEM_W])
          && (!check_occ || occ == model[LEVELS-1:0]);
    endfunction

    function automatic logic row_matches(logic [4*ENTRY_W-1:0] quad, logic [ROW_W-1:0] row, int count,
                                         logic check_occ);
      logic same = 1'b1;
      for (int slot = 0; slot < 4; slot++) begin
        logic [ENTRY_W-1:0] entry;
        entry = quad[slot*ENTRY_W+:ENTRY_W];
        if (slot < count)
          same &= place_matches(
              row[slot*PLACE_W+:PLACE_W],
              entry[ENTRY_W-1],
              entry[LEVELS+:ITEM_W],
              entry[LEVELS-1:0],
              check_occ
          );
      end
      return same;
    endfunction

    wire root_ok = place_matches(copy_reg[0][1], place_valid[1], place_item[1], place_occ[1], 1'b1);
    wire [PLACES:1] ram_ok;
    wire [LEVELS-1:0] pending_ok;
    assign ram_ok[1] = 1'b1;
    assign pending_ok[0] = 1'b1;

    for (genvar level = 1; level < LEVELS; level++) begin : g_row_check
      localparam int ROWS = (level <= 2) ? 1 : (1 << (level - 2));
      localparam int ENTRIES = (level == 1) ? 2 : 4;
      wire pending = bln_srpt_heap.g_row[level].wr_valid_reg;
      wire age = bln_srpt_heap.g_row[level].wr_age_reg;
      wire [LEVELS-1:0] pending_row = bln_srpt_heap.g_row[level].wr_row_reg;
      wire [4*ENTRY_W-1:0] pending_quad = bln_srpt_heap.g_row[level].wr_quad_reg;
      wire [RECORD_W-1:0] young = record_at(3 + level);
      wire [RECORD_W-1:0] old = record_at(4 + level);
      wire [RECORD_W-1:0] writer = age ? old : young;
      wire [1:0] writes = {
        record_valid_reg[old] && record_moving_reg[old][level],
        record_valid_reg[young] && record_moving_reg[young][level]
      };
      logic [ROW_W-1:0] expected;
      always_comb begin
        expected = '0;
        for (int slot = 0; slot < ENTRIES; slot++) begin
          expected[slot*PLACE_W+:PLACE_W] = copy_reg[0][(1<<level)+4*pending_row+slot];
        end
      end
      wire [1:0] expected_writes = pending ? (age ? 2'b10 : 2'b01) : 2'b00;
      wire row_ok = pending_row == record_path_reg[writer][level] >> 2 && pending_row < ROWS;
      wire quad_ok = row_matches(pending_quad, expected, ENTRIES, level < LEVELS - 1);
      assign pending_ok[level] = writes == expected_writes && (!pending || (row_ok && quad_ok));
      for (genvar node = 0; node < (1 << level); node++) begin : g_node
        localparam int PLACE = (1 << level) + node;
        assign ram_ok[PLACE] = (!init_done && bln_srpt_heap.init_row_reg <= node / 4)
            || place_matches(
            copy_reg[1][PLACE],
            place_valid[PLACE],
            place_item[PLACE],
            place_occ[PLACE],
            level < LEVELS - 1
        );
      end
    end

    // Operations in flight sit an even number of steps apart, so every step that holds one
    // agrees with the phase. Step 0 is the cycle after acceptance.
    wire [HISTORY-1:0] at_position;
    wire [HISTORY-1:0] pending_at;
    wire [HISTORY-1:0] even_positions;
    assign at_position[0] = bln_srpt_heap.op_act_reg;
    assign at_position[1] = bln_srpt_heap.enter_act_reg;
    assign pending_at[2:0] = '0;
    assign pending_at[3] = bln_srpt_heap.res_valid_reg;
    assign even_positions[1:0] = 2'b01;
    for (genvar position = 2; position < HISTORY; position++) begin : g_position
      if (position <= LEVELS + 2) begin : g_stage
        assign at_position[position] = bln_srpt_heap.g_stage[position-2].u_level.act_reg;
      end else begin : g_none
        assign at_position[position] = 1'b0;
      end
      assign even_positions[position] = (position % 2 == 0);
    end
    for (genvar position = 4; position < HISTORY; position++) begin : g_pending_position
      wire [LEVELS-1:0] writes;
      assign writes[0] = 1'b0;
      for (genvar level = 1; level < LEVELS; level++) begin : g_row
        if (level + 3 == position || level + 4 == position) begin : g_write
          assign writes[level] = bln_srpt_heap.g_row[level].wr_valid_reg
              && (bln_srpt_heap.g_row[level].wr_age_reg == (level + 4 == position));
        end else begin : g_none
          assign writes[level] = 1'b0;
        end
      end
      assign pending_at[position] = |writes;
    end
    wire [HISTORY-1:0] occupied = at_position | pending_at;

    // each level's stage against the step of the operation it holds
    wire [ LEVELS-1:0] stage_ok;
    for (genvar level = 0; level < LEVELS; level++) begin : g_stage_check
      localparam int POSITION = level + 2;
      localparam int ENTRIES = (level == 0) ? 1 : (level == 1) ? 2 : 4;
      localparam int CHILD_ENTRIES = (level == 0) ? 2 : 4;
      wire [RECORD_W-1:0] index = record_at(POSITION);
      wire [RECORD_W-1:0] ahead = record_at(POSITION + 2);
      wire [1:0] code = record_code_reg[index];
      wire [HEAP_ITEM_W-1:0] x = {code != OP_EXTRACT, record_item_reg[index]};
      wire moving = record_moving_reg[index][level];
      wire displaced = record_displaced_reg[index][level];
      wire [LEVELS-1:0] path = record_path_reg[index][level];
      wire present = record_valid_reg[index] && (level == 0 || moving);
      wire inserting = (code == OP_INSERT);
      wire in_act = bln_srpt_heap.g_stage[level+1].u_level.in_act;
      wire [1:0] in_kind = bln_srpt_heap.g_stage[level+1].u_level.in_kind;
      wire [HEAP_ITEM_W-1:0] in_x = bln_srpt_heap.g_stage[level+1].u_level.in_x;
      wire [LEVELS-1:0] in_path = bln_srpt_heap.g_stage[level+1].u_level.in_path;
      wire in_displaced = bln_srpt_heap.g_stage[level+1].u_level.in_displaced;
      wire [HEAP_ITEM_W-1:0] in_carry = bln_srpt_heap.g_stage[level+1].u_level.in_carry;
      wire active = bln_srpt_heap.g_stage[level+1].u_level.active;
      wire x_first = bln_srpt_heap.g_stage[level+1].u_level.x_first;
      wire go_right = bln_srpt_heap.g_stage[level+1].u_level.go_right;
      wire child_wins = bln_srpt_heap.g_stage[level+1].u_level.child_wins;
      wire same_op = in_kind == code && in_x == x && in_path == path;
      wire same_carry = !inserting || (in_displaced == displaced
          && (!displaced || in_carry == record_carry_reg[index][level]));
      wire same_steps = active == moving && (!moving || (inserting ?
          (displaced || x_first == record_first_reg[index][level]) :
          (go_right == record_right_reg[index][level]
          && child_wins == record_wins_reg[index][level])));
      wire own_same = row_matches(
          bln_srpt_heap.g_stage[level+1].u_level.own_quad,
          record_own_reg[index][level],
          ENTRIES,
          level < LEVELS - 1
      );
      wire child_same;
      wire fresh_same;
      if (level + 1 < LEVELS) begin : g_child
        assign child_same = row_matches(
            bln_srpt_heap.g_stage[level+1].u_level.child_quad,
            record_child_reg[index][level],
            CHILD_ENTRIES,
            level + 1 < LEVELS - 1
        );
      end else begin : g_child_none
        assign child_same = 1'b1;
      end
      if (level + 2 < LEVELS) begin : g_fresh
        // the operation two steps ahead decides this row now, so the row is as it found it
        logic [ROW_W-1:0] fresh;
        always_comb begin
          fresh = record_fresh_reg[index][level];
          if (record_valid_reg[ahead] && record_moving_reg[ahead][level+2]
              && record_path_reg[ahead][level+2] >> 2 == path) begin
            fresh[record_path_reg[ahead][level+2][1:0]*PLACE_W+:PLACE_W] =
                record_old_reg[ahead][level+2];
          end
        end
        assign fresh_same = !record_moving_reg[index][level+1] || row_matches(
            bln_srpt_heap.g_stage[level+1].u_level.fresh_quad, fresh, 4, level + 2 < LEVELS - 1
        );
      end else begin : g_fresh_none
        assign fresh_same = 1'b1;
      end
      assign stage_ok[level] = (in_act == present) && (!present || (same_op && same_carry
          && same_steps && own_same && child_same && fresh_same));
    end

    // the entry registers and the level 1 row that the root stage will see
    wire [RECORD_W-1:0] newest = record_at(0);
    wire [RECORD_W-1:0] entering = record_at(1);
    logic [ROW_W-1:0] entry_row;
    // the model before the operation three steps ahead, undone from the newest operation back
    always_comb begin
      entry_row = row_of(2, 2);
      for (int position = 0; position <= 3; position++) begin
        logic [RECORD_W-1:0] index;
        index = record_at(position);
        if (record_valid_reg[index] && record_moving_reg[index][1])
          entry_row[record_path_reg[index][1][1:0]*PLACE_W+:PLACE_W] = record_old_reg[index][1];
      end
    end
    wire [1:0] newest_code = record_code_reg[newest];
    wire [1:0] entering_code = record_code_reg[entering];
    wire newest_ok = bln_srpt_heap.op_act_reg == record_valid_reg[newest]
        && (!record_valid_reg[newest] || (bln_srpt_heap.op_kind_reg == newest_code
        && bln_srpt_heap.op_item_reg == {newest_code != OP_EXTRACT, record_item_reg[newest]}));
    wire entering_ok = bln_srpt_heap.enter_act_reg == record_valid_reg[entering]
        && (!record_valid_reg[entering] || (bln_srpt_heap.enter_kind_reg == entering_code
        && bln_srpt_heap.enter_item_reg == {entering_code != OP_EXTRACT, record_item_reg[entering]}
        && row_matches(
        bln_srpt_heap.g_stage[0].u_level.fresh_quad, entry_row, 2, LEVELS > 2
    )));
    wire entry_ok = newest_ok && entering_ok;

    // model order, occupancy and copies of the watched item
    wire [LEVELS:0] model_subtree[1:PLACES];
    wire [LEVELS:0] model_copies[1:PLACES];
    wire [PLACES:1] model_ok;
    for (genvar place = PLACES; place >= 1; place--) begin : g_model
      wire [PLACE_W-1:0] entry = model_reg[place];
      wire holds_watch = entry[PLACE_W-1] && entry[LEVELS+:ITEM_W] == watch_reg;
      wire order = (place == 1) || !entry[PLACE_W-1] || (model_reg[place/2][PLACE_W-1]
          && !(entry[LEVELS+SLOT_W+:ORDER_W] < model_reg[place/2][LEVELS+SLOT_W+:ORDER_W]));
      if (2 * place > PLACES) begin : g_leaf
        assign model_subtree[place] = entry[PLACE_W-1];
        assign model_copies[place] = holds_watch;
        assign model_ok[place] = order && entry[LEVELS-1:0] == '0;
      end else begin : g_inner
        assign model_subtree[place] = entry[PLACE_W-1] + model_subtree[2*place]
            + model_subtree[2*place+1];
        assign model_copies[place] = holds_watch + model_copies[2*place] + model_copies[2*place+1];
        assign model_ok[place] = order && {1'b0, entry[LEVELS-1:0]} == model_subtree[place];
      end
    end

    // the model and its copies stay empty until the rows are cleared
    wire [PLACES:1] model_in_use;
    for (genvar place = 1; place <= PLACES; place++) begin : g_in_use
      assign model_in_use[place] = model_reg[place] != '0 || copy_reg[0][place] != '0
          || copy_reg[1][place] != '0;
    end

    // results still due and the ledger snapshot of each
    logic [LEVELS:0] watch_due[RESULT_DELAY+1];
    logic [LEVELS:0] watch_before_op[RESULT_DELAY];
    wire [RESULT_DELAY-1:0] snapshot_ok;
    always_comb begin
      watch_due[RESULT_DELAY] = '0;
      for (int position = RESULT_DELAY - 1; position >= 0; position--)
      watch_due[position] = watch_due[position+1] + position_due_watch[position];
      watch_before_op[0] = model_copies[1] - position_adds_watch[0] + position_removes_watch[0];
      for (int position = 1; position < RESULT_DELAY; position++)
      watch_before_op[position] = watch_before_op[position-1] - position_adds_watch[position]
            + position_removes_watch[position];
    end
    for (genvar position = 0; position < RESULT_DELAY; position++) begin : g_snapshot
      wire [RECORD_W-1:0] index = record_at(position);
      wire [LEVELS:0] held = watch_before_op[position] + watch_due[position+1]
          + ((record_code_reg[index] == OP_REPLACE && record_item_reg[index] == watch_reg) ? 1 : 0);
      assign snapshot_ok[position] = snapshot_valid_reg[position] == position_due[position]
          && (!position_due[position] || snapshot_reg[position] == held);
    end

    wire [RECORD_W-1:0] result_index = record_at(RESULT_DELAY - 1);

    l_model_sound :
    assert property (@(posedge clk) disable iff (rst) &model_ok);
    l_model_count :
    assert property (@(posedge clk) disable iff (rst) count == model_subtree[1]);
    l_model_watch :
    assert property (@(posedge clk) disable iff (rst)
        watch_set_reg |-> watch_count_reg == model_copies[1] + watch_due[0]);
    l_snapshots :
    assert property (@(posedge clk) disable iff (rst) watch_set_reg |-> &snapshot_ok);
    l_results :
    assert property (@(posedge clk) disable iff (rst)
        m_res_valid == position_due[RESULT_DELAY-1] && (!m_res_valid
        || (m_res_empty == record_empty_reg[result_index]
        && (m_res_empty || res_item == record_result_reg[result_index]))));
    l_root :
    assert property (@(posedge clk) disable iff (rst) root_ok);
    l_rows :
    assert property (@(posedge clk) disable iff (rst) &ram_ok);
    l_pending :
    assert property (@(posedge clk) disable iff (rst) &pending_ok);
    l_entry :
    assert property (@(posedge clk) disable iff (rst) entry_ok);
    l_stages :
    assert property (@(posedge clk) disable iff (rst) &stage_ok);
    l_records_apart :
    assert property (@(posedge clk) disable iff (rst) (position_valid & (position_valid >> 1)) == '0);
    l_phase :
    assert property (@(posedge clk) disable iff (rst)
        init_done |-> (occupied & (phase ? ~even_positions : even_positions)) == '0);
    l_record_codes :
    assert property (@(posedge clk) disable iff (rst) &position_code_ok);
    l_last_stage_idle :
    assert property (@(posedge clk) disable iff (rst) !bln_srpt_heap.g_stage[LEVELS].u_level.act_reg);
    l_idle_before_init :
    assert property (@(posedge clk) disable iff (rst)
        !init_done |-> occupied == '0 && position_valid == '0 && model_in_use == '0);
  end

endmodule

bind bln_srpt_heap bln_srpt_heap_checker #(
    .LEVELS(LEVELS),
    .SLOT_W(SLOT_W)
) u_checker (
    .clk            (clk),
    .rst            (rst),
    .s_op_valid     (s_op_valid),
    .s_op_ready     (s_op_ready),
    .s_op_code      (s_op_code),
    .s_op_key       (s_op_key),
    .s_op_arrival   (s_op_arrival),
    .s_op_slot      (s_op_slot),
    .m_res_valid    (m_res_valid),
    .m_res_empty    (m_res_empty),
    .m_res_key      (m_res_key),
    .m_res_arrival  (m_res_arrival),
    .m_res_slot     (m_res_slot),
    .count          (count),
    .empty          (empty),
    .full           (full),
    .init_done      (init_done),
    .busy           (busy),
    .level_read_en  (level_read_en),
    .level_ram_write(level_ram_write),
    .phase          (phase_reg),
    .root_entry     (root_reg)
);
