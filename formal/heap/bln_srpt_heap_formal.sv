`include "bln_defs.vh"

module bln_srpt_heap_formal #(
    parameter LEVELS = 4,
    parameter SLOT_W = 2,
    parameter LIVE_LIMIT = 8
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

  assume_reset_first :
  assume property (@(posedge clk) started_reg || rst);
  assume_op_held :
  assume property (@(posedge clk)
      !held_reg || rst || (s_op_valid && {s_op_code, op_item} == held_op_reg));
  assume_live_limit :
  assume property (@(posedge clk) !(s_op_valid && s_op_code == OP_INSERT) || count < LIVE_LIMIT);
  assume_code :
  assume property (@(posedge clk) !s_op_valid || s_op_code != 2'd0);

  // Few distinct values keep the solver fast. Both arrival halves keep one free bit, so
  // ties on the key and on the high half still reach every part of the split compare.
  assume_small_key :
  assume property (@(posedge clk) s_op_key < 4 && watch_key < 4);
  assume_small_arrival :
  assume property (@(posedge clk)
      (s_op_arrival & 32'hfffe_fffe) == 0 && (watch_arrival & 32'hfffe_fffe) == 0);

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

  genvar level, node, place;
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

  // proof properties
  p_result_when_due :
  assert property (@(posedge clk)
      rst || !started_reg || m_res_valid == snapshot_valid_reg[RESULT_DELAY-1]);
  p_result_is_minimum :
  assert property (@(posedge clk)
      rst || !(m_res_valid && !m_res_empty && result_snapshot != 0) || !watch_before_result);
  p_result_was_held :
  assert property (@(posedge clk) rst || !res_is_watch || result_snapshot != 0);
  p_empty_only_when_empty :
  assert property (@(posedge clk) rst || !(m_res_valid && m_res_empty) || result_snapshot == 0);
  p_count_bound :
  assert property (@(posedge clk) rst || count <= LIVE_LIMIT);
  p_settled_order :
  assert property (@(posedge clk) !settled || &order_ok);
  p_settled_occupancy :
  assert property (@(posedge clk) !settled || &occ_ok);
  p_settled_count :
  assert property (@(posedge clk) !settled || count == subtree[1]);
  p_settled_watch_copies :
  assert property (@(posedge clk) !settled || watch_count_reg == watch_copies[1]);

endmodule
