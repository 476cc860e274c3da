`include "bln_defs.vh"

module bln_srpt_heap_checker #(
    parameter LEVELS  = 10,
    parameter SLOT_W  = 10,
    parameter ENTRY_W = 1 + `BLN_KEY_W + `BLN_ARRIVAL_W + SLOT_W + LEVELS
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
