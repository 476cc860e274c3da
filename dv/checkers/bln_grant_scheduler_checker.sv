`include "bln_defs.vh"

module bln_grant_scheduler_checker #(
    parameter GEV_W       = 108,
    parameter GOP_W       = 68,
    parameter HEAP_LEVELS = 11
) (
    input logic                             clk,
    input logic                             rst,
    input logic                             s_gev_valid,
    input logic                             s_gev_ready,
    input logic [                GEV_W-1:0] s_gev_data,
    input logic                             s_prom_valid,
    input logic                             s_prom_ready,
    input logic [                GEV_W-1:0] s_prom_data,
    input logic                             m_gop_valid,
    input logic                             m_gop_ready,
    input logic [                GOP_W-1:0] m_gop_data,
    input logic                             sched_room,
    input logic                             init_done,
    input logic                             busy,
    input logic [                      2:0] state,
    input logic [                      6:1] stage,
    input logic                             apply,
    input logic                             pace_valid,
    input logic [       `BLN_MSG_LEN_W-1:0] pace_received,
    input logic [       `BLN_MSG_LEN_W-1:0] pace_grant,
    input logic [       `BLN_MSG_LEN_W-1:0] pace_length,
    input logic                             pace_issue,
    input logic                             plan_final,
    input logic                             final_valid,
    input logic                             read_pending,
    input logic                             clear_valid,
    input logic                             heap_valid,
    input logic                             heap_ready,
    input logic [                      1:0] heap_op,
    input logic                             heap_full,
    input logic                             heap_empty,
    input logic [              HEAP_LEVELS:0] heap_count,
    input logic [                      7:0] active_valid,
    input logic [     8*`BLN_SLOT_W-1:0] active_slot,
    input logic [  8*`BLN_ARRIVAL_W-1:0] active_arrival,
    input logic [  8*`BLN_MSG_LEN_W-1:0] active_length,
    input logic [  8*`BLN_MSG_LEN_W-1:0] active_grant,
    input logic [      8*`BLN_KEY_W-1:0] active_key
);

  localparam ENTRIES = 8;
  localparam SLOT_W = `BLN_SLOT_W;
  localparam ARRIVAL_W = `BLN_ARRIVAL_W;
  localparam LEN_W = `BLN_MSG_LEN_W;
  localparam KEY_W = `BLN_KEY_W;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_READ = 3'd4;
  localparam [1:0] HEAP_INSERT = 2'd1;
  localparam [1:0] OP_PROMOTE_READ = 2'd2;

  // handshakes
  a_gev_held :
  assert property (@(posedge clk) disable iff (rst)
      s_gev_valid && !s_gev_ready |=> s_gev_valid && $stable(s_gev_data));
  a_prom_held :
  assert property (@(posedge clk) disable iff (rst)
      s_prom_valid && !s_prom_ready |=> s_prom_valid && $stable(s_prom_data));
  a_gop_held :
  assert property (@(posedge clk) disable iff (rst)
      m_gop_valid && !m_gop_ready |=> m_gop_valid && $stable(m_gop_data));
  a_outputs_known :
  assert property (@(posedge clk) disable iff (rst)
      !$isunknown({s_gev_ready, s_prom_ready, m_gop_valid, sched_room, init_done, busy}));
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |=> !s_gev_ready && !s_prom_ready && !m_gop_valid && !sched_room);
  a_nothing_before_init :
  assert property (@(posedge clk) disable iff (rst) (s_gev_ready || sched_room) |-> init_done);

  // events of known kinds, answers only to the one read
  a_event_kind :
  assert property (@(posedge clk) disable iff (rst) s_gev_valid |-> s_gev_data[1:0] != 2'd0);
  a_answer_expected :
  assert property (@(posedge clk) disable iff (rst) s_prom_valid |-> state == ST_READ && !read_pending);
  a_one_read :
  assert property (@(posedge clk) disable iff (rst)
      m_gop_valid && m_gop_data[1:0] == OP_PROMOTE_READ |-> state == ST_READ);

  // the heap has a place for every insert that admission allowed
  a_heap_room :
  assert property (@(posedge clk) disable iff (rst) heap_valid && heap_op == HEAP_INSERT |-> !heap_full);
  a_room_margin :
  assert property (@(posedge clk) disable iff (rst) sched_room |-> heap_count < {1'b0, {HEAP_LEVELS{1'b1}}} - 1);

  // at rest, a place in the active set means no live heap entry, and none stale either
  a_heap_empty_at_rest :
  assert property (@(posedge clk) disable iff (rst)
      state == ST_IDLE && stage == 6'd0 && !active_valid[ENTRIES-1] && !heap_valid |-> heap_empty);

  // one final grant at a time, no pending flag taken while the set moves
  a_one_final :
  assert property (@(posedge clk) disable iff (rst) apply && plan_final |-> !final_valid);
  a_clear_apart :
  assert property (@(posedge clk) disable iff (rst) !(apply && clear_valid));

  // active set sorted by (key, arrival), packed, distinct, key follows the grant offset
  logic sorted;
  logic packed_ok;
  logic distinct;
  logic keys_ok;

  always_comb begin
    sorted = 1'b1;
    packed_ok = 1'b1;
    distinct = 1'b1;
    keys_ok = 1'b1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (active_valid[entry]) begin
        if (active_grant[entry*LEN_W+:LEN_W] >= active_length[entry*LEN_W+:LEN_W]) keys_ok = 1'b0;
        if (active_key[entry*KEY_W+:KEY_W] !=
            KEY_W'(active_length[entry*LEN_W+:LEN_W] - active_grant[entry*LEN_W+:LEN_W] - 1))
          keys_ok = 1'b0;
      end
      if (entry + 1 < ENTRIES) begin
        if (active_valid[entry+1] && !active_valid[entry]) packed_ok = 1'b0;
        if (active_valid[entry+1] && active_valid[entry]) begin
          if (active_key[entry*KEY_W+:KEY_W] > active_key[(entry+1)*KEY_W+:KEY_W]) sorted = 1'b0;
          if (active_key[entry*KEY_W+:KEY_W] == active_key[(entry+1)*KEY_W+:KEY_W] &&
              active_arrival[entry*ARRIVAL_W+:ARRIVAL_W] > active_arrival[(entry+1)*ARRIVAL_W+:ARRIVAL_W])
            sorted = 1'b0;
        end
      end
      for (int other = entry + 1; other < ENTRIES; other++) begin
        if (active_valid[entry] && active_valid[other] &&
            active_slot[entry*SLOT_W+:SLOT_W] == active_slot[other*SLOT_W+:SLOT_W])
          distinct = 1'b0;
      end
    end
  end

  a_active_sorted :
  assert property (@(posedge clk) disable iff (rst) sorted && packed_ok);
  a_active_distinct :
  assert property (@(posedge clk) disable iff (rst) distinct);
  a_active_keys :
  assert property (@(posedge clk) disable iff (rst) keys_ok);

  // the grant of a message never passes its length, and only moves up while it stays active
  logic grant_steps_ok;

  always_comb begin
    grant_steps_ok = 1'b1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (m_gop_valid && m_gop_data[1:0] == 2'd1) begin
        if (active_valid[entry] &&
            active_slot[entry*SLOT_W+:SLOT_W] == m_gop_data[2+:SLOT_W] &&
            active_arrival[entry*ARRIVAL_W+:ARRIVAL_W] == m_gop_data[12+:ARRIVAL_W] &&
            m_gop_data[44+:LEN_W] > active_grant[entry*LEN_W+:LEN_W])
          grant_steps_ok = 1'b0;
      end
    end
  end

  a_grant_not_ahead :
  assert property (@(posedge clk) disable iff (rst) grant_steps_ok);

  // pacing never stalls: a message with every granted byte received is granted further
  a_grant_progress :
  assert property (@(posedge clk) disable iff (rst)
      pace_valid && pace_received >= pace_grant && pace_grant < pace_length &&
      pace_grant[`BLN_MTU_LOG2-1:0] == 0 |-> pace_issue);

  // busy covers every pending operation
  a_busy_when_pending :
  assert property (@(posedge clk) disable iff (rst) (m_gop_valid || final_valid || read_pending) |-> busy);

