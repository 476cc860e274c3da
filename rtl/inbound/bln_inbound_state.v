`include "bln_defs.vh"

module bln_inbound_state #(
    parameter GEV_W = 108,
    parameter GOP_W = 68
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire [`BLN_MSG_LEN_W-1:0] cfg_unsched_bytes,
    input  wire [   `BLN_TIME_W-1:0] cfg_resend_timeout,
    input  wire [               7:0] cfg_resend_rounds,
    input  wire [   `BLN_TIME_W-1:0] cfg_tombstone,
    input  wire [   `BLN_TIME_W-1:0] now,
    input  wire [               7:0] drained,
    input  wire                      s_iop_valid,
    output wire                      s_iop_ready,
    input  wire [    `BLN_IOP_W-1:0] s_iop_data,
    input  wire                      s_gop_valid,
    output wire                      s_gop_ready,
    input  wire [         GOP_W-1:0] s_gop_data,
    output wire                      m_gev_valid,
    input  wire                      m_gev_ready,
    output wire [         GEV_W-1:0] m_gev_data,
    output wire                      m_prom_valid,
    input  wire                      m_prom_ready,
    output wire [         GEV_W-1:0] m_prom_data,
    output wire                      m_rel_valid,
    input  wire                      m_rel_ready,
    output wire [    `BLN_REL_W-1:0] m_rel_data,
    output wire                      m_creq_valid,
    input  wire                      m_creq_ready,
    output wire [   `BLN_CREQ_W-1:0] m_creq_data,
    output wire                      m_rxd_valid,
    input  wire                      m_rxd_ready,
    output wire [    `BLN_RXD_W-1:0] m_rxd_data,
    output wire                      m_cpl_valid,
    input  wire                      m_cpl_ready,
    output wire [    `BLN_CPL_W-1:0] m_cpl_data,
    output wire                      m_tarm_valid,
    input  wire                      m_tarm_ready,
    output wire [   `BLN_SLOT_W-1:0] m_tarm_slot,
    output wire [   `BLN_TIME_W-1:0] m_tarm_deadline,
    input  wire                      s_texp_valid,
    output wire                      s_texp_ready,
    input  wire [   `BLN_SLOT_W-1:0] s_texp_slot,
    // expiries are checked against now, which is never behind the bucket time
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `BLN_TIME_W-1:0] s_texp_time,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                      init_done,
    output wire                      busy,
    output wire                      ev_data_dropped,
    output wire                      ev_ctrl_dropped,
    output wire                      ev_busy_sent
);

  localparam SLOTS = `BLN_N_SLOTS;
  localparam SLOT_W = `BLN_SLOT_W;
  localparam LEN_W = `BLN_MSG_LEN_W;
  localparam BITMAP_W = `BLN_PKTS_PER_MSG;
  localparam INDEX_W = `BLN_PKT_IDX_W;
  localparam HANDLE_W = `BLN_SLOT_W + `BLN_GEN_W;
  localparam KIND_W = 4;
  localparam STATE_W = 2;
  localparam ROUNDS_W = 8;
  localparam ARRIVAL_W = `BLN_ARRIVAL_W;
  localparam PRIO_W = `BLN_PRIO_W;
  localparam TIME_W = `BLN_TIME_W;
  localparam CURSOR_W = `BLN_PKT_IDX_W + 1;
  localparam SCAN_ID_W = 8;
  localparam SCAN_W = SLOT_W + CURSOR_W + SCAN_ID_W;
  localparam [TIME_W-1:0] DRAIN_TICKS = `BLN_DRAIN_TICKS;
  localparam [TIME_W-1:0] DEFER_LIMIT = 16'h8000;

  // operations of the grant scheduler share the pipeline with the classifier's
  localparam [KIND_W-1:0] KIND_GRANT = 4'd7;
  localparam [KIND_W-1:0] KIND_PROMOTE = 4'd8;

  // timer expiries, and the record of where a RESEND pass ended
  localparam [KIND_W-1:0] KIND_TIMER = 4'd9;
  localparam [KIND_W-1:0] KIND_SCAN = 4'd10;

  // grant scheduler words
  localparam EVENT_KIND_W = 2;
  localparam GEV_KIND = 0;
  localparam GEV_SLOT = GEV_KIND + EVENT_KIND_W;
  localparam GEV_ARRIVAL = GEV_SLOT + SLOT_W;
  localparam GEV_LENGTH = GEV_ARRIVAL + ARRIVAL_W;
  localparam GEV_RECEIVED = GEV_LENGTH + LEN_W;
  localparam GEV_GRANT = GEV_RECEIVED + LEN_W;
  localparam GEV_MATCH = GEV_GRANT + LEN_W;

  localparam [EVENT_KIND_W-1:0] EV_PROMOTED = 2'd0;
  localparam [EVENT_KIND_W-1:0] EV_NEW = 2'd1;
  localparam [EVENT_KIND_W-1:0] EV_DATA = 2'd2;
  localparam [EVENT_KIND_W-1:0] EV_DONE = 2'd3;

  localparam GOP_KIND = 0;
  localparam GOP_SLOT = GOP_KIND + EVENT_KIND_W;
  localparam GOP_ARRIVAL = GOP_SLOT + SLOT_W;
  localparam GOP_GRANT = GOP_ARRIVAL + ARRIVAL_W;
  localparam GOP_PRIO = GOP_GRANT + LEN_W;

  // row states, idle is the zero that init clears every row to
  localparam [STATE_W-1:0] STATE_ACTIVE = 2'd1;
  localparam [STATE_W-1:0] STATE_DONE = 2'd2;
  localparam [STATE_W-1:0] STATE_TOMBSTONE = 2'd3;

  // row layout
  localparam ROW_STATE = 0;
  localparam ROW_SRC_ID = ROW_STATE + STATE_W;
  localparam ROW_SRC_INC = ROW_SRC_ID + `BLN_EP_ID_W;
  localparam ROW_MSN = ROW_SRC_INC + `BLN_INC_W;
  localparam ROW_HANDLE = ROW_MSN + `BLN_MSN_W;
  localparam ROW_MSG_LEN = ROW_HANDLE + HANDLE_W;
  localparam ROW_LOC = ROW_MSG_LEN + LEN_W;
  localparam ROW_RECEIVED = ROW_LOC + `BLN_LOC_W;
  localparam ROW_GRANT = ROW_RECEIVED + LEN_W;
  localparam ROW_GRANT_PRIO = ROW_GRANT + LEN_W;
  localparam ROW_DEADLINE = ROW_GRANT_PRIO + `BLN_PRIO_W;
  localparam ROW_ROUNDS = ROW_DEADLINE + `BLN_TIME_W;
  localparam ROW_ARRIVAL = ROW_ROUNDS + ROUNDS_W;
  localparam ROW_SCHEDULED = ROW_ARRIVAL + ARRIVAL_W;
  localparam ROW_ARMED = ROW_SCHEDULED + 1;
  localparam ROW_SCAN_ID = ROW_ARMED + 1;
  localparam ROW_CURSOR = ROW_SCAN_ID + SCAN_ID_W;
  localparam ROW_PRIO = ROW_CURSOR + CURSOR_W;
  localparam ROW_DEFERRED = ROW_PRIO + PRIO_W;
  localparam ROW_DEFER_START = ROW_DEFERRED + 1;
  localparam ROW_W = ROW_DEFER_START + TIME_W;

  // op fields carried past the write stage
  localparam INFO_KIND = 0;
  localparam INFO_SLOT = INFO_KIND + KIND_W;
  localparam INFO_PKT_HANDLE = INFO_SLOT + SLOT_W;
  localparam INFO_OFFSET = INFO_PKT_HANDLE + `BLN_PKT_HANDLE_W;
  localparam INFO_PAYLOAD = INFO_OFFSET + LEN_W;
  localparam INFO_PKT_SRC_ID = INFO_PAYLOAD + `BLN_PAYLOAD_LEN_W;
  localparam INFO_PKT_SRC_INC = INFO_PKT_SRC_ID + `BLN_EP_ID_W;
  localparam INFO_PKT_MSN = INFO_PKT_SRC_INC + `BLN_INC_W;
  localparam INFO_HANDLE = INFO_PKT_MSN + `BLN_MSN_W;
  localparam INFO_SRC_ID = INFO_HANDLE + HANDLE_W;
  localparam INFO_SRC_INC = INFO_SRC_ID + `BLN_EP_ID_W;
  localparam INFO_MSN = INFO_SRC_INC + `BLN_INC_W;
  localparam INFO_MSG_LEN = INFO_MSN + `BLN_MSN_W;
  localparam INFO_LOC = INFO_MSG_LEN + LEN_W;
  localparam INFO_GRANT = INFO_LOC + `BLN_LOC_W;
  localparam INFO_GRANT_PRIO = INFO_GRANT + LEN_W;
  localparam INFO_VERDICT = INFO_GRANT_PRIO + `BLN_PRIO_W;
  localparam INFO_STORE = INFO_VERDICT + 1;
  localparam INFO_END = INFO_STORE + 1;
  localparam INFO_STATUS = INFO_END + 1;
  localparam INFO_RELEASE = INFO_STATUS + 4;
  localparam INFO_ACK = INFO_RELEASE + 1;
  localparam INFO_ACK_ABORTED = INFO_ACK + 1;
  localparam INFO_REGRANT = INFO_ACK_ABORTED + 1;
  localparam INFO_WAITING = INFO_REGRANT + 1;
  localparam INFO_GRANT_SEND = INFO_WAITING + 1;
  localparam INFO_SCAN_ID = INFO_GRANT_SEND + 1;
  localparam INFO_URGENT = INFO_SCAN_ID + SCAN_ID_W;
  localparam INFO_HELD = INFO_URGENT + 1;
  localparam INFO_HELD_RXD = INFO_HELD + 1;
  localparam INFO_HELD_CREQ = INFO_HELD_RXD + 1;
  localparam INFO_HELD_EVENT = INFO_HELD_CREQ + 1;
  localparam INFO_W = INFO_HELD_EVENT + 1;

  localparam [2:0] CONTROL_PRIO = 3'd7;
  localparam [LEN_W-1:0] MTU_BYTES = 1 << `BLN_MTU_LOG2;

  // init: clear every row state
  reg init_done_reg;
  reg [SLOT_W-1:0] init_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_done_reg <= 1'b0;
      init_slot_reg <= {SLOT_W{1'b0}};
    end else if (!init_done_reg) begin
      init_slot_reg <= init_slot_reg + 1'b1;
      if (&init_slot_reg) init_done_reg <= 1'b1;
    end
  end

  assign init_done = init_done_reg;

  // admission: classifier first, the grant scheduler and the timer each get every fourth place while
  // they wait
  wire room;
  wire room_grant;
  wire room_promote;
  wire room_expiry;
  wire room_rxd;
  wire room_creq;
  wire room_event;
  wire room_completion;
  wire iop_free;
  wire gop_free;
  wire timer_free;
  wire scan_valid;
  wire scan_take;
  wire [SCAN_W-1:0] scan_data;
  wire admit;
  wire [`BLN_IOP_W-1:0] in_op;

  bln_inbound_admit #(
      .GOP_W (GOP_W),
      .SCAN_W(SCAN_W)
  ) u_admit (
      .clk         (clk),
      .rst         (rst),
      .iop_free    (iop_free),
      .gop_free    (gop_free),
      .timer_free  (timer_free),
      .room        (room),
      .room_grant  (room_grant),
      .room_promote(room_promote),
      .room_expiry (room_expiry),
      .s_iop_valid (s_iop_valid),
      .s_iop_ready (s_iop_ready),
      .s_iop_data  (s_iop_data),
      .s_gop_valid (s_gop_valid),
      .s_gop_ready (s_gop_ready),
      .s_gop_data  (s_gop_data),
      .s_texp_valid(s_texp_valid),
      .s_texp_ready(s_texp_ready),
      .s_texp_slot (s_texp_slot),
      .s_scan_valid(scan_valid),
      .s_scan_ready(scan_take),
      .s_scan_data (scan_data),
      .admit       (admit),
      .admit_op    (in_op)
  );

  wire [KIND_W-1:0] in_kind = in_op[`BLN_IOP_KIND];
  wire [SLOT_W-1:0] in_slot = in_op[`BLN_IOP_SLOT];
  wire in_new = (in_kind == `BLN_IOP_NEW);
  wire in_bitmap = (in_kind == `BLN_IOP_DATA) || (in_kind == `BLN_IOP_PROBE) || (in_kind == KIND_TIMER);

  // stage registers
  reg s1_valid_reg;
  reg s2_valid_reg;
  reg [`BLN_IOP_W-1:0] s1_op_reg;
  // the op word is kept whole although the row supplies location, incarnation and length from here on
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`BLN_IOP_W-1:0] s2_op_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg s1_forward_reg;
  reg s1_held_reg;
  reg s1_held_rxd_reg;
  reg s1_held_creq_reg;
  reg s1_held_event_reg;
  reg s2_held_reg;
  reg s2_held_rxd_reg;
  reg s2_held_creq_reg;
  reg s2_held_event_reg;
  reg s2_entries_held_reg;

  reg [ROW_W-1:0] s2_row_reg;
  reg [BITMAP_W-1:0] s2_bitmap_reg;
  reg s2_bit_set_reg;
  reg [INDEX_W-1:0] s2_index_reg;
  reg s2_past_credit_reg;
  reg s2_grant_over_reg;
  reg s2_grant_raise_reg;
  reg [ARRIVAL_W-1:0] s2_op_arrival_reg;
  reg [LEN_W-1:0] s2_op_grant_reg;
  reg [PRIO_W-1:0] s2_op_prio_reg;
  reg [LEN_W-1:0] s2_received_sum_reg;
  reg [LEN_W-1:0] s2_credit_reg;
  reg s2_missing_reg;
  reg s2_grant_missing_reg;
  reg s2_due_reg;
  reg s2_drained_reg;
  reg [TIME_W-1:0] s2_defer_age_reg;
  reg [TIME_W-1:0] s2_now_reg;
  reg s2_rounds_spent_reg;
  reg s2_scan_match_reg;
  reg [CURSOR_W-1:0] s2_cursor_reg;
  reg [TIME_W-1:0] s2_resend_deadline_reg;
  reg [TIME_W-1:0] s2_tombstone_deadline_reg;
  reg [TIME_W-1:0] s2_drain_deadline_reg;

  reg [ROW_W-1:0] s3_row_reg;
  reg [BITMAP_W-1:0] s3_bitmap_reg;
  reg s3_row_write_reg;
  reg s3_bitmap_write_reg;
  reg s3_count_drop_reg;
  reg s3_count_ctrl_reg;
  reg s3_count_busy_reg;
  reg s3_event_valid_reg;
  reg s3_promote_reg;
  reg [GEV_W-1:0] s3_event_word_reg;
  reg s3_arm_reg;
  reg [TIME_W-1:0] s3_arm_deadline_reg;

  wire [SLOT_W-1:0] s2_slot = s2_op_reg[`BLN_IOP_SLOT];
  reg [6:3] carry_valid_reg;
  reg [INFO_W-1:0] carry_info_reg[3:6];
  wire s3_valid = carry_valid_reg[3];
  wire [SLOT_W-1:0] s3_slot = carry_info_reg[3][INFO_SLOT+:SLOT_W];

  // row and bitmap RAMs
  wire row_write = s3_valid && s3_row_write_reg;
  wire row_read = admit && !in_new;
  wire bitmap_write = s3_valid && s3_bitmap_write_reg;
  wire bitmap_read = admit && in_bitmap;
  wire [ROW_W-1:0] row_rdata;
  wire [BITMAP_W-1:0] bitmap_rdata;
  wire [`BLN_POSTED_COUNT_W-1:0] row_held_next;
  wire [`BLN_POSTED_COUNT_W-1:0] bitmap_held_next;

  // writes at stage 3 are posted and drain in cycles that the reads leave free. an op that may write a RAM
  // enters only while its buffer has room for its own write and those of every op ahead of it. ops count by
  // kind, and the room is decided a cycle ahead to keep both off the ready paths.
  function row_writer;
    input [KIND_W-1:0] kind;
    row_writer = (kind != KIND_PROMOTE);
  endfunction

  function bitmap_writer;
    input [KIND_W-1:0] kind;
    bitmap_writer = (kind == `BLN_IOP_NEW) || (kind == `BLN_IOP_DATA);
  endfunction

  wire [KIND_W-1:0] s1_kind = s1_op_reg[`BLN_IOP_KIND];
  wire [KIND_W-1:0] s2_kind = s2_op_reg[`BLN_IOP_KIND];
  wire [2:0] row_may_write = {s2_valid_reg && row_writer(s2_kind), s1_valid_reg && row_writer(s1_kind),
      admit && row_writer(in_kind)};
  wire [2:0] bitmap_may_write = {s2_valid_reg && bitmap_writer(s2_kind), s1_valid_reg && bitmap_writer(s1_kind),
      admit && bitmap_writer(in_kind)};
  wire [2:0] row_writers_next = {2'd0, row_may_write[2]} + {2'd0, row_may_write[1]} + {2'd0, row_may_write[0]};
  wire [2:0] bitmap_writers_next = {2'd0, bitmap_may_write[2]} + {2'd0, bitmap_may_write[1]} +
      {2'd0, bitmap_may_write[0]};

  localparam [3:0] BUFFER_ENTRIES = `BLN_POSTED_ENTRIES;
  wire row_room_next = ({1'b0, row_held_next} + {1'b0, row_writers_next}) < BUFFER_ENTRIES;
  wire bitmap_room_next = ({1'b0, bitmap_held_next} + {1'b0, bitmap_writers_next}) < BUFFER_ENTRIES;
  reg row_room_reg;
  reg bitmap_room_reg;

  always @(posedge clk) begin
    if (rst) begin
      row_room_reg    <= 1'b0;
      bitmap_room_reg <= 1'b0;
    end else begin
      row_room_reg    <= row_room_next;
      bitmap_room_reg <= bitmap_room_next;
    end
  end

  // an op on the slot of the op one ahead waits a cycle, since that op decides only in stage 2. the op two
  // ahead is forwarded at stage 1, and every older one is in the RAM or its buffer. reset gates admission
  // because an op taken in the cycle a synchronous reset lands would be lost.
  wire [SLOT_W-1:0] s1_slot = s1_op_reg[`BLN_IOP_SLOT];
  wire admit_open = !rst && init_done_reg && row_room_reg;
  wire [SLOT_W-1:0] iop_slot = s_iop_data[`BLN_IOP_SLOT];
  wire [KIND_W-1:0] iop_kind = s_iop_data[`BLN_IOP_KIND];
  wire [SLOT_W-1:0] gop_slot = s_gop_data[`BLN_GOP_SLOT];
  wire [SLOT_W-1:0] timer_slot = scan_valid ? scan_data[0+:SLOT_W] : s_texp_slot;
  assign iop_free = admit_open && !(s1_valid_reg && (iop_slot == s1_slot)) &&
      (bitmap_room_reg || !bitmap_writer(iop_kind));
  assign gop_free = admit_open && !(s1_valid_reg && (gop_slot == s1_slot));
  assign timer_free = admit_open && !(s1_valid_reg && (timer_slot == s1_slot));

  bln_ram_posted #(
      .DEPTH  (SLOTS),
      .WIDTH  (ROW_W),
      .ENTRIES(`BLN_POSTED_ENTRIES)
  ) u_row_ram (
      .clk       (clk),
      .rst       (rst),
      .clear     (!init_done_reg),
      .clear_addr(init_slot_reg),
      .read      (row_read),
      .read_addr (in_slot),
      .rdata     (row_rdata),
      .write     (row_write),
      .write_addr(s3_slot),
      .write_data(s3_row_reg),
      .held_next (row_held_next)
  );

  bln_ram_posted #(
      .DEPTH  (SLOTS),
      .WIDTH  (BITMAP_W),
      .ENTRIES(`BLN_POSTED_ENTRIES)
  ) u_bitmap_ram (
      .clk       (clk),
      .rst       (rst),
      .clear     (1'b0),
      .clear_addr({SLOT_W{1'b0}}),
      .read      (bitmap_read),
      .read_addr (in_slot),
      .rdata     (bitmap_rdata),
      .write     (bitmap_write),
      .write_addr(s3_slot),
      .write_data(s3_bitmap_reg),
      .held_next (bitmap_held_next)
  );

  // stage 1: admitted op, read in flight
  always @(posedge clk) begin
    if (rst) s1_valid_reg <= 1'b0;
    else s1_valid_reg <= admit;
  end

  // forwarding from the op two ahead
  reg [ARRIVAL_W-1:0] s1_op_arrival_reg;
  reg [LEN_W-1:0] s1_op_grant_reg;
  reg [PRIO_W-1:0] s1_op_prio_reg;

  always @(posedge clk) begin
    if (admit) begin
      s1_op_reg         <= in_op;
      s1_forward_reg    <= s2_valid_reg && (s2_slot == in_slot);
      s1_held_reg       <= room_completion;
      s1_held_rxd_reg   <= room_rxd;
      s1_held_creq_reg  <= room_creq;
      s1_held_event_reg <= room_event;
      s1_op_arrival_reg <= s_gop_data[GOP_ARRIVAL+:ARRIVAL_W];
      s1_op_grant_reg   <= s_gop_data[GOP_GRANT+:LEN_W];
      s1_op_prio_reg    <= s_gop_data[GOP_PRIO+:PRIO_W];
    end
  end

  wire s1_new = (s1_kind == `BLN_IOP_NEW);
  wire [LEN_W-1:0] s1_offset = s1_op_reg[`BLN_IOP_OFFSET];
  wire [LEN_W-1:0] s1_op_len = s1_op_reg[`BLN_IOP_MSG_LEN];
  wire [INDEX_W-1:0] s1_index = s1_offset[`BLN_MTU_LOG2+:INDEX_W];
  wire [`BLN_PAYLOAD_LEN_W-1:0] s1_payload = s1_op_reg[`BLN_IOP_PAYLOAD];

  wire [ROW_W-1:0] stored_row = (s1_forward_reg && s3_row_write_reg) ? s3_row_reg : row_rdata;
  wire [BITMAP_W-1:0] stored_bitmap = (s1_forward_reg && s3_bitmap_write_reg) ? s3_bitmap_reg :
      bitmap_rdata;

  // fresh row for NEW, a message past the allowance takes the next arrival number
  wire [LEN_W-1:0] new_grant = (s1_op_len < cfg_unsched_bytes) ? s1_op_len : cfg_unsched_bytes;
  wire new_scheduled = (s1_op_len > cfg_unsched_bytes);
  reg [ARRIVAL_W-1:0] arrival_count_reg;
  reg [ROW_W-1:0] new_row;

  always @(posedge clk) begin
    if (rst) arrival_count_reg <= {ARRIVAL_W{1'b0}};
    else if (s1_valid_reg && s1_new && new_scheduled) arrival_count_reg <= arrival_count_reg + 1'b1;
  end

  always @(*) begin
    new_row = {ROW_W{1'b0}};
    new_row[ROW_STATE+:STATE_W] = STATE_ACTIVE;
    new_row[ROW_SRC_ID+:`BLN_EP_ID_W] = s1_op_reg[`BLN_IOP_SRC_ID];
    new_row[ROW_SRC_INC+:`BLN_INC_W] = s1_op_reg[`BLN_IOP_SRC_INC];
    new_row[ROW_MSN+:`BLN_MSN_W] = s1_op_reg[`BLN_IOP_MSN];
    new_row[ROW_HANDLE+:HANDLE_W] = s1_op_reg[`BLN_IOP_HANDLE];
    new_row[ROW_MSG_LEN+:LEN_W] = s1_op_len;
    new_row[ROW_LOC+:`BLN_LOC_W] = s1_op_reg[`BLN_IOP_LOC];
    new_row[ROW_GRANT+:LEN_W] = new_grant;
    new_row[ROW_ARRIVAL+:ARRIVAL_W] = arrival_count_reg;
    new_row[ROW_SCHEDULED] = new_scheduled;
    new_row[ROW_PRIO+:PRIO_W] = s1_op_reg[`BLN_IOP_PRIO];
  end

  wire [ROW_W-1:0] s1_row = s1_new ? new_row : stored_row;
  wire [BITMAP_W-1:0] s1_bitmap = s1_new ? {BITMAP_W{1'b0}} : stored_bitmap;
  wire [LEN_W-1:0] s1_len = s1_row[ROW_MSG_LEN+:LEN_W];
  wire [LEN_W-1:0] s1_grant = stored_row[ROW_GRANT+:LEN_W];
  wire [LEN_W-1:0] s1_received = s1_row[ROW_RECEIVED+:LEN_W];

  // credit = max(grant offset, min(length, allowance)), compared term by term
  wire s1_past_allowance = (s1_offset >= s1_len) || (s1_offset >= cfg_unsched_bytes);
  wire s1_past_credit = (s1_new || (s1_offset >= s1_grant)) && s1_past_allowance;
  wire s1_grant_over = !s1_new && ((s1_grant > s1_len) || (s1_grant > cfg_unsched_bytes));
  wire [LEN_W-1:0] s1_allowance = (s1_len < cfg_unsched_bytes) ? s1_len : cfg_unsched_bytes;
  wire [LEN_W-1:0] s1_credit = s1_grant_over ? s1_grant : s1_allowance;
  wire [LEN_W-1:0] s1_received_sum = s1_received + {{(LEN_W - `BLN_PAYLOAD_LEN_W) {1'b0}}, s1_payload};
  wire s1_grant_raise = (s1_op_grant_reg > s1_grant);

  // bytes missing below the credit, now and after a grant write
  wire s1_below_allowance = (s1_received < s1_len) && (s1_received < cfg_unsched_bytes);
  wire s1_missing = s1_below_allowance || (!s1_new && (s1_received < s1_grant));
  wire s1_grant_missing = s1_below_allowance || (s1_received < s1_op_grant_reg);

  // timer fields, a deadline is due once now has reached it in serial order
  wire [TIME_W-1:0] s1_since_deadline = now - s1_row[ROW_DEADLINE+:TIME_W];
  wire [SCAN_ID_W-1:0] s1_op_scan_id = s1_payload[SCAN_ID_W-1:0];
  wire [TIME_W-1:0] s1_defer_age = now - s1_row[ROW_DEFER_START+:TIME_W];

  wire [CURSOR_W-1:0] s1_cursor = s1_offset[`BLN_MTU_LOG2+:CURSOR_W];

  // entries a due expiry needs: a pass a control request, an abort its END, completion, ACK ABORTED and the
  // event of a scheduled message
  wire s1_rounds_spent = (s1_row[ROW_ROUNDS+:ROUNDS_W] >= cfg_resend_rounds);
  wire s1_end_held = s1_held_reg && s1_held_rxd_reg && s1_held_creq_reg &&
      (s1_held_event_reg || !s1_row[ROW_SCHEDULED]);
  wire s1_entries_held = s1_rounds_spent ? s1_end_held : s1_held_creq_reg;

  // stage 2: decide
  always @(posedge clk) begin
    if (rst) s2_valid_reg <= 1'b0;
    else s2_valid_reg <= s1_valid_reg;
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_op_reg                 <= s1_op_reg;
      s2_row_reg                <= s1_row;
      s2_bitmap_reg             <= s1_bitmap;
      s2_held_reg               <= s1_held_reg;
      s2_held_rxd_reg           <= s1_held_rxd_reg;
      s2_held_creq_reg          <= s1_held_creq_reg;
      s2_held_event_reg         <= s1_held_event_reg;
      s2_entries_held_reg       <= s1_entries_held;
      s2_bit_set_reg            <= s1_bitmap[s1_index];
      s2_index_reg              <= s1_index;
      s2_past_credit_reg        <= s1_past_credit;
      s2_grant_over_reg         <= s1_grant_over;
      s2_received_sum_reg       <= s1_received_sum;
      s2_credit_reg             <= s1_credit;
      s2_grant_raise_reg        <= s1_grant_raise;
      s2_op_arrival_reg         <= s1_op_arrival_reg;
      s2_op_grant_reg           <= s1_op_grant_reg;
      s2_op_prio_reg            <= s1_op_prio_reg;
      s2_missing_reg            <= s1_missing;
      s2_grant_missing_reg      <= s1_grant_missing;
      s2_due_reg                <= !s1_since_deadline[TIME_W-1];
      s2_drained_reg            <= drained[s1_row[ROW_PRIO+:PRIO_W]];
      s2_defer_age_reg          <= s1_defer_age;
      s2_now_reg                <= now;
      s2_rounds_spent_reg       <= s1_rounds_spent;
      s2_scan_match_reg         <= (s1_row[ROW_SCAN_ID+:SCAN_ID_W] == s1_op_scan_id);
      s2_cursor_reg             <= s1_cursor;
      s2_resend_deadline_reg    <= now + cfg_resend_timeout;
      s2_tombstone_deadline_reg <= now + cfg_tombstone;
      s2_drain_deadline_reg     <= now + DRAIN_TICKS;
    end
  end

  wire [STATE_W-1:0] s2_state = s2_row_reg[ROW_STATE+:STATE_W];
  wire [LEN_W-1:0] s2_len = s2_row_reg[ROW_MSG_LEN+:LEN_W];
  wire [LEN_W-1:0] s2_grant = s2_row_reg[ROW_GRANT+:LEN_W];

  wire s2_packet = (s2_kind == `BLN_IOP_NEW) || (s2_kind == `BLN_IOP_DATA);
  wire s2_probe = (s2_kind == `BLN_IOP_PROBE);
  wire s2_peer_abort = (s2_kind == `BLN_IOP_PEER_ABORT) || (s2_kind == `BLN_IOP_PEER_UNKNOWN);
  wire s2_not_sent = (s2_kind == `BLN_IOP_NOT_SENT);
  wire s2_active = (s2_state == STATE_ACTIVE);
  wire s2_done = (s2_state == STATE_DONE);
  wire s2_tombstone = (s2_state == STATE_TOMBSTONE);

  // an op admitted without a completion entry cannot end its message. its last packet is dropped unrecorded and
  // its peer abort is dropped, both as if the header had been lost, and the sender recovers them
  wire s2_new_bytes = s2_packet && s2_active && !s2_bit_set_reg && !s2_past_credit_reg;
  wire s2_completes = s2_new_bytes && (s2_received_sum_reg == s2_len);
  wire s2_shed = s2_completes && !s2_held_reg;
  wire s2_store = s2_new_bytes && !s2_shed;
  wire s2_finish = s2_completes && s2_held_reg;
  wire s2_abort = s2_peer_abort && s2_active && s2_held_reg;
  wire s2_progress = s2_active && (s2_packet || s2_probe || s2_not_sent);
  wire s2_count_drop = s2_packet && s2_active && (s2_bit_set_reg || s2_past_credit_reg || s2_shed);

  // a slot waiting for its release counts control as a lookup miss would, since the window answers alike
  wire s2_count_ctrl = (s2_done && ((s2_kind == `BLN_IOP_PEER_UNKNOWN) || s2_not_sent)) ||
      (s2_peer_abort && s2_active && !s2_held_reg);

  // a PROBE is never answered with a RESEND, only the timer asks for ranges. a NOT_SENT whose range ends
  // past the allowance gets the GRANT again because the sender may have lost it
  wire s2_regrant = s2_active &&
      ((s2_probe && s2_grant_over_reg) || (s2_not_sent && s2_op_reg[`BLN_IOP_PAST_ALLOWANCE]));
  wire s2_waiting = s2_active && s2_probe && !s2_grant_over_reg;

  // grant scheduler: a row belongs to the message the scheduler names only while the arrival matches
  wire s2_scheduled = s2_row_reg[ROW_SCHEDULED];
  wire [ARRIVAL_W-1:0] s2_arrival = s2_row_reg[ROW_ARRIVAL+:ARRIVAL_W];
  wire s2_owned = s2_active && s2_scheduled && (s2_arrival == s2_op_arrival_reg);
  wire s2_grant_write = (s2_kind == KIND_GRANT) && s2_owned && s2_grant_raise_reg;
  wire s2_promote = (s2_kind == KIND_PROMOTE);

  // resend and tombstone timers
  wire s2_armed = s2_row_reg[ROW_ARMED];
  wire s2_expiry = (s2_kind == KIND_TIMER) && s2_armed && (s2_active || s2_tombstone);
  wire s2_timer_wait = s2_expiry && !s2_due_reg;
  wire s2_timer_fire = s2_expiry && s2_due_reg;
  wire s2_disarm = s2_timer_fire && s2_active && !s2_missing_reg;
  wire s2_pass = s2_timer_fire && s2_active && s2_missing_reg;

  // a pass waits while the lowest level of the message's packets is starved, since they may still be queued.
  // after min(2 x RESEND_TIMEOUT, 2^15) ticks of waiting it goes ahead for one packet, flagged urgent, so that
  // a level that is never served cannot hold the message forever
  wire [TIME_W-1:0] defer_bound = (|cfg_resend_timeout[TIME_W-1:TIME_W-2]) ? DEFER_LIMIT :
      {cfg_resend_timeout[TIME_W-2:0], 1'b0};
  wire s2_deferred = s2_row_reg[ROW_DEFERRED];
  wire s2_overdue = s2_deferred && (s2_defer_age_reg >= defer_bound);
  wire s2_issue = s2_pass && (s2_drained_reg || s2_overdue);
  wire s2_defer = s2_pass && !s2_issue;

  // a pass or abort that lacks an entry it needs is tried again after DRAIN_TICKS with the deferral left as it
  // was, so no round is counted and nothing but the arm is written
  wire s2_timeout = s2_issue && s2_rounds_spent_reg && s2_entries_held_reg;
  wire s2_postpone = s2_issue && !s2_entries_held_reg;
  wire s2_scan_start = s2_issue && !s2_rounds_spent_reg && s2_entries_held_reg;
  wire s2_urgent = s2_scan_start && !s2_drained_reg;
  wire s2_bury = s2_timer_fire && s2_tombstone;
  wire s2_cursor_write = (s2_kind == KIND_SCAN) && s2_active && s2_scan_match_reg;

  // a message with bytes missing below its credit after this op arms its timer, unless armed already
  wire s2_missing_next = s2_grant_write ? s2_grant_missing_reg :
      s2_store ? (s2_received_sum_reg < s2_credit_reg) : s2_missing_reg;
  wire s2_arm_new = s2_active && !s2_armed && !s2_finish && s2_missing_next &&
      (s2_progress || s2_grant_write);

  wire s2_ack = s2_finish || ((s2_packet || s2_probe) && (s2_done || s2_tombstone)) || s2_timeout;
  wire s2_ack_aborted = s2_tombstone || s2_timeout;

  // pass numbers come from one counter, so a cursor record never matches a later pass or message
  reg [SCAN_ID_W-1:0] scan_count_reg;

  always @(posedge clk) begin
    if (rst) scan_count_reg <= {SCAN_ID_W{1'b0}};
    else if (s2_valid_reg && s2_scan_start) scan_count_reg <= scan_count_reg + 1'b1;
  end

  wire s2_event_new = (s2_kind == `BLN_IOP_NEW) && s2_scheduled;
  wire s2_event_data = (s2_kind == `BLN_IOP_DATA) && s2_active && s2_scheduled && !s2_finish;
  wire s2_event_done = s2_scheduled && (s2_finish || s2_abort || s2_timeout);
  wire s2_event = s2_event_new || s2_event_data || s2_event_done;

  // row update
  reg [ROW_W-1:0] s2_next_row;
  reg [STATE_W-1:0] s2_next_state;

  always @(*) begin
    s2_next_state = s2_state;
    // every slot on its way to release answers ACK OK, as the window will once the slot is gone
    if (s2_finish || s2_abort || s2_bury) s2_next_state = STATE_DONE;
    else if (s2_timeout) s2_next_state = STATE_TOMBSTONE;

    s2_next_row = s2_row_reg;
    s2_next_row[ROW_STATE+:STATE_W] = s2_next_state;
    if (s2_store) s2_next_row[ROW_RECEIVED+:LEN_W] = s2_received_sum_reg;
    if (s2_active && (s2_packet || s2_probe)) begin
      s2_next_row[ROW_HANDLE+:HANDLE_W] = s2_op_reg[`BLN_IOP_HANDLE];
    end
    // the lowest level that a packet of the message was sent or granted at, because a pass must wait until
    // that level has been served, not only the level of the latest packet
    if (s2_active && s2_packet && (s2_op_reg[`BLN_IOP_PRIO] < s2_row_reg[ROW_PRIO+:PRIO_W])) begin
      s2_next_row[ROW_PRIO+:PRIO_W] = s2_op_reg[`BLN_IOP_PRIO];
    end
    if (s2_grant_write) begin
      s2_next_row[ROW_GRANT+:LEN_W] = s2_op_grant_reg;
      s2_next_row[ROW_GRANT_PRIO+:PRIO_W] = s2_op_prio_reg;
      if (s2_op_prio_reg < s2_row_reg[ROW_PRIO+:PRIO_W]) s2_next_row[ROW_PRIO+:PRIO_W] = s2_op_prio_reg;
    end

    if (s2_kind == `BLN_IOP_NEW) s2_next_row[ROW_SCAN_ID+:SCAN_ID_W] = scan_count_reg;
    if (s2_progress) s2_next_row[ROW_ROUNDS+:ROUNDS_W] = {ROUNDS_W{1'b0}};

    // a PROBE keeps the pass time. the sender probes more often than the timer runs, and a lost tail is
    // asked for by the timer alone
    if (s2_progress && !s2_probe) s2_next_row[ROW_DEADLINE+:TIME_W] = s2_resend_deadline_reg;
    if (s2_arm_new) begin
      s2_next_row[ROW_ARMED] = 1'b1;
      s2_next_row[ROW_DEADLINE+:TIME_W] = s2_resend_deadline_reg;
    end
    if (s2_scan_start) begin
      s2_next_row[ROW_ROUNDS+:ROUNDS_W]   = s2_row_reg[ROW_ROUNDS+:ROUNDS_W] + 1'b1;
      s2_next_row[ROW_DEADLINE+:TIME_W]   = s2_resend_deadline_reg;
      s2_next_row[ROW_SCAN_ID+:SCAN_ID_W] = scan_count_reg;
    end
    if (s2_defer || s2_postpone) s2_next_row[ROW_DEADLINE+:TIME_W] = s2_drain_deadline_reg;
    if (s2_cursor_write) s2_next_row[ROW_CURSOR+:CURSOR_W] = s2_cursor_reg;
    if (s2_timeout) s2_next_row[ROW_DEADLINE+:TIME_W] = s2_tombstone_deadline_reg;
    if (s2_disarm || s2_bury) s2_next_row[ROW_ARMED] = 1'b0;

    // deferral kept from the first deferred try
    if (s2_defer && !s2_deferred) begin
      s2_next_row[ROW_DEFERRED] = 1'b1;
      s2_next_row[ROW_DEFER_START+:TIME_W] = s2_now_reg;
    end
    if ((s2_progress && !s2_probe) || s2_scan_start || s2_timeout) s2_next_row[ROW_DEFERRED] = 1'b0;
  end

  wire s2_row_write = (s2_kind == `BLN_IOP_NEW) || s2_progress || s2_abort || s2_grant_write || s2_arm_new ||
      s2_scan_start || s2_defer || s2_postpone || s2_cursor_write || s2_timeout || s2_disarm || s2_bury;

  // a waiting expiry links the slot again at the kept deadline
  wire s2_arm = s2_arm_new || s2_timer_wait || s2_scan_start || s2_defer || s2_postpone || s2_timeout;

  // event and answer words
  reg [EVENT_KIND_W-1:0] s2_event_kind;
  reg [GEV_W-1:0] s2_event_word;

  always @(*) begin
    if (s2_event_done) s2_event_kind = EV_DONE;
    else if (s2_event_new) s2_event_kind = EV_NEW;
    else if (s2_event_data) s2_event_kind = EV_DATA;
    else s2_event_kind = EV_PROMOTED;

    s2_event_word = {GEV_W{1'b0}};
    s2_event_word[GEV_KIND+:EVENT_KIND_W] = s2_event_kind;
    s2_event_word[GEV_SLOT+:SLOT_W] = s2_slot;
    s2_event_word[GEV_ARRIVAL+:ARRIVAL_W] = s2_promote ? s2_op_arrival_reg : s2_arrival;
    s2_event_word[GEV_LENGTH+:LEN_W] = s2_len;
    s2_event_word[GEV_RECEIVED+:LEN_W] = s2_next_row[ROW_RECEIVED+:LEN_W];
    s2_event_word[GEV_GRANT+:LEN_W] = s2_grant;
    s2_event_word[GEV_MATCH] = s2_promote && s2_owned;
  end

  wire [BITMAP_W-1:0] s2_packet_bit = {{(BITMAP_W - 1) {1'b0}}, 1'b1} << s2_index_reg;
  wire [BITMAP_W-1:0] s2_next_bitmap = s2_store ? (s2_bitmap_reg | s2_packet_bit) : s2_bitmap_reg;

  reg [3:0] s2_status;
  reg [INFO_W-1:0] s2_info;

  always @(*) begin
    if (s2_finish) s2_status = `BLN_ST_OK;
    else if (s2_timeout) s2_status = `BLN_ST_TIMEOUT;
    else s2_status = `BLN_ST_PEER_ABORTED;

    s2_info = {INFO_W{1'b0}};
    s2_info[INFO_KIND+:KIND_W] = s2_kind;
    s2_info[INFO_SLOT+:SLOT_W] = s2_slot;
    s2_info[INFO_PKT_HANDLE+:`BLN_PKT_HANDLE_W] = s2_op_reg[`BLN_IOP_PKT_HANDLE];
    s2_info[INFO_OFFSET+:LEN_W] = s2_op_reg[`BLN_IOP_OFFSET];
    s2_info[INFO_PAYLOAD+:`BLN_PAYLOAD_LEN_W] = s2_op_reg[`BLN_IOP_PAYLOAD];
    s2_info[INFO_PKT_SRC_ID+:`BLN_EP_ID_W] = s2_op_reg[`BLN_IOP_SRC_ID];
    s2_info[INFO_PKT_SRC_INC+:`BLN_INC_W] = s2_op_reg[`BLN_IOP_SRC_INC];
    s2_info[INFO_PKT_MSN+:`BLN_MSN_W] = s2_op_reg[`BLN_IOP_MSN];
    // answers started here rather than by a packet echo the row's handle
    s2_info[INFO_HANDLE+:HANDLE_W] = (s2_packet || s2_probe) ? s2_op_reg[`BLN_IOP_HANDLE] :
        s2_row_reg[ROW_HANDLE+:HANDLE_W];
    s2_info[INFO_SRC_ID+:`BLN_EP_ID_W] = s2_row_reg[ROW_SRC_ID+:`BLN_EP_ID_W];
    s2_info[INFO_SRC_INC+:`BLN_INC_W] = s2_row_reg[ROW_SRC_INC+:`BLN_INC_W];
    s2_info[INFO_MSN+:`BLN_MSN_W] = s2_row_reg[ROW_MSN+:`BLN_MSN_W];
    s2_info[INFO_MSG_LEN+:LEN_W] = s2_len;
    s2_info[INFO_LOC+:`BLN_LOC_W] = s2_row_reg[ROW_LOC+:`BLN_LOC_W];
    s2_info[INFO_GRANT+:LEN_W] = s2_next_row[ROW_GRANT+:LEN_W];
    s2_info[INFO_GRANT_PRIO+:`BLN_PRIO_W] = s2_next_row[ROW_GRANT_PRIO+:`BLN_PRIO_W];
    s2_info[INFO_VERDICT] = s2_packet;
    s2_info[INFO_STORE] = s2_store;
    s2_info[INFO_END] = s2_finish || s2_abort || s2_timeout;
    s2_info[INFO_STATUS+:4] = s2_status;
    s2_info[INFO_RELEASE] = s2_finish || s2_abort || s2_bury;
    s2_info[INFO_ACK] = s2_ack;
    s2_info[INFO_ACK_ABORTED] = s2_ack_aborted;
    s2_info[INFO_REGRANT] = s2_regrant;
    s2_info[INFO_WAITING] = s2_waiting;
    s2_info[INFO_GRANT_SEND] = s2_grant_write;
    s2_info[INFO_SCAN_ID+:SCAN_ID_W] = s2_next_row[ROW_SCAN_ID+:SCAN_ID_W];
    s2_info[INFO_URGENT] = s2_urgent;
    s2_info[INFO_HELD] = s2_held_reg;
    s2_info[INFO_HELD_RXD] = s2_held_rxd_reg;
    s2_info[INFO_HELD_CREQ] = s2_held_creq_reg;
    s2_info[INFO_HELD_EVENT] = s2_held_event_reg;
  end

  // stage 3: write back
  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_row_reg          <= s2_next_row;
      s3_bitmap_reg       <= s2_next_bitmap;
      s3_row_write_reg    <= s2_row_write;
      s3_event_valid_reg  <= s2_event;
      s3_promote_reg      <= s2_promote;
      s3_event_word_reg   <= s2_event_word;
      s3_bitmap_write_reg <= (s2_kind == `BLN_IOP_NEW) || s2_store;
      s3_count_drop_reg   <= s2_count_drop;
      s3_count_ctrl_reg   <= s2_count_ctrl;
      s3_count_busy_reg   <= s2_waiting;
      s3_arm_reg          <= s2_arm;
      s3_arm_deadline_reg <= s2_next_row[ROW_DEADLINE+:TIME_W];
    end
  end

  assign ev_data_dropped = s3_valid && s3_count_drop_reg;
  assign ev_ctrl_dropped = s3_valid && s3_count_ctrl_reg;
  assign ev_busy_sent = s3_valid && s3_count_busy_reg;

  // stages 3 to 6 carry the op while the gap search runs
  always @(posedge clk) begin
    if (rst) carry_valid_reg <= 4'b0;
    else carry_valid_reg <= {carry_valid_reg[5:3], s2_valid_reg};
  end

  always @(posedge clk) begin
    if (s2_valid_reg) carry_info_reg[3] <= s2_info;
    if (carry_valid_reg[3]) carry_info_reg[4] <= carry_info_reg[3];
    if (carry_valid_reg[4]) carry_info_reg[5] <= carry_info_reg[4];
    if (carry_valid_reg[5]) carry_info_reg[6] <= carry_info_reg[5];
  end

  // a pass asks for the first gap below the credit at or after the end of the last one, else the first gap
  wire s6_search;
  wire next_found;
  wire [INDEX_W-1:0] next_first;
  wire [INDEX_W:0] next_bound;
  wire first_found;
  wire [INDEX_W-1:0] first_first;
  wire [INDEX_W:0] first_bound;

  bln_inbound_gap_search u_next_gap (
      .clk     (clk),
      .rst     (rst),
      .s_valid (s2_valid_reg && s2_scan_start),
      .s_bitmap(s2_bitmap_reg),
      .s_credit(s2_credit_reg),
      .s_from  (s2_row_reg[ROW_CURSOR+:CURSOR_W]),
      .m_valid (s6_search),
      .m_found (next_found),
      .m_first (next_first),
      .m_bound (next_bound)
  );

  // both searches start together, so one valid serves
  /* verilator lint_off PINCONNECTEMPTY */
  bln_inbound_gap_search u_first_gap (
      .clk     (clk),
      .rst     (rst),
      .s_valid (s2_valid_reg && s2_scan_start),
      .s_bitmap(s2_bitmap_reg),
      .s_credit(s2_credit_reg),
      .s_from  ({CURSOR_W{1'b0}}),
      .m_valid (),
      .m_found (first_found),
      .m_first (first_first),
      .m_bound (first_bound)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire search_found = next_found || first_found;
  wire [INDEX_W-1:0] search_first = next_found ? next_first : first_first;
  wire [INDEX_W:0] search_bound = next_found ? next_bound : first_bound;

  // stage 6: records
  wire s6_valid = carry_valid_reg[6];
  wire [INFO_W-1:0] s6_info = carry_info_reg[6];
  wire [KIND_W-1:0] s6_kind = s6_info[INFO_KIND+:KIND_W];
  wire [LEN_W-1:0] s6_msg_len = s6_info[INFO_MSG_LEN+:LEN_W];
  wire [`BLN_EP_ID_W-1:0] s6_src_id = s6_info[INFO_SRC_ID+:`BLN_EP_ID_W];
  wire [`BLN_MSN_W-1:0] s6_msn = s6_info[INFO_MSN+:`BLN_MSN_W];
  wire s6_regrant = s6_info[INFO_REGRANT];
  wire s6_waiting = s6_info[INFO_WAITING];
  wire s6_resend = s6_search && search_found;
  wire s6_urgent = s6_info[INFO_URGENT];

  // a RESEND names whole packets, so a gap that takes in the message's last packet ends at the length
  wire [LEN_W-1:0] gap_start = {1'b0, search_first, {`BLN_MTU_LOG2{1'b0}}};
  wire [LEN_W-1:0] bound_offset = {search_bound, {`BLN_MTU_LOG2{1'b0}}};
  wire [LEN_W-1:0] gap_end = (bound_offset > s6_msg_len) ? s6_msg_len : bound_offset;
  wire [LEN_W-1:0] gap_bytes = gap_end - gap_start;

  // an urgent pass asks for the first packet of the gap, which is a whole one unless the gap is the last packet
  wire [INDEX_W:0] first_after = {1'b0, search_first} + 1'b1;
  wire gap_single = (search_bound == first_after);
  wire [LEN_W-1:0] resend_bytes = (s6_urgent && !gap_single) ? MTU_BYTES : gap_bytes;
  wire [INDEX_W:0] pass_bound = s6_urgent ? first_after : search_bound;

  reg [`BLN_RXD_W-1:0] verdict_record;
  reg [`BLN_RXD_W-1:0] end_record;
  reg [`BLN_CREQ_W-1:0] creq_record;
  reg [`BLN_CPL_W-1:0] cpl_record;
  reg [`BLN_REL_W-1:0] rel_record;

  always @(*) begin
    verdict_record = {`BLN_RXD_W{1'b0}};
    verdict_record[`BLN_RXD_KIND] = s6_info[INFO_STORE] ? `BLN_RXD_STORE : `BLN_RXD_DROP;
    verdict_record[`BLN_RXD_HANDLE] = s6_info[INFO_PKT_HANDLE+:`BLN_PKT_HANDLE_W];
    verdict_record[`BLN_RXD_SRC_ID] = s6_info[INFO_PKT_SRC_ID+:`BLN_EP_ID_W];
    verdict_record[`BLN_RXD_SRC_INC] = s6_info[INFO_PKT_SRC_INC+:`BLN_INC_W];
    verdict_record[`BLN_RXD_MSN] = s6_info[INFO_PKT_MSN+:`BLN_MSN_W];
    if (s6_info[INFO_STORE]) begin
      verdict_record[`BLN_RXD_OFFSET] = s6_info[INFO_OFFSET+:LEN_W];
      verdict_record[`BLN_RXD_LENGTH] = {8'd0, s6_info[INFO_PAYLOAD+:`BLN_PAYLOAD_LEN_W]};
    end

    end_record = {`BLN_RXD_W{1'b0}};
    end_record[`BLN_RXD_KIND] = `BLN_RXD_END;
    end_record[`BLN_RXD_STATUS] = s6_info[INFO_STATUS+:4];
    end_record[`BLN_RXD_SRC_ID] = s6_src_id;
    end_record[`BLN_RXD_SRC_INC] = s6_info[INFO_SRC_INC+:`BLN_INC_W];
    end_record[`BLN_RXD_MSN] = s6_msn;
    end_record[`BLN_RXD_LENGTH] = s6_msg_len;

    creq_record = {`BLN_CREQ_W{1'b0}};
    creq_record[`BLN_CREQ_PRIO] = CONTROL_PRIO;
    creq_record[`BLN_CREQ_FLAG_RECEIVER] = 1'b1;
    creq_record[`BLN_CREQ_DST_ID] = s6_src_id;
    creq_record[`BLN_CREQ_DST_INC] = s6_info[INFO_SRC_INC+:`BLN_INC_W];
    creq_record[`BLN_CREQ_MSN] = s6_msn;
    creq_record[`BLN_CREQ_HANDLE] = s6_info[INFO_HANDLE+:HANDLE_W];
    creq_record[`BLN_CREQ_MSG_LEN] = {11'd0, s6_msg_len};
    if (s6_info[INFO_GRANT_SEND] || s6_regrant) begin
      creq_record[`BLN_CREQ_TYPE] = `BLN_TYPE_GRANT;
      creq_record[`BLN_CREQ_GRANT_PRIO] = s6_info[INFO_GRANT_PRIO+:`BLN_PRIO_W];
      creq_record[`BLN_CREQ_OFFSET] = {11'd0, s6_info[INFO_GRANT+:LEN_W]};
    end else if (s6_waiting) begin
      creq_record[`BLN_CREQ_TYPE] = `BLN_TYPE_BUSY;
      creq_record[`BLN_CREQ_CODE] = `BLN_BUSY_WAITING;
    end else if (s6_search) begin
      creq_record[`BLN_CREQ_TYPE] = `BLN_TYPE_RESEND;
      creq_record[`BLN_CREQ_OFFSET] = {11'd0, gap_start};
      creq_record[`BLN_CREQ_LENGTH] = {11'd0, resend_bytes};
      creq_record[`BLN_CREQ_FLAG_URGENT] = s6_urgent;
    end else begin
      creq_record[`BLN_CREQ_TYPE] = `BLN_TYPE_ACK;
      creq_record[`BLN_CREQ_CODE] = s6_info[INFO_ACK_ABORTED] ? `BLN_ACK_ABORTED : `BLN_ACK_OK;
    end

    cpl_record = {`BLN_CPL_W{1'b0}};
    cpl_record[`BLN_CPL_MSN] = s6_msn;
    cpl_record[`BLN_CPL_PEER_ID] = {6'd0, s6_src_id};
    cpl_record[`BLN_CPL_MSG_LEN] = {11'd0, s6_msg_len};
    cpl_record[`BLN_CPL_KIND] = `BLN_CPL_KIND_RX;
    cpl_record[`BLN_CPL_STATUS] = {4'd0, s6_info[INFO_STATUS+:4]};
    cpl_record[`BLN_CPL_PEER_INC] = s6_info[INFO_SRC_INC+:`BLN_INC_W];

    rel_record = {`BLN_REL_W{1'b0}};
    rel_record[`BLN_REL_SLOT] = s6_info[INFO_SLOT+:SLOT_W];
    rel_record[`BLN_REL_LOC] = s6_info[INFO_LOC+:`BLN_LOC_W];
    rel_record[`BLN_REL_MSN] = s6_msn;
  end

  wire s6_creq = s6_info[INFO_ACK] || s6_regrant || s6_waiting || s6_resend || s6_info[INFO_GRANT_SEND];
  wire [SCAN_W-1:0] scan_record = {
    s6_info[INFO_SCAN_ID+:SCAN_ID_W], pass_bound, s6_info[INFO_SLOT+:SLOT_W]
  };

  // queues
  wire output_busy;

  bln_inbound_output #(
      .GEV_W (GEV_W),
      .SCAN_W(SCAN_W)
  ) u_output (
      .clk            (clk),
      .rst            (rst),
      .admit          (admit),
      .admit_kind     (in_kind),
      .room           (room),
      .room_grant     (room_grant),
      .room_promote   (room_promote),
      .room_expiry    (room_expiry),
      .room_rxd       (room_rxd),
      .room_creq      (room_creq),
      .room_event     (room_event),
      .room_completion(room_completion),
      .s_event_stage  (s3_valid),
      .s_event_kind   (carry_info_reg[3][INFO_KIND+:KIND_W]),
      .s_event_held   (carry_info_reg[3][INFO_HELD_EVENT]),
      .s_event_valid  (s3_valid && s3_event_valid_reg),
      .s_promote_valid(s3_valid && s3_promote_reg),
      .s_event_data   (s3_event_word_reg),
      .s_arm_valid    (s3_valid && s3_arm_reg),
      .s_arm_slot     (s3_slot),
      .s_arm_deadline (s3_arm_deadline_reg),
      .s_valid        (s6_valid),
      .s_kind         (s6_kind),
      .s_held_rxd     (s6_info[INFO_HELD_RXD]),
      .s_held_creq    (s6_info[INFO_HELD_CREQ]),
      .s_held_cpl     (s6_info[INFO_HELD]),
      .s_verdict_valid(s6_valid && s6_info[INFO_VERDICT]),
      .s_verdict_data (verdict_record),
      .s_end_valid    (s6_valid && s6_info[INFO_END]),
      .s_end_data     (end_record),
      .s_creq_valid   (s6_valid && s6_creq),
      .s_creq_data    (creq_record),
      .s_cpl_valid    (s6_valid && s6_info[INFO_END]),
      .s_cpl_data     (cpl_record),
      .s_rel_valid    (s6_valid && s6_info[INFO_RELEASE]),
      .s_rel_data     (rel_record),
      .s_scan_valid   (s6_valid && s6_resend),
      .s_scan_data    (scan_record),
      .m_rxd_valid    (m_rxd_valid),
      .m_rxd_ready    (m_rxd_ready),
      .m_rxd_data     (m_rxd_data),
      .m_creq_valid   (m_creq_valid),
      .m_creq_ready   (m_creq_ready),
      .m_creq_data    (m_creq_data),
      .m_cpl_valid    (m_cpl_valid),
      .m_cpl_ready    (m_cpl_ready),
      .m_cpl_data     (m_cpl_data),
      .m_rel_valid    (m_rel_valid),
      .m_rel_ready    (m_rel_ready),
      .m_rel_data     (m_rel_data),
      .m_gev_valid    (m_gev_valid),
      .m_gev_ready    (m_gev_ready),
      .m_gev_data     (m_gev_data),
      .m_prom_valid   (m_prom_valid),
      .m_prom_ready   (m_prom_ready),
      .m_prom_data    (m_prom_data),
      .m_tarm_valid   (m_tarm_valid),
      .m_tarm_ready   (m_tarm_ready),
      .m_tarm_slot    (m_tarm_slot),
      .m_tarm_deadline(m_tarm_deadline),
      .m_scan_valid   (scan_valid),
      .m_scan_ready   (scan_take),
      .m_scan_data    (scan_data),
      .busy           (output_busy)
  );

  assign busy = s1_valid_reg || s2_valid_reg || (|carry_valid_reg) || output_busy;

endmodule
