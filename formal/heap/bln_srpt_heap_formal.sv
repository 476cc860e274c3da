`include "bln_defs.vh"

module bln_srpt_heap_formal #(
    parameter LEVELS = 4,
    parameter SLOT_W = 2,
    parameter LIVE_LIMIT = 8,
    parameter LEMMAS = 1
) (
    input wire                      clk,
    input wire                      rst,
    input wire                      s_op_valid,
    input wire [               1:0] s_op_code,
    input wire [    `BLN_KEY_W-1:0] s_op_key,
    input wire [`BLN_ARRIVAL_W-1:0] s_op_arrival,
    input wire [        SLOT_W-1:0] s_op_slot,
    input wire [    `BLN_KEY_W-1:0] watch_key,
    input wire [`BLN_ARRIVAL_W-1:0] watch_arrival,
    input wire [        SLOT_W-1:0] watch_slot
);

  localparam ITEM_W = `BLN_KEY_W + `BLN_ARRIVAL_W + SLOT_W;
  localparam RESULT_DELAY = 4;
  localparam [1:0] OP_INSERT = 2'd1;
  localparam [1:0] OP_EXTRACT = 2'd2;
  localparam [1:0] OP_REPLACE = 2'd3;

  wire                      s_op_ready;
  wire                      m_res_valid;
  wire                      m_res_empty;
  wire [    `BLN_KEY_W-1:0] m_res_key;
  wire [`BLN_ARRIVAL_W-1:0] m_res_arrival;
  wire [        SLOT_W-1:0] m_res_slot;
  wire [          LEVELS:0] count;
  wire                      empty;
  wire                      full;
  wire                      init_done;
  wire                      busy;

  bln_srpt_heap #(
      .LEVELS(LEVELS),
      .SLOT_W(SLOT_W)
  ) u_heap (
      .clk          (clk),
      .rst          (rst),
      .s_op_valid   (s_op_valid),
      .s_op_ready   (s_op_ready),
      .s_op_code    (s_op_code),
      .s_op_key     (s_op_key),
      .s_op_arrival (s_op_arrival),
      .s_op_slot    (s_op_slot),
      .m_res_valid  (m_res_valid),
      .m_res_empty  (m_res_empty),
      .m_res_key    (m_res_key),
      .m_res_arrival(m_res_arrival),
      .m_res_slot   (m_res_slot),
      .count        (count),
      .empty        (empty),
      .full         (full),
      .init_done    (init_done),
      .busy         (busy)
  );

  // environment
  reg started_reg = 1'b0;
  reg [ITEM_W-1:0] watch_reg;
  reg held_reg;
  reg [1 + ITEM_W:0] held_op_reg;

  wire [ITEM_W-1:0] op_item = {s_op_key, s_op_arrival, s_op_slot};
  wire [ITEM_W-1:0] res_item = {m_res_key, m_res_arrival, m_res_slot};
  wire accepted = s_op_valid && s_op_ready;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!started_reg) watch_reg <= {watch_key, watch_arrival, watch_slot};
    held_reg <= !rst && s_op_valid && !s_op_ready;
    held_op_reg <= {s_op_code, op_item};
  end

  // Few distinct values keep the solver fast. Both arrival halves keep one free bit, so
  // ties on the key and on the high half still reach every part of the split compare.
  localparam ARRIVAL_HALF = `BLN_ARRIVAL_W / 2;
  localparam [`BLN_ARRIVAL_W-1:0] ARRIVAL_FREE = (1 << ARRIVAL_HALF) | 1;

  always @(*) begin
    assume_reset_first : assume (started_reg || rst);
    assume_op_held :
    assume (!held_reg || rst || (s_op_valid && {s_op_code, op_item} == held_op_reg));
    assume_live_limit : assume (!(s_op_valid && s_op_code == OP_INSERT) || count < LIVE_LIMIT);
    assume_code : assume (!s_op_valid || s_op_code != 2'd0);
    assume_small_key : assume (s_op_key < 4 && watch_key < 4);
    assume_small_arrival :
    assume ((s_op_arrival & ~ARRIVAL_FREE) == 0 && (watch_arrival & ~ARRIVAL_FREE) == 0);
  end

  // copies of the watched item the heap must hold
  reg [LEVELS:0] watch_count_reg;
  reg [LEVELS:0] snapshot_reg[0:RESULT_DELAY-1];
  reg [RESULT_DELAY-1:0] snapshot_valid_reg;

  wire op_is_watch = accepted && (op_item == watch_reg) && (s_op_code != OP_EXTRACT);
  wire res_is_watch = m_res_valid && !m_res_empty && (res_item == watch_reg);
  wire [LEVELS:0] result_snapshot = snapshot_reg[RESULT_DELAY-1];
  wire watch_before_result = watch_reg[ITEM_W-1:SLOT_W] < res_item[ITEM_W-1:SLOT_W];

  integer stage;
  always @(posedge clk) begin
    if (rst) begin
      watch_count_reg <= 0;
      snapshot_valid_reg <= 0;
    end else begin
      watch_count_reg <= watch_count_reg + (op_is_watch ? 1 : 0) - (res_is_watch ? 1 : 0);
      snapshot_valid_reg <= {
        snapshot_valid_reg[RESULT_DELAY-2:0], accepted && s_op_code != OP_INSERT
      };
      snapshot_reg[0] <= watch_count_reg + ((op_is_watch && s_op_code == OP_REPLACE) ? 1 : 0)
          - (res_is_watch ? 1 : 0);
      for (stage = 1; stage < RESULT_DELAY; stage = stage + 1) begin
        snapshot_reg[stage] <= snapshot_reg[stage-1] - (res_is_watch ? 1 : 0);
      end
    end
  end

  // places of the heap, 1 the root and 2p, 2p + 1 the children of p, read through the hierarchy
  localparam PLACES = (1 << LEVELS) - 1;
  localparam HEAP_ITEM_W = 1 + ITEM_W;
  localparam ORDER_W = `BLN_KEY_W + `BLN_ARRIVAL_W;
  localparam ENTRY_W = HEAP_ITEM_W + LEVELS;

  wire [PLACES:1] place_valid;
  wire [ITEM_W-1:0] place_item[1:PLACES];
  wire [LEVELS-1:0] place_occ[1:PLACES];
  wire [LEVELS:0] subtree[1:PLACES];
  wire [LEVELS:0] watch_copies[1:PLACES];
  wire [PLACES:1] order_ok;
  wire [PLACES:1] occ_ok;

  assign place_valid[1] = u_heap.root_reg[LEVELS+ITEM_W];
  assign place_item[1]  = u_heap.root_reg[LEVELS+:ITEM_W];
  assign place_occ[1]   = u_heap.root_reg[LEVELS-1:0];

  genvar level, node, place, position;
  generate
    for (level = 1; level < LEVELS; level = level + 1) begin : g_level
      localparam OCC_BITS = (level < LEVELS - 1) ? (LEVELS - level) : 0;
      localparam STORED_W = HEAP_ITEM_W + OCC_BITS;
      for (node = 0; node < (1 << level); node = node + 1) begin : g_node
        localparam PLACE = (1 << level) + node;
        wire [STORED_W-1:0] stored =
            u_heap.g_row[level].u_ram.g_array.memory[node/4][(node%4)*STORED_W+:STORED_W];
        assign place_valid[PLACE] = stored[OCC_BITS+ITEM_W];
        assign place_item[PLACE]  = stored[OCC_BITS+:ITEM_W];
        if (OCC_BITS > 0) begin : g_occ
          assign place_occ[PLACE] = {{(LEVELS - OCC_BITS) {1'b0}}, stored[OCC_BITS-1:0]};
        end else begin : g_leaf
          assign place_occ[PLACE] = {LEVELS{1'b0}};
        end
      end
    end

    for (place = PLACES; place >= 1; place = place - 1) begin : g_place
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
  endgenerate

  // with nothing in flight every level row is written back, so the places are the whole heap
  wire settled = started_reg && !rst && init_done && !busy;

  // Model heap, changed in the cycle an operation is accepted by the same steps that the
  // levels take one after another. A place holds a valid bit, the item and the subtree
  // occupancy, with the leaves' occupancy kept at zero.
  localparam PLACE_W = HEAP_ITEM_W + LEVELS;
  localparam MODEL_W = PLACES * PLACE_W;
  localparam HISTORY = LEVELS + 4;

  // what the step did at one level
  localparam T_MOVING = 0;
  localparam T_DISPLACED = 1;
  localparam T_RIGHT = 2;
  localparam T_WINS = 3;
  localparam T_FIRST = 4;
  localparam T_PATH = 5;
  localparam T_CARRY = T_PATH + LEVELS;
  localparam TRACE_W = T_CARRY + HEAP_ITEM_W;

  localparam S_EMPTY = MODEL_W;
  localparam S_RESULT = MODEL_W + 1;
  localparam S_TRACE = S_RESULT + ITEM_W;
  localparam STEP_W = S_TRACE + LEVELS * TRACE_W;

  // an empty place orders after every item
  function automatic comes_first(input [HEAP_ITEM_W-1:0] a, input [HEAP_ITEM_W-1:0] b);
    comes_first = a[ITEM_W] && (!b[ITEM_W] || a[ITEM_W-1:SLOT_W] < b[ITEM_W-1:SLOT_W]);
  endfunction

  function automatic [STEP_W-1:0] model_step(input [MODEL_W-1:0] model, input [1:0] code,
                                             input [ITEM_W-1:0] item);
    reg [MODEL_W-1:0] next;
    reg [HEAP_ITEM_W-1:0] x;
    reg [HEAP_ITEM_W-1:0] carry;
    reg [PLACE_W-1:0] root;
    reg [PLACE_W-1:0] current;
    reg [PLACE_W-1:0] left;
    reg [PLACE_W-1:0] right;
    reg [HEAP_ITEM_W-1:0] child;
    reg [HEAP_ITEM_W-1:0] chosen;
    reg [LEVELS-1:0] occ;
    reg [ITEM_W-1:0] result;
    reg [LEVELS*TRACE_W-1:0] trace;
    reg moving;
    reg displaced;
    reg right_first;
    reg child_wins;
    reg x_first;
    reg left_full;
    integer index;
    integer depth;
    begin
      next = model;
      x = {code != OP_EXTRACT, item};
      root = model[0+:PLACE_W];
      result = root[LEVELS+:ITEM_W];
      if (code == OP_REPLACE && !comes_first(root[LEVELS+:HEAP_ITEM_W], x)) result = item;
      carry = x;
      displaced = 1'b0;
      index = 1;
      moving = (code == OP_INSERT) || (code == OP_EXTRACT && root[PLACE_W-1])
          || (code == OP_REPLACE && comes_first(root[LEVELS+:HEAP_ITEM_W], x));
      for (depth = 0; depth < LEVELS; depth = depth + 1) begin
        current = next[(index-1)*PLACE_W+:PLACE_W];
        left = {PLACE_W{1'b0}};
        right = {PLACE_W{1'b0}};
        if (depth < LEVELS - 1) begin
          left  = next[(2*index-1)*PLACE_W+:PLACE_W];
          right = next[(2*index)*PLACE_W+:PLACE_W];
        end
        right_first = comes_first(right[LEVELS+:HEAP_ITEM_W], left[LEVELS+:HEAP_ITEM_W]);
        child = right_first ? right[LEVELS+:HEAP_ITEM_W] : left[LEVELS+:HEAP_ITEM_W];
        child_wins = comes_first(child, x);
        x_first = comes_first(x, current[LEVELS+:HEAP_ITEM_W]);
        if (depth + 1 == LEVELS - 1) left_full = left[PLACE_W-1];
        else left_full = (left[LEVELS-1:0] == (1 << (LEVELS - depth - 1)) - 1);
        trace[depth*TRACE_W+T_MOVING] = moving;
        trace[depth*TRACE_W+T_DISPLACED] = displaced;
        trace[depth*TRACE_W+T_RIGHT] = right_first;
        trace[depth*TRACE_W+T_WINS] = child_wins;
        trace[depth*TRACE_W+T_FIRST] = x_first;
        trace[depth*TRACE_W+T_PATH+:LEVELS] = index - (1 << depth);
        trace[depth*TRACE_W+T_CARRY+:HEAP_ITEM_W] = carry;
        if (code == OP_INSERT) begin
          chosen = displaced ? carry : (x_first ? x : current[LEVELS+:HEAP_ITEM_W]);
          occ = current[LEVELS-1:0] + 1'b1;
        end else begin
          chosen = child_wins ? child : x;
          occ = current[LEVELS-1:0] - ((code == OP_EXTRACT) ? 1'b1 : 1'b0);
        end
        if (depth == LEVELS - 1) occ = {LEVELS{1'b0}};
        if (moving) begin
          next[(index-1)*PLACE_W+:PLACE_W] = {chosen, occ};
          if (code == OP_INSERT) begin
            displaced = displaced || x_first;
            carry = current[LEVELS+:HEAP_ITEM_W];
            moving = (depth < LEVELS - 1) && current[PLACE_W-1];
            index = 2 * index + (left_full ? 1 : 0);
          end else begin
            moving = (depth < LEVELS - 1) && child_wins;
            index  = 2 * index + (right_first ? 1 : 0);
          end
        end
      end
      model_step = {trace, result, (code == OP_EXTRACT) && !root[PLACE_W-1], next};
    end
  endfunction

  // order and subtree occupancy of a model heap
  function automatic model_sound(input [MODEL_W-1:0] model);
    reg [LEVELS:0] counts[1:PLACES];
    reg [PLACE_W-1:0] entry;
    reg [PLACE_W-1:0] parent;
    integer index;
    begin
      model_sound = 1'b1;
      for (index = PLACES; index >= 1; index = index - 1) begin
        entry = model[(index-1)*PLACE_W+:PLACE_W];
        counts[index] = entry[PLACE_W-1];
        if (2 * index <= PLACES) begin
          counts[index] = counts[index] + counts[2*index] + counts[2*index+1];
          model_sound   = model_sound && ({1'b0, entry[LEVELS-1:0]} == counts[index]);
        end else begin
          model_sound = model_sound && (entry[LEVELS-1:0] == 0);
        end
        if (index > 1) begin
          parent = model[(index/2-1)*PLACE_W+:PLACE_W];
          model_sound = model_sound && (!entry[PLACE_W-1] || (parent[PLACE_W-1]
              && !(entry[LEVELS+SLOT_W+:ORDER_W] < parent[LEVELS+SLOT_W+:ORDER_W])));
        end
      end
    end
  endfunction

  function automatic [LEVELS:0] model_copies(input [MODEL_W-1:0] model, input [ITEM_W-1:0] item);
    reg [PLACE_W-1:0] entry;
    integer index;
    begin
      model_copies = 0;
      for (index = 1; index <= PLACES; index = index + 1) begin
        entry = model[(index-1)*PLACE_W+:PLACE_W];
        model_copies = model_copies + ((entry[PLACE_W-1] && entry[LEVELS+:ITEM_W] == item) ? 1 : 0);
      end
    end
  endfunction

  // Model and accepted operations of the last cycles. history_reg[i] is the model before the
  // operation in record i, which was accepted i + 1 cycles back.
  reg [MODEL_W-1:0] model_reg;
  reg [MODEL_W-1:0] history_reg[0:HISTORY-1];
  reg [HISTORY-1:0] record_valid_reg;
  reg [1:0] record_code_reg[0:HISTORY-1];
  reg [ITEM_W-1:0] record_item_reg[0:HISTORY-1];

  wire [STEP_W-1:0] accept_step = model_step(model_reg, s_op_code, op_item);

  integer age;
  always @(posedge clk) begin
    if (rst) begin
      model_reg <= {MODEL_W{1'b0}};
      record_valid_reg <= {HISTORY{1'b0}};
      for (age = 0; age < HISTORY; age = age + 1) history_reg[age] <= {MODEL_W{1'b0}};
    end else begin
      if (accepted) model_reg <= accept_step[MODEL_W-1:0];
      history_reg[0] <= model_reg;
      for (age = 1; age < HISTORY; age = age + 1) history_reg[age] <= history_reg[age-1];
      record_valid_reg <= {record_valid_reg[HISTORY-2:0], accepted};
    end
    record_code_reg[0] <= s_op_code;
    record_item_reg[0] <= op_item;
    for (age = 1; age < HISTORY; age = age + 1) begin
      record_code_reg[age] <= record_code_reg[age-1];
      record_item_reg[age] <= record_item_reg[age-1];
    end
  end

  // the step of every recorded operation, replayed on the model it found
  wire [STEP_W-1:0] replay[0:HISTORY-1];
  wire [HISTORY-1:0] history_ok;
  wire [HISTORY:0] sound_ok;
  wire [HISTORY-1:0] due;
  wire [HISTORY-1:0] code_ok;
  wire [HISTORY-1:0] due_watch;
  wire [LEVELS:0] watch_due[0:HISTORY];

  assign sound_ok[HISTORY]  = model_sound(model_reg);
  assign watch_due[HISTORY] = 0;

  generate
    for (position = 0; position < HISTORY; position = position + 1) begin : g_replay
      wire [MODEL_W-1:0] before_op = history_reg[position];
      wire [MODEL_W-1:0] after_op;
      wire [1:0] code = record_code_reg[position];
      wire [ITEM_W-1:0] item = record_item_reg[position];
      if (position == 0) begin : g_newest
        assign after_op = model_reg;
      end else begin : g_older
        assign after_op = history_reg[position-1];
      end
      assign replay[position] = model_step(before_op, code, item);
      assign history_ok[position] = after_op == (record_valid_reg[position] ?
          replay[position][MODEL_W-1:0] : before_op);
      assign sound_ok[position] = model_sound(before_op);
      assign due[position] = record_valid_reg[position] && code != OP_INSERT;
      assign code_ok[position] = !record_valid_reg[position] || code != 2'd0;
      assign due_watch[position] = due[position] && !replay[position][S_EMPTY]
          && replay[position][S_RESULT+:ITEM_W] == watch_reg;
    end
    for (position = HISTORY - 1; position >= 0; position = position - 1) begin : g_due
      if (position >= RESULT_DELAY) begin : g_done
        assign watch_due[position] = 0;
      end else begin : g_pending
        assign watch_due[position] = watch_due[position+1] + due_watch[position];
      end
    end
  endgenerate

  // the ledger snapshot of each operation still to give its result
  wire [RESULT_DELAY-1:0] snapshot_ok;
  generate
    for (position = 0; position < RESULT_DELAY; position = position + 1) begin : g_snapshot
      wire [1:0] code = record_code_reg[position];
      wire [ITEM_W-1:0] item = record_item_reg[position];
      wire [LEVELS:0] held = model_copies(
          history_reg[position], watch_reg
      ) + ((code == OP_REPLACE && item == watch_reg) ? 1 : 0) + watch_due[position+1];
      assign snapshot_ok[position] = snapshot_valid_reg[position] == due[position]
          && (!due[position] || snapshot_reg[position] == held);
    end
  endgenerate

  // Heap places against the model as it stood when their last write was decided: the root
  // three cycles back, a pending row write 3 + level back and a level row 5 + level back.
  function automatic place_matches(input [PLACE_W-1:0] model_place, input valid,
                                   input [ITEM_W-1:0] item, input [LEVELS-1:0] occ,
                                   input check_occ);
    place_matches = (valid == model_place[PLACE_W-1])
        && (!valid || item == model_place[LEVELS+:ITEM_W])
        && (!check_occ || occ == model_place[LEVELS-1:0]);
  endfunction

  // a row of four entries as the levels pass it, against four places of the model
  function automatic row_matches(input [4*ENTRY_W-1:0] quad, input [MODEL_W-1:0] model,
                                 input integer first, input integer count, input check_occ);
    reg [ENTRY_W-1:0] entry;
    integer slot;
    begin
      row_matches = 1'b1;
      for (slot = 0; slot < 4; slot = slot + 1) begin
        entry = quad[slot*ENTRY_W+:ENTRY_W];
        if (slot < count)
          row_matches = row_matches && place_matches(
              model[(first+slot-1)*PLACE_W+:PLACE_W],
              entry[ENTRY_W-1],
              entry[LEVELS+:ITEM_W],
              entry[LEVELS-1:0],
              check_occ
          );
      end
    end
  endfunction

  wire [PLACES:1] ram_ok;
  wire [LEVELS-1:0] pending_ok;
  wire [MODEL_W-1:0] root_model = history_reg[2];
  wire root_ok = place_matches(
      root_model[0+:PLACE_W], place_valid[1], place_item[1], place_occ[1], 1'b1
  );
  assign ram_ok[1] = 1'b1;
  assign pending_ok[0] = 1'b1;

  generate
    for (level = 1; level < LEVELS; level = level + 1) begin : g_check
      localparam ROWS = (level <= 2) ? 1 : (1 << (level - 2));
      localparam ENTRIES = (level == 1) ? 2 : 4;
      localparam MOVED = S_TRACE + level * TRACE_W + T_MOVING;
      localparam PATH = S_TRACE + level * TRACE_W + T_PATH;
      wire [MODEL_W-1:0] ram_model = history_reg[4+level];
      wire [MODEL_W-1:0] pending_model = history_reg[2+level];
      wire pending = u_heap.g_row[level].wr_valid_reg;
      wire aged = u_heap.g_row[level].wr_age_reg;
      wire [LEVELS-1:0] pending_row = u_heap.g_row[level].wr_row_reg;
      wire [4*ENTRY_W-1:0] pending_quad = u_heap.g_row[level].wr_quad_reg;
      wire [LEVELS-1:0] writer_path = replay[3+level+aged][PATH+:LEVELS];
      wire [1:0] writes = {
        record_valid_reg[4+level] && replay[4+level][MOVED],
        record_valid_reg[3+level] && replay[3+level][MOVED]
      };
      wire [1:0] expected_writes = pending ? (aged ? 2'b10 : 2'b01) : 2'b00;
      wire row_ok = pending_row == writer_path >> 2 && pending_row < ROWS;
      wire quad_ok = row_matches(
          pending_quad, pending_model, (1 << level) + 4 * pending_row, ENTRIES, level < LEVELS - 1
      );
      assign pending_ok[level] = writes == expected_writes && (!pending || (row_ok && quad_ok));
      for (node = 0; node < (1 << level); node = node + 1) begin : g_node
        localparam PLACE = (1 << level) + node;
        assign ram_ok[PLACE] = (!init_done && u_heap.init_row_reg <= node / 4) || place_matches(
            ram_model[(PLACE-1)*PLACE_W+:PLACE_W],
            place_valid[PLACE],
            place_item[PLACE],
            place_occ[PLACE],
            level < LEVELS - 1
        );
      end
    end
  endgenerate

  // Operations in flight sit an even number of steps apart, so every step that holds one
  // agrees with the phase. Step 0 is the cycle after acceptance.
  wire [HISTORY-1:0] at_position;
  wire [HISTORY-1:0] pending_at;
  wire [HISTORY-1:0] even_positions;
  assign at_position[0]  = u_heap.op_act_reg;
  assign at_position[1]  = u_heap.enter_act_reg;
  assign pending_at[2:0] = 3'b000;
  assign pending_at[3]   = u_heap.res_valid_reg;
  generate
    for (position = 2; position < HISTORY; position = position + 1) begin : g_position
      if (position <= LEVELS + 2) begin : g_stage
        assign at_position[position] = u_heap.g_stage[position-2].u_level.act_reg;
      end else begin : g_none
        assign at_position[position] = 1'b0;
      end
      assign even_positions[position] = (position % 2 == 0);
    end
    for (position = 4; position < HISTORY; position = position + 1) begin : g_pending_position
      wire [LEVELS-1:0] writes;
      assign writes[0] = 1'b0;
      for (level = 1; level < LEVELS; level = level + 1) begin : g_row
        if (level + 3 == position || level + 4 == position) begin : g_write
          assign writes[level] = u_heap.g_row[level].wr_valid_reg
              && (u_heap.g_row[level].wr_age_reg == (level + 4 == position));
        end else begin : g_none
          assign writes[level] = 1'b0;
        end
      end
      assign pending_at[position] = |writes;
    end
  endgenerate
  assign even_positions[1:0] = 2'b01;

  wire [HISTORY-1:0] occupied = at_position | pending_at;

  // each level's stage against the step of the operation it holds
  wire [ LEVELS-1:0] stage_ok;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_stage_check
      localparam POSITION = level + 2;
      wire [1:0] code = record_code_reg[POSITION];
      wire [HEAP_ITEM_W-1:0] x = {code != OP_EXTRACT, record_item_reg[POSITION]};
      wire [TRACE_W-1:0] trace = replay[POSITION][S_TRACE+level*TRACE_W+:TRACE_W];
      wire [MODEL_W-1:0] found = history_reg[POSITION];
      wire moving = trace[T_MOVING];
      wire displaced = trace[T_DISPLACED];
      wire [LEVELS-1:0] path = trace[T_PATH+:LEVELS];
      wire present = record_valid_reg[POSITION] && (level == 0 || moving);
      wire inserting = (code == OP_INSERT);
      wire in_act = u_heap.g_stage[level+1].u_level.in_act;
      wire [1:0] in_kind = u_heap.g_stage[level+1].u_level.in_kind;
      wire [HEAP_ITEM_W-1:0] in_x = u_heap.g_stage[level+1].u_level.in_x;
      wire [LEVELS-1:0] in_path = u_heap.g_stage[level+1].u_level.in_path;
      wire in_displaced = u_heap.g_stage[level+1].u_level.in_displaced;
      wire [HEAP_ITEM_W-1:0] in_carry = u_heap.g_stage[level+1].u_level.in_carry;
      wire active = u_heap.g_stage[level+1].u_level.active;
      wire x_first = u_heap.g_stage[level+1].u_level.x_first;
      wire go_right = u_heap.g_stage[level+1].u_level.go_right;
      wire child_wins = u_heap.g_stage[level+1].u_level.child_wins;
      wire same_op = in_kind == code && in_x == x && in_path == path;
      wire same_carry = !inserting || (in_displaced == displaced
          && (!displaced || in_carry == trace[T_CARRY+:HEAP_ITEM_W]));
      wire same_steps = active == moving && (!moving || (inserting ?
          (displaced || x_first == trace[T_FIRST]) :
          (go_right == trace[T_RIGHT] && child_wins == trace[T_WINS])));
      wire same_rows;
      if (level == 0) begin : g_root
        wire [4*ENTRY_W-1:0] own = u_heap.g_stage[1].u_level.own_quad;
        wire [4*ENTRY_W-1:0] child = u_heap.g_stage[1].u_level.child_quad;
        wire [4*ENTRY_W-1:0] fresh = u_heap.g_stage[1].u_level.fresh_quad;
        wire [  TRACE_W-1:0] next_trace = replay[POSITION][S_TRACE+TRACE_W+:TRACE_W];
        assign same_rows = row_matches(
            own, found, 1, 1, 1'b1
        ) && row_matches(
            child, found, 2, 2, LEVELS > 2
        ) && (!next_trace[T_MOVING] || row_matches(
            fresh, history_reg[POSITION+2], 4, 4, LEVELS > 3
        ));
      end else begin : g_row
        localparam ENTRIES = (level == 1) ? 2 : 4;
        localparam CHILD_ENTRIES = (level + 1 == 1) ? 2 : 4;
        wire [4*ENTRY_W-1:0] own = u_heap.g_stage[level+1].u_level.own_quad;
        wire [4*ENTRY_W-1:0] child = u_heap.g_stage[level+1].u_level.child_quad;
        wire own_same = row_matches(
            own, found, (1 << level) + 4 * (path >> 2), ENTRIES, level < LEVELS - 1
        );
        wire child_same;
        wire fresh_same;
        if (level + 1 < LEVELS) begin : g_child
          assign child_same = row_matches(
              child, found, (2 << level) + 4 * (path >> 1), 4, level + 1 < LEVELS - 1
          );
        end else begin : g_child_none
          assign child_same = 1'b1;
        end
        if (level + 2 < LEVELS) begin : g_fresh
          wire [4*ENTRY_W-1:0] fresh = u_heap.g_stage[level+1].u_level.fresh_quad;
          wire [  TRACE_W-1:0] next_trace = replay[POSITION][S_TRACE+(level+1)*TRACE_W+:TRACE_W];
          assign fresh_same = !next_trace[T_MOVING] || row_matches(
              fresh, history_reg[POSITION+2], (4 << level) + 4 * path, 4, level + 2 < LEVELS - 1
          );
        end else begin : g_fresh_none
          assign fresh_same = 1'b1;
        end
        assign same_rows = own_same && child_same && fresh_same;
      end
      assign stage_ok[level] = (in_act == present) && (!present || (same_op && same_carry
          && same_steps && same_rows));
    end
  endgenerate

  wire entry_ok = (u_heap.op_act_reg == record_valid_reg[0]) && (!record_valid_reg[0]
      || (u_heap.op_kind_reg == record_code_reg[0]
      && u_heap.op_item_reg == {record_code_reg[0] != OP_EXTRACT, record_item_reg[0]}))
      && (u_heap.enter_act_reg == record_valid_reg[1]) && (!record_valid_reg[1]
      || (u_heap.enter_kind_reg == record_code_reg[1]
      && u_heap.enter_item_reg == {record_code_reg[1] != OP_EXTRACT, record_item_reg[1]}
      && row_matches(
      u_heap.g_stage[0].u_level.fresh_quad, history_reg[3], 2, 2, LEVELS > 2
  )));

  // the model stays empty until the rows are cleared
  reg model_empty;
  always @(*) begin
    model_empty = (model_reg == 0);
    for (age = 0; age < HISTORY; age = age + 1)
    model_empty = model_empty && (history_reg[age] == 0);
  end

  wire live = started_reg && !rst;
  wire [PLACE_W-1:0] model_root = model_reg[0+:PLACE_W];
  wire [STEP_W-1:0] result_step = replay[RESULT_DELAY-1];

  // lemmas, left out of the bounded check, which needs none
  generate
    if (LEMMAS) begin : g_lemmas
      always @(*) begin
        if (live) begin
          l_history : assert (&history_ok);
          l_model_sound : assert (&sound_ok);
          l_model_count : assert (count == {1'b0, model_root[LEVELS-1:0]});
          l_model_watch :
          assert (watch_count_reg == model_copies(model_reg, watch_reg) + watch_due[0]);
          l_snapshots : assert (&snapshot_ok);
          l_results :
          assert (m_res_valid == due[RESULT_DELAY-1] && (!m_res_valid
              || (m_res_empty == result_step[S_EMPTY]
              && (m_res_empty || res_item == result_step[S_RESULT+:ITEM_W]))));
          l_root : assert (root_ok);
          l_rows : assert (&ram_ok);
          l_pending : assert (&pending_ok);
          l_entry : assert (entry_ok);
          l_stages : assert (&stage_ok);
          l_phase :
          assert (!init_done
              || (occupied & (u_heap.phase_reg ? ~even_positions : even_positions)) == 0);
          l_records_apart : assert ((record_valid_reg & (record_valid_reg >> 1)) == 0);
          l_record_codes : assert (&code_ok);
          l_last_stage_idle : assert (!u_heap.g_stage[LEVELS].u_level.act_reg);
          l_idle_before_init :
          assert (init_done || (occupied == 0 && record_valid_reg == 0 && model_empty));
        end
      end
    end
  endgenerate

  // proof properties
  always @(*) begin
    if (live) begin
      p_result_when_due : assert (m_res_valid == snapshot_valid_reg[RESULT_DELAY-1]);
      p_result_is_minimum :
      assert (!(m_res_valid && !m_res_empty && result_snapshot != 0) || !watch_before_result);
      p_result_was_held : assert (!res_is_watch || result_snapshot != 0);
      p_empty_only_when_empty : assert (!(m_res_valid && m_res_empty) || result_snapshot == 0);
      p_count_bound : assert (count <= LIVE_LIMIT);
    end
    if (settled) begin
      p_settled_order : assert (&order_ok);
      p_settled_occupancy : assert (&occ_ok);
      p_settled_count : assert (count == subtree[1]);
      p_settled_watch_copies : assert (watch_count_reg == watch_copies[1]);
    end
  end

endmodule