endmodule

bind bln_grant_scheduler bln_grant_scheduler_checker #(
    .GEV_W      (GEV_W),
    .GOP_W      (GOP_W),
    .HEAP_LEVELS(HEAP_LEVELS)
) u_grant_scheduler_checker (
    .clk           (clk),
    .rst           (rst),
    .s_gev_valid   (s_gev_valid),
    .s_gev_ready   (s_gev_ready),
    .s_gev_data    (s_gev_data),
    .s_prom_valid  (s_prom_valid),
    .s_prom_ready  (s_prom_ready),
    .s_prom_data   (s_prom_data),
    .m_gop_valid   (m_gop_valid),
    .m_gop_ready   (m_gop_ready),
    .m_gop_data    (m_gop_data),
    .sched_room    (sched_room),
    .init_done     (init_done),
    .busy          (busy),
    .state         (state_reg),
    .stage         (stage_reg),
    .apply         (apply),
    .pace_valid    (stage_reg[4] && (item_promoted || item_new || (item_data && hit_reg))),
    .pace_received (item_received_reg),
    .pace_grant    (grant_reg),
    .pace_length   (length_reg),
    .pace_issue    (issue),
    .plan_final    (plan_final_reg),
    .final_valid   (final_valid_reg),
    .read_pending  (read_pending_reg),
    .clear_valid   (load_op && pick_active),
    .heap_valid    (heap_valid),
    .heap_ready    (heap_ready),
    .heap_op       (heap_op_reg),
    .heap_full     (heap_full),
    .heap_empty    (heap_empty),
    .heap_count    (heap_count),
    .active_valid  (active_valid),
    .active_slot   (active_slot),
    .active_arrival(active_arrival),
    .active_length (active_length),
    .active_grant  (active_grant),
    .active_key    (active_key)
);

