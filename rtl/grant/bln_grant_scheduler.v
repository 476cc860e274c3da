`include "bln_defs.vh"

module bln_grant_scheduler #(
    parameter GEV_W       = 108,
    parameter GOP_W       = 68,
    parameter HEAP_LEVELS = 11,
    parameter ROOM_MARGIN = 32
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire [`BLN_MSG_LEN_W-1:0] cfg_grant_window,
    input  wire [`BLN_MSG_LEN_W-1:0] cfg_grant_quantum,
    input  wire [   `BLN_PRIO_W-1:0] cfg_prio_split,
    input  wire                      s_gev_valid,
    output wire                      s_gev_ready,
    // the match bit is defined for answers only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         GEV_W-1:0] s_gev_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      s_prom_valid,
    output wire                      s_prom_ready,
    input  wire [         GEV_W-1:0] s_prom_data,
    output wire                      m_gop_valid,
    input  wire                      m_gop_ready,
    output wire [         GOP_W-1:0] m_gop_data,
    output wire                      sched_room,
    output wire                      init_done,
    output wire                      busy
);

  localparam ENTRIES = 8;
  localparam POS_W = 3;
  localparam SLOT_W = `BLN_SLOT_W;
  localparam ARRIVAL_W = `BLN_ARRIVAL_W;
  localparam LEN_W = `BLN_MSG_LEN_W;
  localparam KEY_W = `BLN_KEY_W;
  localparam PRIO_W = `BLN_PRIO_W;
  localparam SUM_W = LEN_W + 1;
  localparam KIND_W = 2;
  localparam STAGES = 6;

  // event and answer word, also used by the inbound state
  localparam GEV_KIND = 0;
  localparam GEV_SLOT = GEV_KIND + KIND_W;
  localparam GEV_ARRIVAL = GEV_SLOT + SLOT_W;
  localparam GEV_LENGTH = GEV_ARRIVAL + ARRIVAL_W;
  localparam GEV_RECEIVED = GEV_LENGTH + LEN_W;
  localparam GEV_GRANT = GEV_RECEIVED + LEN_W;
  localparam GEV_MATCH = GEV_GRANT + LEN_W;

  localparam [KIND_W-1:0] EV_PROMOTED = 2'd0;
  localparam [KIND_W-1:0] EV_NEW = 2'd1;
  localparam [KIND_W-1:0] EV_DATA = 2'd2;
  localparam [KIND_W-1:0] EV_DONE = 2'd3;

  // operation word to the inbound state
  localparam GOP_KIND = 0;
  localparam GOP_SLOT = GOP_KIND + KIND_W;
  localparam GOP_ARRIVAL = GOP_SLOT + SLOT_W;
  localparam GOP_GRANT = GOP_ARRIVAL + ARRIVAL_W;
  localparam GOP_PRIO = GOP_GRANT + LEN_W;

  localparam [KIND_W-1:0] OP_GRANT = 2'd1;
  localparam [KIND_W-1:0] OP_PROMOTE_READ = 2'd2;

  localparam [1:0] HEAP_NONE = 2'd0;
  localparam [1:0] HEAP_INSERT = 2'd1;
  localparam [1:0] HEAP_EXTRACT = 2'd2;
  localparam [1:0] HEAP_REPLACE = 2'd3;

  localparam [HEAP_LEVELS:0] HEAP_CAPACITY = {1'b0, {HEAP_LEVELS{1'b1}}};
  localparam [HEAP_LEVELS:0] ROOM_LIMIT = HEAP_CAPACITY - 2 - ROOM_MARGIN;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_DECIDE = 3'd1;
  localparam [STATE_W-1:0] ST_HEAP = 3'd2;
  localparam [STATE_W-1:0] ST_RESULT = 3'd3;
  localparam [STATE_W-1:0] ST_READ = 3'd4;
  localparam [STATE_W-1:0] ST_LAND = 3'd5;
  localparam [STATE_W-1:0] ST_FINAL = 3'd6;

  localparam [LEN_W-1:0] MTU_MASK = ~((1 << `BLN_MTU_LOG2) - 1);
  localparam [LEN_W-1:0] MTU_BYTES = 1 << `BLN_MTU_LOG2;

  reg  [          STATE_W-1:0] state_reg;
  reg  [             STAGES:1] stage_reg;
  // one cycle after an event and every promotion it caused have landed, read by the testbenches
  /* verilator lint_off UNUSEDSIGNAL */
  reg                          event_done_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // active set
  wire [          ENTRIES-1:0] active_valid;
  wire [          ENTRIES-1:0] active_pending;
  wire [   ENTRIES*SLOT_W-1:0] active_slot;
  wire [ENTRIES*ARRIVAL_W-1:0] active_arrival;
  wire [    ENTRIES*LEN_W-1:0] active_length;
  wire [    ENTRIES*LEN_W-1:0] active_received;
  wire [    ENTRIES*LEN_W-1:0] active_grant;
  wire [    ENTRIES*KEY_W-1:0] active_key;

  wire [           SLOT_W-1:0] last_slot = active_slot[(ENTRIES-1)*SLOT_W+:SLOT_W];
  wire [        ARRIVAL_W-1:0] last_arrival = active_arrival[(ENTRIES-1)*ARRIVAL_W+:ARRIVAL_W];
  wire [            KEY_W-1:0] last_key = active_key[(ENTRIES-1)*KEY_W+:KEY_W];
  wire                         active_full = active_valid[ENTRIES-1];

  // heap
  reg  [                  1:0] heap_op_reg;
  reg  [            KEY_W-1:0] heap_key_reg;
  reg  [        ARRIVAL_W-1:0] heap_arrival_reg;
  reg  [           SLOT_W-1:0] heap_slot_reg;
  wire                         heap_ready;
  wire                         heap_result_valid;
  wire                         heap_result_empty;
  wire [            KEY_W-1:0] heap_result_key;
  wire [        ARRIVAL_W-1:0] heap_result_arrival;
  wire [           SLOT_W-1:0] heap_result_slot;
  wire [        HEAP_LEVELS:0] heap_count;
  wire                         heap_empty;
  wire                         heap_init_done;
  wire                         heap_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  // the insert path never meets a full heap because admission keeps ROOM_MARGIN places, the checker asserts it
  wire                         heap_full;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                         heap_valid = (state_reg == ST_HEAP);
  wire                         heap_accept = heap_valid && heap_ready;

  bln_srpt_heap #(
      .LEVELS(HEAP_LEVELS),
      .SLOT_W(SLOT_W)
  ) u_heap (
      .clk          (clk),
      .rst          (rst),
      .s_op_valid   (heap_valid),
      .s_op_ready   (heap_ready),
      .s_op_code    (heap_op_reg),
      .s_op_key     (heap_key_reg),
      .s_op_arrival (heap_arrival_reg),
      .s_op_slot    (heap_slot_reg),
      .m_res_valid  (heap_result_valid),
      .m_res_empty  (heap_result_empty),
      .m_res_key    (heap_result_key),
      .m_res_arrival(heap_result_arrival),
      .m_res_slot   (heap_result_slot),
      .count        (heap_count),
      .empty        (heap_empty),
      .full         (heap_full),
      .init_done    (heap_init_done),
      .busy         (heap_busy)
  );

  // promotion read and its answer
  reg                 read_pending_reg;
  reg [   SLOT_W-1:0] read_slot_reg;
  reg [ARRIVAL_W-1:0] read_arrival_reg;
  reg [    KEY_W-1:0] read_key_reg;
  reg [    LEN_W-1:0] answer_length_reg;
  reg [    LEN_W-1:0] answer_received_reg;
  reg [    LEN_W-1:0] answer_grant_reg;

  // grant of a message that left fully granted, sent at the priority of rank 0 since nothing remains
  reg                 final_valid_reg;
  reg [   SLOT_W-1:0] final_slot_reg;
  reg [ARRIVAL_W-1:0] final_arrival_reg;
  reg [    LEN_W-1:0] final_grant_reg;

  // intake
  assign s_gev_ready  = !rst && heap_init_done && (state_reg == ST_IDLE);
  assign s_prom_ready = !rst && (state_reg == ST_READ) && !read_pending_reg;

  wire                 take_event = s_gev_valid && s_gev_ready;
  wire                 take_answer = s_prom_valid && s_prom_ready;
  wire                 land = (state_reg == ST_LAND) && !final_valid_reg;
  wire                 load_item = take_event || land;

  reg  [   KIND_W-1:0] item_kind_reg;
  reg  [   SLOT_W-1:0] item_slot_reg;
  reg  [ARRIVAL_W-1:0] item_arrival_reg;
  reg  [    LEN_W-1:0] item_length_reg;
  reg  [    LEN_W-1:0] item_received_reg;
  reg  [    LEN_W-1:0] item_grant_reg;
  reg  [    KEY_W-1:0] item_key_reg;

  always @(posedge clk) begin
    if (take_event) begin
      item_kind_reg     <= s_gev_data[GEV_KIND+:KIND_W];
      item_slot_reg     <= s_gev_data[GEV_SLOT+:SLOT_W];
      item_arrival_reg  <= s_gev_data[GEV_ARRIVAL+:ARRIVAL_W];
      item_length_reg   <= s_gev_data[GEV_LENGTH+:LEN_W];
      item_received_reg <= s_gev_data[GEV_RECEIVED+:LEN_W];
      item_grant_reg    <= s_gev_data[GEV_GRANT+:LEN_W];
    end else if (land) begin
      item_kind_reg     <= EV_PROMOTED;
      item_slot_reg     <= read_slot_reg;
      item_arrival_reg  <= read_arrival_reg;
      item_length_reg   <= answer_length_reg;
      item_received_reg <= answer_received_reg;
      item_grant_reg    <= answer_grant_reg;
      item_key_reg      <= read_key_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) stage_reg <= {STAGES{1'b0}};
    else stage_reg <= {stage_reg[STAGES-1:1], load_item};
  end

  wire item_new = (item_kind_reg == EV_NEW);
  wire item_data = (item_kind_reg == EV_DATA);
  wire item_done = (item_kind_reg == EV_DONE);
  wire item_promoted = (item_kind_reg == EV_PROMOTED);

  // stage 1: find the message among the active entries
  reg [ENTRIES-1:0] match;
  reg [POS_W-1:0] match_pos;
  reg [LEN_W-1:0] entry_length;
  reg [LEN_W-1:0] entry_received;
  reg [LEN_W-1:0] entry_grant;
  integer index;

  always @(*) begin
    match = {ENTRIES{1'b0}};
    match_pos = {POS_W{1'b0}};
    entry_length = {LEN_W{1'b0}};
    entry_received = {LEN_W{1'b0}};
    entry_grant = {LEN_W{1'b0}};
    for (index = 0; index < ENTRIES; index = index + 1) begin
      match[index] = active_valid[index] &&
          (active_slot[index*SLOT_W+:SLOT_W] == item_slot_reg) &&
          (active_arrival[index*ARRIVAL_W+:ARRIVAL_W] == item_arrival_reg);
      if (match[index]) begin
        match_pos      = index[POS_W-1:0];
        entry_length   = entry_length | active_length[index*LEN_W+:LEN_W];
        entry_received = entry_received | active_received[index*LEN_W+:LEN_W];
        entry_grant    = entry_grant | active_grant[index*LEN_W+:LEN_W];
      end
    end
  end

  // a promoted message takes the grant offset its heap key stands for, not the row's
  wire [LEN_W-1:0] key_grant = item_length_reg + ~{{(LEN_W - KEY_W) {1'b0}}, item_key_reg};

  // pacing: a window of at least one packet, and a step no larger than the window's whole packets, so that a
  // message whose granted bytes have all arrived is always granted further
  wire window_small = ~|cfg_grant_window[LEN_W-1:`BLN_MTU_LOG2];
  wire [LEN_W-1:0] paced_window = window_small ? MTU_BYTES : cfg_grant_window;
  wire [LEN_W-1:0] window_packets = paced_window & MTU_MASK;
  wire [LEN_W-1:0] paced_step = (cfg_grant_quantum < window_packets) ? cfg_grant_quantum : window_packets;

  reg hit_reg;
  reg [POS_W-1:0] pos_reg;
  reg [LEN_W-1:0] length_reg;
  reg [LEN_W-1:0] grant_reg;
  reg [LEN_W-1:0] entry_received_reg;
  reg [LEN_W-1:0] window_reg;
  reg [LEN_W-1:0] step_reg;

  always @(posedge clk) begin
    if (stage_reg[1]) begin
      window_reg         <= paced_window;
      step_reg           <= paced_step;
      hit_reg            <= |match;
      pos_reg            <= match_pos;
      entry_received_reg <= entry_received;
      length_reg         <= item_data ? entry_length : item_length_reg;
      if (item_data) grant_reg <= entry_grant;
      else if (item_promoted) grant_reg <= key_grant;
      else grant_reg <= item_grant_reg;
    end
  end

  // stage 2: sums
  reg [SUM_W-1:0] window_end_reg;
  reg [SUM_W-1:0] quantum_end_reg;
  reg [KEY_W-1:0] key_now_reg;
  reg [LEN_W-1:0] received_reg;
  reg regrant_reg;

  always @(posedge clk) begin
    if (stage_reg[2]) begin
      window_end_reg <= {1'b0, item_received_reg} + {1'b0, window_reg};
      quantum_end_reg <= {1'b0, grant_reg} + {1'b0, step_reg};
      key_now_reg <= length_reg[KEY_W-1:0] + ~grant_reg[KEY_W-1:0];
      received_reg    <= (hit_reg && (entry_received_reg > item_received_reg)) ?
          entry_received_reg : item_received_reg;
      regrant_reg <= (item_grant_reg != grant_reg);
    end
  end

  // stage 3: target, and the new message against the largest active one
  reg [LEN_W-1:0] target_reg;
  reg target_is_length_reg;
  reg last_key_lt_reg;
  reg last_key_eq_reg;
  reg last_arrival_lt_reg;

  wire reaches_length = ({1'b0, length_reg} <= window_end_reg);

  always @(posedge clk) begin
    if (stage_reg[3]) begin
      target_is_length_reg <= reaches_length;
      target_reg           <= reaches_length ? length_reg : (window_end_reg[LEN_W-1:0] & MTU_MASK);
      last_key_lt_reg      <= key_now_reg < last_key;
      last_key_eq_reg      <= key_now_reg == last_key;
      last_arrival_lt_reg  <= item_arrival_reg < last_arrival;
    end
  end

  // stage 4: grant decision
  wire step_reached = ({1'b0, target_reg} >= quantum_end_reg) || target_is_length_reg;
  wire issue = step_reached && (target_reg > grant_reg);
  wire [KEY_W-1:0] key_target = length_reg[KEY_W-1:0] + ~target_reg[KEY_W-1:0];

  reg issue_reg;
  reg fully_reg;
  reg beats_last_reg;
  reg [LEN_W-1:0] new_grant_reg;
  reg [KEY_W-1:0] new_key_reg;

  always @(posedge clk) begin
    if (stage_reg[4]) begin
      issue_reg      <= issue;
      fully_reg      <= issue && target_is_length_reg;
      beats_last_reg <= last_key_lt_reg || (last_key_eq_reg && last_arrival_lt_reg);
      new_grant_reg  <= issue ? target_reg : grant_reg;
      new_key_reg    <= issue ? key_target : key_now_reg;
    end
  end

  // stage 5: new key against every active entry, and the plan
  wire enter = item_promoted || (item_data && hit_reg) ||
      (item_new && (!active_full || beats_last_reg));

  reg [ENTRIES-1:0] key_lt_reg;
  reg [ENTRIES-1:0] key_eq_reg;
  reg [ENTRIES-1:0] arrival_lt_reg;
  reg plan_remove_reg;
  reg [POS_W-1:0] plan_remove_pos_reg;
  reg plan_insert_reg;
  reg plan_final_reg;
  reg plan_demote_reg;
  reg plan_wait_reg;
  reg plan_extract_reg;
  reg plan_pending_reg;

  always @(posedge clk) begin
    if (stage_reg[5]) begin
      for (index = 0; index < ENTRIES; index = index + 1) begin
        key_lt_reg[index]     <= new_key_reg < active_key[index*KEY_W+:KEY_W];
        key_eq_reg[index]     <= new_key_reg == active_key[index*KEY_W+:KEY_W];
        arrival_lt_reg[index] <= item_arrival_reg < active_arrival[index*ARRIVAL_W+:ARRIVAL_W];
      end
      plan_remove_reg     <= ((item_data || item_done) && hit_reg) || (item_new && enter && active_full);
      plan_remove_pos_reg <= item_new ? ENTRIES[POS_W-1:0] - 1'b1 : pos_reg;
      plan_insert_reg <= enter && !fully_reg;
      plan_final_reg <= enter && fully_reg;
      plan_demote_reg <= item_new && enter && active_full;
      plan_wait_reg <= item_new && !enter;
      plan_extract_reg <= (item_done && hit_reg) || (enter && fully_reg);
      plan_pending_reg <= issue_reg || (item_promoted && regrant_reg);
    end
  end

  // stage 6: apply
  wire apply = stage_reg[STAGES];
  wire carried_pending = item_data && active_pending[plan_remove_pos_reg];

  reg [1:0] heap_op_next;

  always @(*) begin
    if (plan_demote_reg && plan_extract_reg) heap_op_next = HEAP_REPLACE;
    else if (plan_demote_reg || plan_wait_reg) heap_op_next = HEAP_INSERT;
    else if (plan_extract_reg) heap_op_next = HEAP_EXTRACT;
    else heap_op_next = HEAP_NONE;
  end

  // output register
  reg gop_valid_reg;
  reg [GOP_W-1:0] gop_data_reg;
  reg [POS_W-1:0] round_reg;

  function [POS_W-1:0] first_from;
    input [ENTRIES-1:0] requests;
    input [POS_W-1:0] start;
    integer step;
    reg found;
    reg [POS_W-1:0] candidate;
    begin
      first_from = start;
      found = 1'b0;
      for (step = 0; step < ENTRIES; step = step + 1) begin
        candidate = start + step[POS_W-1:0];
        if (!found && requests[candidate]) begin
          first_from = candidate;
          found = 1'b1;
        end
      end
    end
  endfunction

  function [PRIO_W-1:0] rank_priority;
    input [POS_W:0] rank;
    input [PRIO_W-1:0] split;
    begin
      if ({1'b0, rank} < {2'b0, split}) rank_priority = split - rank[PRIO_W-1:0] - 1'b1;
      else rank_priority = {PRIO_W{1'b0}};
    end
  endfunction

  wire out_free = !gop_valid_reg || m_gop_ready;
  wire [POS_W-1:0] pick = first_from(active_pending, round_reg);
  wire pick_read = read_pending_reg;
  wire pick_final = !pick_read && final_valid_reg;
  // an active pending grant waits out the cycle in which the active set moves
  wire pick_active = !pick_read && !pick_final && (|active_pending) && !apply;
  wire load_op = out_free && (pick_read || pick_final || pick_active);

  reg [GOP_W-1:0] op_next;

  always @(*) begin
    op_next = {GOP_W{1'b0}};
    if (pick_read) begin
      op_next[GOP_KIND+:KIND_W] = OP_PROMOTE_READ;
      op_next[GOP_SLOT+:SLOT_W] = read_slot_reg;
      op_next[GOP_ARRIVAL+:ARRIVAL_W] = read_arrival_reg;
    end else if (pick_final) begin
      op_next[GOP_KIND+:KIND_W] = OP_GRANT;
      op_next[GOP_SLOT+:SLOT_W] = final_slot_reg;
      op_next[GOP_ARRIVAL+:ARRIVAL_W] = final_arrival_reg;
      op_next[GOP_GRANT+:LEN_W] = final_grant_reg;
      op_next[GOP_PRIO+:PRIO_W] = rank_priority({(POS_W + 1) {1'b0}}, cfg_prio_split);
    end else begin
      op_next[GOP_KIND+:KIND_W] = OP_GRANT;
      op_next[GOP_SLOT+:SLOT_W] = active_slot[pick*SLOT_W+:SLOT_W];
      op_next[GOP_ARRIVAL+:ARRIVAL_W] = active_arrival[pick*ARRIVAL_W+:ARRIVAL_W];
      op_next[GOP_GRANT+:LEN_W] = active_grant[pick*LEN_W+:LEN_W];
      op_next[GOP_PRIO+:PRIO_W] = rank_priority({1'b0, pick}, cfg_prio_split);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      gop_valid_reg <= 1'b0;
      round_reg     <= {POS_W{1'b0}};
    end else begin
      if (out_free) gop_valid_reg <= load_op;
      if (load_op && pick_active) round_reg <= pick + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (load_op) gop_data_reg <= op_next;
  end

  assign m_gop_valid = gop_valid_reg;
  assign m_gop_data  = gop_data_reg;

  bln_grant_active #(
      .ENTRIES(ENTRIES),
      .POS_W  (POS_W)
  ) u_active (
      .clk              (clk),
      .rst              (rst),
      .update_valid     (apply && (plan_remove_reg || plan_insert_reg)),
      .remove_valid     (plan_remove_reg),
      .remove_pos       (plan_remove_pos_reg),
      .insert_valid     (plan_insert_reg),
      .insert_key_lt    (key_lt_reg),
      .insert_key_eq    (key_eq_reg),
      .insert_arrival_lt(arrival_lt_reg),
      .insert_slot      (item_slot_reg),
      .insert_arrival   (item_arrival_reg),
      .insert_length    (length_reg),
      .insert_received  (received_reg),
      .insert_grant     (new_grant_reg),
      .insert_key       (new_key_reg),
      .insert_pending   (plan_pending_reg || carried_pending),
      .clear_valid      (load_op && pick_active),
      .clear_pos        (pick),
      .valid            (active_valid),
      .pending          (active_pending),
      .slot             (active_slot),
      .arrival          (active_arrival),
      .length           (active_length),
      .received         (active_received),
      .grant            (active_grant),
      .key              (active_key)
  );

  // final grant
  always @(posedge clk) begin
    if (rst) begin
      final_valid_reg <= 1'b0;
    end else if (apply && plan_final_reg) begin
      final_valid_reg <= 1'b1;
    end else if (load_op && pick_final) begin
      final_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (apply && plan_final_reg) begin
      final_slot_reg    <= item_slot_reg;
      final_arrival_reg <= item_arrival_reg;
      final_grant_reg   <= new_grant_reg;
    end
  end

  // heap operation
  always @(posedge clk) begin
    if (apply) begin
      heap_op_reg <= heap_op_next;
      if (plan_demote_reg) begin
        heap_key_reg     <= last_key;
        heap_arrival_reg <= last_arrival;
        heap_slot_reg    <= last_slot;
      end else begin
        heap_key_reg     <= key_now_reg;
        heap_arrival_reg <= item_arrival_reg;
        heap_slot_reg    <= item_slot_reg;
      end
    end else if (take_answer && !s_prom_data[GEV_MATCH]) begin
      heap_op_reg <= HEAP_EXTRACT;
    end
  end

  // promotion read
  always @(posedge clk) begin
    if (rst) begin
      read_pending_reg <= 1'b0;
    end else if (state_reg == ST_RESULT && heap_result_valid && !heap_result_empty) begin
      read_pending_reg <= 1'b1;
    end else if (load_op && pick_read) begin
      read_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (heap_result_valid) begin
      read_slot_reg    <= heap_result_slot;
      read_arrival_reg <= heap_result_arrival;
      read_key_reg     <= heap_result_key;
    end
    if (take_answer) begin
      answer_length_reg   <= s_prom_data[GEV_LENGTH+:LEN_W];
      answer_received_reg <= s_prom_data[GEV_RECEIVED+:LEN_W];
      answer_grant_reg    <= s_prom_data[GEV_GRANT+:LEN_W];
    end
  end

  // sequence of one event
  reg [STATE_W-1:0] state_next;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:   if (take_event) state_next = ST_DECIDE;
      ST_DECIDE: if (apply) state_next = (heap_op_next == HEAP_NONE) ? ST_IDLE : ST_HEAP;
      ST_HEAP: begin
        if (heap_accept) state_next = (heap_op_reg == HEAP_INSERT) ? ST_IDLE : ST_RESULT;
      end
      ST_RESULT: begin
        if (heap_result_valid) state_next = heap_result_empty ? ST_FINAL : ST_READ;
      end
      ST_READ:   if (take_answer) state_next = s_prom_data[GEV_MATCH] ? ST_LAND : ST_HEAP;
      ST_LAND:   if (land) state_next = ST_DECIDE;
      ST_FINAL:  if (!final_valid_reg) state_next = ST_IDLE;
      default:   state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg      <= ST_IDLE;
      event_done_reg <= 1'b0;
    end else begin
      state_reg      <= state_next;
      event_done_reg <= (state_reg != ST_IDLE) && (state_next == ST_IDLE);
    end
  end

  // admission of new scheduled messages
  reg sched_room_reg;

  always @(posedge clk) begin
    if (rst) sched_room_reg <= 1'b0;
    else sched_room_reg <= heap_init_done && (heap_count <= ROOM_LIMIT);
  end

  assign sched_room = sched_room_reg;
  assign init_done = heap_init_done;
  assign busy = (state_reg != ST_IDLE) || (|stage_reg) || gop_valid_reg || final_valid_reg ||
      read_pending_reg || (|active_pending) || heap_busy || !heap_empty;

endmodule
