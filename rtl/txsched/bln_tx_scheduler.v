`include "bln_defs.vh"

module bln_tx_scheduler #(
    parameter LEVELS = 11
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire [   `BLN_EP_ID_W-1:0] cfg_local_id,
    input  wire [     `BLN_INC_W-1:0] cfg_incarnation,
    input  wire [ `BLN_MSG_LEN_W-1:0] cfg_unsched_bytes,
    input  wire [                2:0] cfg_prio_split,
    input  wire [           7*21-1:0] cfg_cutoff,
    input  wire [                3:0] cfg_data_gap,
    input  wire                       s_creq_valid,
    output wire                       s_creq_ready,
    input  wire [    `BLN_CREQ_W-1:0] s_creq_data,
    output wire [     `BLN_HDR_W-1:0] m_axis_tx_hdr_tdata,
    output wire [`BLN_TX_TUSER_W-1:0] m_axis_tx_hdr_tuser,
    output wire                       m_axis_tx_hdr_tvalid,
    input  wire                       m_axis_tx_hdr_tready,
    output wire [     `BLN_TXD_W-1:0] m_axis_tx_desc_tdata,
    output wire                       m_axis_tx_desc_tvalid,
    input  wire                       m_axis_tx_desc_tready,
    input  wire                       s_note_valid,
    output wire                       s_note_ready,
    input  wire [    `BLN_NOTE_W-1:0] s_note_data,
    output wire                       m_sop_valid,
    input  wire                       m_sop_ready,
    output wire [    `BLN_NOTE_W-1:0] m_sop_data,
    input  wire                       s_sres_valid,
    output wire                       s_sres_ready,
    input  wire [    `BLN_SRES_W-1:0] s_sres_data,
    input  wire                       s_rtx_valid,
    output wire                       s_rtx_ready,
    input  wire [    `BLN_SRES_W-1:0] s_rtx_data,
    output wire [    `BLN_LEFT_W-1:0] tx_left,
    output wire                       heap_room,
    output wire                       init_done,
    output wire                       busy,
    output wire                       ev_tx_header,
    output wire                       ev_retransmitted
);

  localparam SLOT_W = `BLN_SLOT_W;
  localparam KEY_W = `BLN_KEY_W;
  localparam ARR_W = `BLN_ARRIVAL_W;
  localparam ITEM_W = SLOT_W + KEY_W + ARR_W;
  localparam HALF_W = ARR_W / 2;
  localparam ENTRIES_W = LEVELS + 1;
  localparam [ENTRIES_W-1:0] CAPACITY = (1 << LEVELS) - 1;
  localparam [ENTRIES_W-1:0] ROOM_MARGIN = 64;
  localparam OUT_W = 6;
  localparam HIGH_W = KEY_W - `BLN_MTU_LOG2;

  localparam [1:0] HEAP_INSERT = 2'd1;
  localparam [1:0] HEAP_EXTRACT = 2'd2;
  localparam [1:0] HEAP_REPLACE = 2'd3;

  localparam RES_VOID = 0;
  localparam RES_MORE = 1;

  // item fields, the same layout as a notification and a send operation
  localparam SLOT_LSB = 0;
  localparam KEY_LSB = 10;
  localparam ARRIVAL_LSB = 30;

  reg hold_valid_reg;
  reg [ITEM_W-1:0] hold_reg;
  reg cur_valid_reg;
  reg cur_wait_reg;
  reg beaten_reg;
  reg spent_reg;
  reg [ITEM_W-1:0] cur_reg;
  reg [2:0] ahead_valid_reg;
  reg [2:0] ahead_stale_reg;
  reg [1:0] pending_stale_reg;
  reg [ITEM_W-1:0] ahead0_reg;
  reg [ITEM_W-1:0] ahead1_reg;
  reg [ITEM_W-1:0] ahead2_reg;
  reg [1:0] outstanding_reg;
  reg [ENTRIES_W-1:0] entries_reg;
  reg [OUT_W-1:0] sends_out_reg;
  reg [3:0] stall_reg;

  reg compare_ok_reg;
  reg key_less_reg;
  reg key_equal_reg;
  reg high_less_reg;
  reg high_equal_reg;
  reg low_less_reg;

  wire heap_ready;
  wire heap_result_valid;
  wire heap_result_empty;
  wire [KEY_W-1:0] heap_result_key;
  wire [ARR_W-1:0] heap_result_arrival;
  wire [SLOT_W-1:0] heap_result_slot;
  wire [LEVELS:0] heap_count;
  wire heap_empty;
  wire heap_full;
  wire heap_busy;
  wire heap_init_done;
  wire format_busy;
  wire sop_free;

  // Notifications and control requests wait in two-entry queues, so the readies at these ports
  // are flops and no port path runs through the scheduling decision or the header arbiter.
  wire note_in_valid;
  wire note_in_ready;
  wire [ITEM_W-1:0] note_in_data;
  wire creq_in_valid;
  wire creq_in_ready;
  wire [`BLN_CREQ_W-1:0] creq_in_data;

  /* verilator lint_off PINCONNECTEMPTY */
  bln_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(2)
  ) u_note_in (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_note_valid),
      .s_ready(s_note_ready),
      .s_data (s_note_data),
      .m_valid(note_in_valid),
      .m_ready(note_in_ready),
      .m_data (note_in_data),
      .count  ()
  );

  bln_fifo #(
      .WIDTH(`BLN_CREQ_W),
      .DEPTH(2)
  ) u_creq_in (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_creq_valid),
      .s_ready(s_creq_ready),
      .s_data (s_creq_data),
      .m_valid(creq_in_valid),
      .m_ready(creq_in_ready),
      .m_data (creq_in_data),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A PROBE carries the priority of its message's unscheduled DATA, filled in here from the
  // message length and the cutoffs. The stage also keeps the compare off the arbiter's path.
  localparam LEN_W = `BLN_MSG_LEN_W;
  localparam CUTOFFS = 7;

  reg control_valid_reg;
  reg [`BLN_CREQ_W-1:0] control_reg;
  wire control_ready;
  wire control_free = !control_valid_reg || control_ready;
  wire [31:0] creq_msg_len = creq_in_data[`BLN_CREQ_MSG_LEN];

  reg [CUTOFFS-1:0] probe_above;
  wire [2:0] probe_prio;
  integer cutoff_index;

  always @(*) begin
    for (cutoff_index = 0; cutoff_index < CUTOFFS; cutoff_index = cutoff_index + 1) begin
      probe_above[cutoff_index] = creq_msg_len[LEN_W-1:0] > cfg_cutoff[cutoff_index*LEN_W+:LEN_W];
    end
  end

  bln_unscheduled_prio u_probe_prio (
      .above         (probe_above),
      .cfg_prio_split(cfg_prio_split),
      .prio          (probe_prio)
  );

  assign creq_in_ready = control_free;

  always @(posedge clk) begin
    if (rst) control_valid_reg <= 1'b0;
    else if (control_free && (creq_in_valid || control_valid_reg)) control_valid_reg <= creq_in_valid;
  end

  always @(posedge clk) begin
    if (creq_in_valid && control_free) begin
      control_reg <= creq_in_data;
      if (creq_in_data[`BLN_CREQ_FLAG_PROBE]) begin
        control_reg[`BLN_CREQ_GRANT_PRIO] <= probe_prio;
      end
      // a PROBE in line travels with its message's unscheduled packets and cannot pass them
      if (creq_in_data[`BLN_CREQ_FLAG_IN_LINE]) begin
        control_reg[`BLN_CREQ_PRIO] <= probe_prio;
      end
    end
  end

  wire [KEY_W-1:0] cur_key = cur_reg[KEY_LSB+:KEY_W];
  wire [KEY_W-1:0] hold_key = hold_reg[KEY_LSB+:KEY_W];
  wire [ARR_W-1:0] cur_arrival = cur_reg[ARRIVAL_LSB+:ARR_W];
  wire [ARR_W-1:0] hold_arrival = hold_reg[ARRIVAL_LSB+:ARR_W];
  wire [ITEM_W-1:0] result_item = {heap_result_arrival, heap_result_key, heap_result_slot};

  // the held notification beats the current message, from last cycle's split compare
  wire hold_less = key_less_reg || (key_equal_reg && (high_less_reg ||
      (high_equal_reg && low_less_reg)));


  function [1:0] ones;
    input [2:0] bits;
    ones = {1'b0, bits[0]} + {1'b0, bits[1]} + {1'b0, bits[2]};
  endfunction

  // current message
  wire sres_fire = s_sres_valid && s_sres_ready;
  wire wait_done = cur_wait_reg && sres_fire && (sends_out_reg == {{(OUT_W - 1) {1'b0}}, 1'b1});
  wire wait_stop = s_sres_data[RES_VOID] || !s_sres_data[RES_MORE];
  wire result_take = heap_result_valid && !heap_result_empty;

  // a free current place takes the oldest extracted item, or a result in its arrival cycle
  wire base_valid = wait_done ? !wait_stop : cur_valid_reg;
  wire base_wait = !wait_done && cur_wait_reg;
  wire from_ahead = !base_valid && ahead_valid_reg[0];
  wire from_result = !base_valid && !ahead_valid_reg[0] && result_take;
  wire in_valid = base_valid || from_ahead || from_result;
  wire in_wait = base_valid && base_wait;
  wire [ITEM_W-1:0] in_item = base_valid ? cur_reg : from_ahead ? ahead0_reg : result_item;
  wire in_last = ~|in_item[KEY_LSB+`BLN_MTU_LOG2+:HIGH_W];
  wire hold_last = ~|hold_reg[KEY_LSB+`BLN_MTU_LOG2+:HIGH_W];
  wire [KEY_W-1:0] in_key_next = in_item[KEY_LSB+:KEY_W] - `BLN_MTU;

  wire compare_valid = hold_valid_reg && compare_ok_reg && base_valid;
  wire hold_not_less = compare_valid && !hold_less;
  wire want_preempt = compare_valid && hold_less && !base_wait;

  // extracted-ahead queue
  wire result_append = result_take && !from_result;
  wire [1:0] ahead_count = ones(ahead_valid_reg);
  wire [1:0] ahead_after = ahead_count - {1'b0, from_ahead} + {1'b0, result_append};
  wire [1:0] outstanding_after = outstanding_reg - {1'b0, heap_result_valid};
  wire [2:0] ahead_total = {1'b0, ahead_after} + {1'b0, outstanding_after};
  wire prefetch_room = (ahead_total < 3'd2);
  wire front_room = (ahead_total < 3'd3);
  wire heap_has = (entries_reg != {ENTRIES_W{1'b0}});
  wire heap_room_left = (entries_reg != CAPACITY);

  // A current message that may be larger than something in the heap goes back through the heap
  // before its next packet, and the items taken ahead go back before it, so that the replace
  // returns the smallest of all. One packet is allowed first where a yield would cost progress or
  // throughput: the last packet of a stale item from the queue, and one packet of a result taken
  // straight from the heap.
  wire promote_stale = from_ahead && ahead_stale_reg[0] && !in_last;
  wire yield_due = beaten_reg && spent_reg && base_valid && !base_wait && !want_preempt &&
      heap_room_left;
  wire want_yield = yield_due && !ahead_valid_reg[0] && (outstanding_reg == 2'd0);
  wire send_issue = in_valid && !in_wait && sop_free && !want_preempt && !yield_due &&
      !promote_stale;
  wire cur_free_after = !in_valid || (send_issue && in_last);
  wire finishing = cur_free_after || (in_valid && !in_wait && in_last);

  // a send path blocked for a while, not the single cycles that ACKs from peers cause
  localparam [3:0] STALL_CYCLES = 4'd8;
  wire stalled = (stall_reg == STALL_CYCLES);

  // decisions
  reg direct_take;
  reg preempt_front;
  reg heap_op_valid;
  reg [1:0] heap_op_code;
  reg heap_op_cur;
  reg give_back;
  reg yielding;

  always @(*) begin
    direct_take   = 1'b0;
    preempt_front = 1'b0;
    heap_op_valid = 1'b0;
    heap_op_code  = HEAP_INSERT;
    heap_op_cur   = 1'b0;
    give_back     = 1'b0;
    yielding      = 1'b0;

    // The preempted message goes in front of items extracted before it, and otherwise into the
    // heap, so that results extracted later are ordered with it. One that may be larger than
    // something in the heap goes back into the heap.
    if (want_preempt) begin
      if ((ahead_total != 3'd0) && front_room && !beaten_reg) begin
        preempt_front = 1'b1;
      end else if (heap_room_left) begin
        heap_op_valid = 1'b1;
        heap_op_cur   = 1'b1;
      end else if (front_room) begin
        preempt_front = 1'b1;
      end
    end else if (want_yield) begin
      heap_op_valid = 1'b1;
      heap_op_code  = HEAP_REPLACE;
      heap_op_cur   = 1'b1;
      yielding      = 1'b1;
    end else if (yield_due) begin
      heap_op_valid = ahead_valid_reg[0];
      give_back     = 1'b1;
    end else if (hold_valid_reg && finishing) begin
      if (cur_free_after && (ahead_after == 2'd0) && (outstanding_after == 2'd0) && !heap_has) begin
        direct_take = 1'b1;
      end else if (prefetch_room && sop_free) begin
        heap_op_valid = 1'b1;
        heap_op_code  = HEAP_REPLACE;
      end else if (stalled && heap_room_left) begin
        heap_op_valid = 1'b1;
      end
    end else if (hold_valid_reg && compare_valid && heap_room_left) begin
      heap_op_valid = 1'b1;
    end else if (!hold_valid_reg && finishing && heap_has && prefetch_room && sop_free) begin
      heap_op_valid = 1'b1;
      heap_op_code  = HEAP_EXTRACT;
    end else if (!hold_valid_reg && stalled && base_valid && ahead_valid_reg[0] &&
                 heap_room_left) begin
      heap_op_valid = 1'b1;
      give_back     = 1'b1;
    end
  end

  // the op is offered only in a cycle where the heap takes it, so it never has to be held
  wire heap_op_fire = heap_op_valid && heap_ready;
  // while sends are stalled, items extracted ahead go back to the heap, so that messages
  // arriving meanwhile are ordered with them
  wire give_back_fire = heap_op_fire && give_back;
  wire [ITEM_W-1:0] ahead_last = ahead_valid_reg[2] ? ahead2_reg : ahead_valid_reg[1] ? ahead1_reg :
      ahead0_reg;
  wire [ITEM_W-1:0] heap_op_item = heap_op_cur ? cur_reg : give_back ? ahead_last : hold_reg;
  wire yield_fire = heap_op_fire && yielding;
  wire swap = preempt_front || (heap_op_fire && heap_op_cur && !yielding);
  wire hold_used = direct_take || swap ||
      (heap_op_fire && !heap_op_cur && !give_back && (heap_op_code != HEAP_EXTRACT));
  wire hold_load = note_in_valid && note_in_ready;
  wire result_op = heap_op_fire && (heap_op_code != HEAP_INSERT);

  // Every insertion may put a smaller item into the heap than those extracted before it, which
  // are then marked stale. A notification compared as not smaller leaves the current one clean.
  wire insert_fire = heap_op_fire && (heap_op_code != HEAP_EXTRACT);
  wire cur_mark = insert_fire && !heap_op_cur && !give_back && !hold_not_less;
  wire result_stale = pending_stale_reg[0];
  wire in_stale = base_valid ? beaten_reg : from_ahead ? ahead_stale_reg[0] : result_stale;

  // outstanding results after this cycle, the new result starts clean
  wire [1:0] pending_kept = {outstanding_after == 2'd2, outstanding_after != 2'd0};
  wire [1:0] pending_shift = heap_result_valid ? {1'b0, pending_stale_reg[1]} : pending_stale_reg;
  wire [1:0] pending_stale_next = (pending_shift | {2{insert_fire}}) & pending_kept;

  assign note_in_ready = !hold_valid_reg || hold_used;

  // queue after the head is taken, the preempted message goes in front, and a result at the back
  reg [2:0] queue_valid;
  reg [2:0] queue_stale;
  reg [ITEM_W-1:0] queue0;
  reg [ITEM_W-1:0] queue1;
  reg [ITEM_W-1:0] queue2;

  always @(*) begin
    queue_valid = ahead_valid_reg;
    queue_stale = ahead_stale_reg;
    queue0 = ahead0_reg;
    queue1 = ahead1_reg;
    queue2 = ahead2_reg;
    if (give_back_fire) queue_valid = {1'b0, ahead_valid_reg[2:1]} & ahead_valid_reg;
    if (from_ahead) begin
      queue_valid = {1'b0, ahead_valid_reg[2:1]};
      queue_stale = {1'b0, ahead_stale_reg[2:1]};
      queue0 = ahead1_reg;
      queue1 = ahead2_reg;
    end
    if (preempt_front) begin
      queue_valid = {queue_valid[1:0], 1'b1};
      queue_stale = {queue_stale[1:0], beaten_reg};
      queue2 = queue1;
      queue1 = queue0;
      queue0 = cur_reg;
    end
    if (result_append) begin
      if (!queue_valid[0]) begin
        queue_valid[0] = 1'b1;
        queue_stale[0] = result_stale;
        queue0 = result_item;
      end else if (!queue_valid[1]) begin
        queue_valid[1] = 1'b1;
        queue_stale[1] = result_stale;
        queue1 = result_item;
      end else begin
        queue_valid[2] = 1'b1;
        queue_stale[2] = result_stale;
        queue2 = result_item;
      end
    end
    queue_stale = (queue_stale | {3{insert_fire}}) & queue_valid;
  end

  // state
  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg    <= 1'b0;
      cur_valid_reg     <= 1'b0;
      cur_wait_reg      <= 1'b0;
      beaten_reg        <= 1'b0;
      spent_reg         <= 1'b0;
      ahead_valid_reg   <= 3'b000;
      ahead_stale_reg   <= 3'b000;
      pending_stale_reg <= 2'b00;
      outstanding_reg   <= 2'd0;
      entries_reg       <= {ENTRIES_W{1'b0}};
      sends_out_reg     <= {OUT_W{1'b0}};
      stall_reg         <= 4'd0;
      compare_ok_reg    <= 1'b0;
    end else begin
      if (sop_free) stall_reg <= 4'd0;
      else if (!stalled) stall_reg <= stall_reg + 1'b1;

      if (hold_load) hold_valid_reg <= 1'b1;
      else if (hold_used) hold_valid_reg <= 1'b0;

      // the current message's stale bit, and whether it has used its one packet
      if (direct_take || yield_fire || (send_issue && in_last)) beaten_reg <= 1'b0;
      else if (!swap) beaten_reg <= in_valid && (in_stale || cur_mark);

      // a notification that preempts a stale message takes over its stale bit, and only a last
      // packet is allowed
      if (swap) spent_reg <= beaten_reg && !hold_last;
      else if (direct_take || yield_fire) spent_reg <= 1'b0;
      else if (send_issue || from_ahead) spent_reg <= !in_last;
      else if (!base_valid) spent_reg <= 1'b0;

      ahead_valid_reg   <= queue_valid;
      ahead_stale_reg   <= queue_stale;
      pending_stale_reg <= pending_stale_next;
      outstanding_reg   <= outstanding_after + {1'b0, result_op};

      if (heap_op_fire && (heap_op_code == HEAP_INSERT)) entries_reg <= entries_reg + 1'b1;
      else if (heap_op_fire && (heap_op_code == HEAP_EXTRACT)) entries_reg <= entries_reg - 1'b1;
      else if (heap_result_valid && heap_result_empty) entries_reg <= {ENTRIES_W{1'b0}};

      if (send_issue && !sres_fire) sends_out_reg <= sends_out_reg + 1'b1;
      else if (sres_fire && !send_issue) sends_out_reg <= sends_out_reg - 1'b1;

      if (direct_take || swap) begin
        cur_valid_reg <= 1'b1;
        cur_wait_reg  <= 1'b0;
      end else if (yield_fire) begin
        cur_valid_reg <= 1'b0;
        cur_wait_reg  <= 1'b0;
      end else if (send_issue) begin
        cur_valid_reg <= !in_last;
        cur_wait_reg  <= !in_last;
      end else begin
        cur_valid_reg <= in_valid;
        cur_wait_reg  <= in_wait;
      end

      compare_ok_reg <= hold_valid_reg && base_valid && !hold_load && !hold_used &&
          !send_issue && !from_ahead && !from_result;
    end
  end

  always @(posedge clk) begin
    if (hold_load) hold_reg <= note_in_data;

    if (direct_take || swap) cur_reg <= hold_reg;
    else if (send_issue)
      cur_reg <= {in_item[ITEM_W-1:KEY_LSB+KEY_W], in_key_next, in_item[KEY_LSB-1:0]};
    else if (in_valid) cur_reg <= in_item;

    if (from_ahead || preempt_front || result_append || give_back_fire) begin
      ahead0_reg <= queue0;
      ahead1_reg <= queue1;
      ahead2_reg <= queue2;
    end

    // split compare: key, high and low arrival halves side by side
    if (hold_valid_reg && cur_valid_reg) begin
      key_less_reg   <= hold_key < cur_key;
      key_equal_reg  <= hold_key == cur_key;
      high_less_reg  <= hold_arrival[ARR_W-1:HALF_W] < cur_arrival[ARR_W-1:HALF_W];
      high_equal_reg <= hold_arrival[ARR_W-1:HALF_W] == cur_arrival[ARR_W-1:HALF_W];
      low_less_reg   <= hold_arrival[HALF_W-1:0] < cur_arrival[HALF_W-1:0];
    end
  end

  assign heap_room = (entries_reg + ROOM_MARGIN) < CAPACITY;

  // send operations, registered both ways
  bln_skid_buffer #(
      .WIDTH(ITEM_W)
  ) u_sop_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(send_issue),
      .s_ready(sop_free),
      .s_data (in_item),
      .m_valid(m_sop_valid),
      .m_ready(m_sop_ready),
      .m_data (m_sop_data)
  );

  // heap
  bln_srpt_heap #(
      .LEVELS(LEVELS),
      .SLOT_W(SLOT_W)
  ) u_heap (
      .clk          (clk),
      .rst          (rst),
      .s_op_valid   (heap_op_fire),
      .s_op_ready   (heap_ready),
      .s_op_code    (heap_op_code),
      .s_op_key     (heap_op_item[KEY_LSB+:KEY_W]),
      .s_op_arrival (heap_op_item[ARRIVAL_LSB+:ARR_W]),
      .s_op_slot    (heap_op_item[SLOT_LSB+:SLOT_W]),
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

  bln_tx_format u_format (
      .clk                  (clk),
      .rst                  (rst),
      .cfg_local_id         (cfg_local_id),
      .cfg_incarnation      (cfg_incarnation),
      .cfg_prio_split       (cfg_prio_split),
      .cfg_cutoff           (cfg_cutoff),
      .cfg_data_gap         (cfg_data_gap),
      .s_sres_valid         (s_sres_valid),
      .s_sres_ready         (s_sres_ready),
      .s_sres_data          (s_sres_data),
      .s_rtx_valid          (s_rtx_valid),
      .s_rtx_ready          (s_rtx_ready),
      .s_rtx_data           (s_rtx_data),
      .s_creq_valid         (control_valid_reg),
      .s_creq_ready         (control_ready),
      .s_creq_data          (control_reg),
      .m_axis_tx_hdr_tdata  (m_axis_tx_hdr_tdata),
      .m_axis_tx_hdr_tuser  (m_axis_tx_hdr_tuser),
      .m_axis_tx_hdr_tvalid (m_axis_tx_hdr_tvalid),
      .m_axis_tx_hdr_tready (m_axis_tx_hdr_tready),
      .m_axis_tx_desc_tdata (m_axis_tx_desc_tdata),
      .m_axis_tx_desc_tvalid(m_axis_tx_desc_tvalid),
      .m_axis_tx_desc_tready(m_axis_tx_desc_tready),
      .tx_left              (tx_left),
      .busy                 (format_busy),
      .ev_tx_header         (ev_tx_header),
      .ev_retransmitted     (ev_retransmitted)
  );

  // the heap's init flag reaches the port through a flop
  reg init_done_reg;

  always @(posedge clk) begin
    if (rst) init_done_reg <= 1'b0;
    else init_done_reg <= heap_init_done;
  end

  assign init_done = init_done_reg;

  // the outbound table marks scheduled packets, and admission keeps its own count of places
  wire unused_bits = &{1'b0, cfg_unsched_bytes, heap_count, heap_empty, heap_full,
                       creq_msg_len[31:LEN_W]};
  assign busy = note_in_valid || creq_in_valid || control_valid_reg || hold_valid_reg ||
      cur_valid_reg ||
      (|ahead_valid_reg) ||
      (outstanding_reg != 2'd0) || m_sop_valid ||
      (entries_reg != {ENTRIES_W{1'b0}}) || (sends_out_reg != {OUT_W{1'b0}}) || heap_busy ||
      format_busy;

endmodule