module bln_grant_active_checker #(
    parameter ENTRIES = 8,
    parameter POS_W = 3
) (
    input logic                           clk,
    input logic                           rst,
    input logic                           update_valid,
    input logic                           remove_valid,
    input logic [              POS_W-1:0] remove_pos,
    input logic                           insert_valid,
    input logic [        `BLN_SLOT_W-1:0] insert_slot,
    input logic [            ENTRIES-1:0] valid,
    input logic [ENTRIES*`BLN_SLOT_W-1:0] slot
);

  localparam SLOT_W = `BLN_SLOT_W;
  localparam SLOTS = 1 << SLOT_W;

  // membership as a bitmap over the slots
  logic [SLOTS-1:0] present;

  always_comb begin
    present = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (valid[entry]) present[slot[entry*SLOT_W+:SLOT_W]] = 1'b1;
    end
  end

  wire  [SLOTS-1:0] removed = remove_valid ? (SLOTS'(1) << slot[remove_pos*SLOT_W+:SLOT_W]) : '0;
  wire  [SLOTS-1:0] inserted = insert_valid ? (SLOTS'(1) << insert_slot) : '0;
  wire  [SLOTS-1:0] kept = present & ~removed;

  logic [SLOTS-1:0] expected_reg;
  logic             checked_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      checked_reg <= 1'b0;
    end else begin
      checked_reg  <= 1'b1;
      expected_reg <= update_valid ? (kept | inserted) : present;
    end
  end

  // an update removes exactly the named entry and adds exactly the new one
  a_active_remove_held :
  assert property (@(posedge clk) disable iff (rst) update_valid && remove_valid |-> valid[remove_pos]);
  a_active_insert_room :
  assert property (@(posedge clk) disable iff (rst)
      update_valid && insert_valid && !remove_valid |-> !valid[ENTRIES-1]);
  a_active_insert_new :
  assert property (@(posedge clk) disable iff (rst) update_valid && insert_valid |-> (kept & inserted) == '0);
  a_active_membership :
  assert property (@(posedge clk) disable iff (rst) checked_reg |-> present == expected_reg);

endmodule

bind bln_grant_active bln_grant_active_checker #(
    .ENTRIES(ENTRIES),
    .POS_W  (POS_W)
) u_grant_active_checker (
    .clk         (clk),
    .rst         (rst),
    .update_valid(update_valid),
    .remove_valid(remove_valid),
    .remove_pos  (remove_pos),
    .insert_valid(insert_valid),
    .insert_slot (insert_slot),
    .valid       (valid),
    .slot        (slot)
);

module bln_grant_scheduler_cover (
    input logic clk,
    input logic rst,
    input logic active_full,
    input logic heap_empty,
    input logic demote,
    input logic stale_answer
);

  // test plan cover points of the active set
  c_active_full_heap_held :
  cover property (@(posedge clk) disable iff (rst) active_full && !heap_empty);
  c_active_demotion :
  cover property (@(posedge clk) disable iff (rst) demote);
  c_active_stale_promotion :
  cover property (@(posedge clk) disable iff (rst) stale_answer);

endmodule

bind bln_grant_scheduler bln_grant_scheduler_cover u_grant_scheduler_cover (
    .clk         (clk),
    .rst         (rst),
    .active_full (active_full),
    .heap_empty  (heap_empty),
    .demote      (apply && plan_demote_reg),
    .stale_answer(take_answer && !s_prom_data[GEV_MATCH])
);
