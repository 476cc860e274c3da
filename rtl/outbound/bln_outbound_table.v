`include "bln_defs.vh"

module bln_outbound_table (
    input  wire                      clk,
    input  wire                      rst,
    input  wire [`BLN_MSG_LEN_W-1:0] cfg_unsched_bytes,
    input  wire [   `BLN_TIME_W-1:0] cfg_backoff,
    input  wire [               7:0] cfg_busy_limit,
    input  wire [   `BLN_TIME_W-1:0] cfg_probe_timeout,
    input  wire [               7:0] cfg_probe_limit,
    input  wire [   `BLN_TIME_W-1:0] now,
    input  wire [    `BLN_INC_W-1:0] cfg_incarnation,
    input  wire                      s_cmd_valid,
    output wire                      s_cmd_ready,
    input  wire [    `BLN_CMD_W-1:0] s_cmd_data,
    input  wire                      s_pctl_valid,
    output wire                      s_pctl_ready,
    input  wire [   `BLN_PCTL_W-1:0] s_pctl_data,
    output wire                      m_cpl_valid,
    input  wire                      m_cpl_ready,
    output wire [    `BLN_CPL_W-1:0] m_cpl_data,
    output wire                      m_creq_valid,
    input  wire                      m_creq_ready,
    output wire [   `BLN_CREQ_W-1:0] m_creq_data,
    output wire                      m_note_valid,
    input  wire                      m_note_ready,
    output wire [   `BLN_NOTE_W-1:0] m_note_data,
    input  wire                      s_sop_valid,
    output wire                      s_sop_ready,
    input  wire [   `BLN_NOTE_W-1:0] s_sop_data,
    output wire                      m_sres_valid,
    input  wire                      m_sres_ready,
    output wire [   `BLN_SRES_W-1:0] m_sres_data,
    output wire                      m_rtx_valid,
    input  wire                      m_rtx_ready,
    output wire [   `BLN_SRES_W-1:0] m_rtx_data,
    output wire                      m_tarm_valid,
    input  wire                      m_tarm_ready,
    output wire [   `BLN_SLOT_W-1:0] m_tarm_slot,
    output wire [   `BLN_TIME_W-1:0] m_tarm_deadline,
    input  wire                      s_texp_valid,
    output wire                      s_texp_ready,
    input  wire [   `BLN_SLOT_W-1:0] s_texp_slot,
    input  wire [   `BLN_TIME_W-1:0] s_texp_time,
    input  wire                      heap_room,
    input  wire [   `BLN_LEFT_W-1:0] tx_left,
    input  wire                      rx_taken,
    input  wire                      rx_exit,
    input  wire                      rx_exit_control,
    output wire                      init_done,
    output wire                      busy,
    output wire [     `BLN_SLOT_W:0] live_count,
    output wire                      ev_ctrl_dropped
);

  localparam SLOT_W = `BLN_SLOT_W;
  localparam LEN_W = `BLN_MSG_LEN_W;
  localparam KEY_W = `BLN_KEY_W;
  localparam EP_W = `BLN_EP_ID_W;
  localparam ARR_W = `BLN_ARRIVAL_W;
  localparam DESC_W = 147;
  localparam COOKIE_RAM_W = 85;
  localparam NOTE_W = `BLN_NOTE_W;
  localparam SRES_W = `BLN_SRES_W;
  localparam TIME_W = `BLN_TIME_W;
  localparam NOTE_DEPTH = 16;
  localparam CPL_DEPTH = 8;
  localparam CREQ_DEPTH = 8;
  localparam SRES_DEPTH = 8;
  localparam TARM_DEPTH = 8;
  localparam RTX_DEPTH = 4;
  localparam RESEND_DEPTH = 16;
  localparam DATA_TRANSIT_DEPTH = 16;
  localparam RETX_TRANSIT_DEPTH = 8;
  localparam PROBE_TRANSIT_DEPTH = 16;
  localparam [1:0] STATE_FRESH = 2'd1;

  // the command length less one, without a borrow chain behind the input delay
  function [`BLN_MSG_LEN_W-1:0] decrement;
    input [`BLN_MSG_LEN_W-1:0] value;
    reg [`BLN_MSG_LEN_W-1:0] above;
    integer bit_index;
    begin
      decrement = value;
      for (bit_index = 0; bit_index < `BLN_MSG_LEN_W; bit_index = bit_index + 1) begin
        above = {`BLN_MSG_LEN_W{1'b1}} << bit_index;
        decrement[bit_index] = value[bit_index] ^ !(|(value & ~above));
      end
    end
  endfunction

  wire fl_init_done;
  wire fl_pop_valid;
  wire [SLOT_W-1:0] fl_pop_slot;
  wire free_push;
  wire [SLOT_W-1:0] free_slot;

  wire live_init_done;
  wire live_busy;
  wire [3:0] hot_candidate_valid;
  wire [4*SLOT_W-1:0] hot_candidate_slot;
  wire [3:0] hot_request;
  wire [1:0] hot_state;
  wire [`BLN_GEN_W-1:0] hot_gen;
  wire [7:0] hot_msn_low;
  wire hot_valid;
  wire hot_we;
  wire [SLOT_W-1:0] hot_slot;
  wire [1:0] hot_state_wdata;
  wire [`BLN_GEN_W-1:0] hot_gen_wdata;
  wire [7:0] hot_msn_low_wdata;
  wire desc_read;
  wire [SLOT_W-1:0] desc_addr;
  wire [DESC_W-1:0] desc_rdata;
  wire cookie_read;
  wire [SLOT_W-1:0] cookie_addr;
  wire [COOKIE_RAM_W-1:0] cookie_rdata;
  wire intake_note_room;
  wire live_note_push;
  wire [NOTE_W-1:0] live_note_data;
  wire cpl_push;
  wire [`BLN_CPL_W-1:0] cpl_data;
  wire [15:0] cpl_handle;
  wire creq_push;
  wire [`BLN_CREQ_W-1:0] creq_data;
  wire sres_push;
  wire [SRES_W-1:0] sres_data;
  wire tarm_push;
  wire [SLOT_W-1:0] tarm_slot;
  wire [TIME_W-1:0] tarm_deadline;
  wire rtx_push;
  wire [SRES_W-1:0] rtx_data;
  wire resend_push;
  wire [SLOT_W-1:0] resend_slot;
  wire [`BLN_GEN_W-1:0] resend_gen;
  wire [7:0] resend_msn_low;
  wire [LEN_W-1:0] resend_offset;
  wire [LEN_W-1:0] resend_end;
  wire resend_urgent;
  wire retx_valid;
  wire retx_take;
  wire [SLOT_W-1:0] retx_slot;
  wire [`BLN_GEN_W-1:0] retx_gen;
  wire [7:0] retx_msn_low;
  wire [LEN_W-1:0] retx_offset;
  wire retx_urgent;
  wire [4:0] note_count;
  wire [4:0] note_count_next;
  wire [3:0] cpl_count;
  wire [3:0] cpl_count_next;
  wire [3:0] creq_count;
  wire [3:0] creq_count_next;
  wire [3:0] sres_count;
  wire [3:0] sres_count_next;
  wire [3:0] tarm_count;
  wire [3:0] tarm_count_next;
  wire [2:0] rtx_count;
  wire [2:0] rtx_count_next;
  wire [5:0] resend_count;
  wire resend_busy;
  wire [`BLN_TIME_W-1:0] rx_oldest;
  wire [`BLN_TIME_W-1:0] pctl_tick;
  wire [SLOT_W-1:0] transit_lookup_slot;
  wire transit_held;
  wire transit_mark;
  wire [SLOT_W-1:0] transit_mark_slot;
  wire cpl_queue_valid;
  wire cpl_queue_ready;
  wire [15:0] cpl_queue_handle;
  wire [`BLN_CPL_W-1:0] cpl_queue_data;
  reg [15:0] cpl_hold_handle_reg;
  reg [15:0] cpl_park_handle_reg;
  wire [4:0] data_transit_count;
  wire [4:0] data_transit_count_next;
  wire [3:0] retx_transit_count;
  wire [3:0] retx_transit_count_next;
  wire [4:0] probe_transit_count;
  wire [4:0] probe_transit_count_next;
  wire data_slot_hit;
  wire retx_slot_hit;
  wire probe_slot_hit;
  wire data_head_hit;
  wire retx_head_hit;
  wire data_hold_hit;
  wire retx_hold_hit;
  wire unused_probe_head_hit;
  wire unused_probe_hold_hit;
  wire data_park_hit;
  wire retx_park_hit;
  wire unused_probe_park_hit;

  // intake lane
  localparam INTAKE_DEPTH = 2;
  localparam NOTIFY_DEPTH = 4;
  localparam LANDED_W = 3;

  reg [ARR_W-1:0] arrival_reg;
  reg [SLOT_W:0] live_count_reg;
  reg [LANDED_W-1:0] desc_landed_reg;
  reg [LANDED_W-1:0] cookie_landed_reg;

  wire desc_queue_ready;
  wire desc_pending;
  wire [SLOT_W-1:0] desc_queue_slot;
  wire [DESC_W-1:0] desc_queue_word;
  wire cookie_queue_ready;
  wire cookie_pending;
  wire [SLOT_W-1:0] cookie_queue_slot;
  wire [COOKIE_RAM_W-1:0] cookie_queue_word;
  wire notify_queue_ready;
  wire notify_pending;
  wire [NOTE_W-1:0] notify_data;

  wire [31:0] cmd_length_field = s_cmd_data[`BLN_CMD_LENGTH];
  wire [15:0] cmd_dst_field = s_cmd_data[`BLN_CMD_DST_ID];
  wire [LEN_W-1:0] cmd_len = cmd_length_field[LEN_W-1:0];
  wire [LEN_W-1:0] cmd_len_less = decrement(cmd_len);
  wire [KEY_W-1:0] cmd_last = cmd_len_less[KEY_W-1:0];
  wire [EP_W-1:0] cmd_peer = cmd_dst_field[EP_W-1:0];

  // the host interface passes only commands with length 1 to 1 MiB and dst id below 1024;
  // flags and reserved bits are not used, and an expiry is checked against now, not its bucket
  wire unused_bits = &{1'b0, cmd_length_field[31:LEN_W], cmd_dst_field[15:EP_W], cmd_len_less[KEY_W],
                       s_cmd_data[`BLN_CMD_FLAGS], s_cmd_data[`BLN_CMD_W-1:192], s_texp_time,
                       note_count, cpl_count, creq_count, sres_count, tarm_count, rtx_count,
                       unused_probe_head_hit, unused_probe_hold_hit, unused_probe_park_hit, data_transit_count, retx_transit_count, probe_transit_count};

  // A command is taken when its descriptor, cookie and notification each have a place. The two
  // rows are written on cycles the live lane leaves the ports free, and the notification waits
  // until both rows of its slot have landed, so a send never reads a row before it is written.
  wire intake_room = desc_queue_ready && cookie_queue_ready && notify_queue_ready;
  wire cmd_take = init_done && fl_pop_valid && heap_room && s_cmd_valid && intake_room;
  wire desc_write = desc_pending && !desc_read;
  wire cookie_write = cookie_pending && !cookie_read;
  wire notify_push = notify_pending && (desc_landed_reg != {LANDED_W{1'b0}}) &&
      (cookie_landed_reg != {LANDED_W{1'b0}}) && !live_note_push && intake_note_room;

  assign s_cmd_ready = init_done && fl_pop_valid && heap_room && intake_room;

  always @(posedge clk) begin
    if (rst) begin
      arrival_reg       <= {ARR_W{1'b0}};
      live_count_reg    <= {(SLOT_W + 1) {1'b0}};
      desc_landed_reg   <= {LANDED_W{1'b0}};
      cookie_landed_reg <= {LANDED_W{1'b0}};
    end else begin
      if (cmd_take) arrival_reg <= arrival_reg + 1'b1;

      if (desc_write != notify_push) begin
        desc_landed_reg <= desc_write ? desc_landed_reg + 1'b1 : desc_landed_reg - 1'b1;
      end
      if (cookie_write != notify_push) begin
        cookie_landed_reg <= cookie_write ? cookie_landed_reg + 1'b1 : cookie_landed_reg - 1'b1;
      end

      if (cmd_take && !free_push) live_count_reg <= live_count_reg + 1'b1;
      else if (free_push && !cmd_take) live_count_reg <= live_count_reg - 1'b1;
    end
  end

  // the queues' counts are not needed, their ready decides
  /* verilator lint_off PINCONNECTEMPTY */
  bln_fifo #(
      .WIDTH(SLOT_W + DESC_W),
      .DEPTH(INTAKE_DEPTH)
  ) u_desc_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cmd_take),
      .s_ready(desc_queue_ready),
      .s_data ({fl_pop_slot, arrival_reg, s_cmd_data[`BLN_CMD_ADDR], cmd_len, cmd_last, cmd_peer}),
      .m_valid(desc_pending),
      .m_ready(desc_write),
      .m_data ({desc_queue_slot, desc_queue_word}),
      .count  ()
  );

  bln_fifo #(
      .WIDTH(SLOT_W + COOKIE_RAM_W),
      .DEPTH(INTAKE_DEPTH)
  ) u_cookie_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cmd_take),
      .s_ready(cookie_queue_ready),
      .s_data ({fl_pop_slot, cmd_len, s_cmd_data[`BLN_CMD_COOKIE]}),
      .m_valid(cookie_pending),
      .m_ready(cookie_write),
      .m_data ({cookie_queue_slot, cookie_queue_word}),
      .count  ()
  );

  bln_fifo #(
      .WIDTH(NOTE_W),
      .DEPTH(NOTIFY_DEPTH)
  ) u_notify_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cmd_take),
      .s_ready(notify_queue_ready),
      .s_data ({arrival_reg, cmd_last, fl_pop_slot}),
      .m_valid(notify_pending),
      .m_ready(notify_push),
      .m_data (notify_data),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign live_count = live_count_reg;

  // descriptor and cookie RAMs, shared by both lanes
  bln_ram_sp #(
      .DEPTH(`BLN_N_SLOTS),
      .WIDTH(DESC_W)
  ) u_desc_ram (
      .clk  (clk),
      .en   (desc_read || desc_write),
      .we   (desc_write),
      .addr (desc_read ? desc_addr : desc_queue_slot),
      .wdata(desc_queue_word),
      .rdata(desc_rdata)
  );

  bln_ram_sp #(
      .DEPTH(`BLN_N_SLOTS),
      .WIDTH(COOKIE_RAM_W)
  ) u_cookie_ram (
      .clk  (clk),
      .en   (cookie_read || cookie_write),
      .we   (cookie_write),
      .addr (cookie_read ? cookie_addr : cookie_queue_slot),
      .wdata(cookie_queue_word),
      .rdata(cookie_rdata)
  );

  bln_outbound_free_list #(
      .SLOT_W(SLOT_W)
  ) u_free_list (
      .clk      (clk),
      .rst      (rst),
      .init_done(fl_init_done),
      .pop_valid(fl_pop_valid),
      .pop_slot (fl_pop_slot),
      .pop      (cmd_take),
      .push     (free_push),
      .push_slot(free_slot)
  );

  bln_outbound_hot #(
      .SLOT_W(SLOT_W),
      .GEN_W (`BLN_GEN_W)
  ) u_hot (
      .clk            (clk),
      .rst            (rst),
      .candidate_valid(hot_candidate_valid),
      .candidate_slot (hot_candidate_slot),
      .request        (hot_request),
      .read_state     (hot_state),
      .read_gen       (hot_gen),
      .read_msn_low   (hot_msn_low),
      .live_valid     (hot_valid),
      .live_we        (hot_we),
      .live_slot      (hot_slot),
      .live_state     (hot_state_wdata),
      .live_gen       (hot_gen_wdata),
      .live_msn_low   (hot_msn_low_wdata),
      .intake_valid   (notify_pending),
      .intake_we      (notify_push),
      .intake_slot    (notify_data[SLOT_W-1:0]),
      .intake_state   (STATE_FRESH)
  );

  bln_outbound_resend #(
      .DEPTH(RESEND_DEPTH)
  ) u_resend (
      .clk         (clk),
      .rst         (rst),
      .push        (resend_push),
      .push_slot   (resend_slot),
      .push_gen    (resend_gen),
      .push_msn_low(resend_msn_low),
      .push_offset (resend_offset),
      .push_end    (resend_end),
      .push_urgent (resend_urgent),
      .head_valid  (retx_valid),
      .head_slot   (retx_slot),
      .head_gen    (retx_gen),
      .head_msn_low(retx_msn_low),
      .head_offset (retx_offset),
      .head_urgent (retx_urgent),
      .take        (retx_take),
      .count       (resend_count),
      .busy        (resend_busy)
  );

  // Timer settings. The deadline adders take their timeouts from flops here, so the paths from
  // the register file end at this unit's inputs.
  localparam PRODUCT_W = TIME_W + 8;

  reg [TIME_W-1:0] probe_timeout_reg;
  reg [TIME_W-1:0] backoff_reg;
  reg [7:0] probe_limit_reg;
  reg [TIME_W-1:0] short_timeout_reg;
  reg [TIME_W-1:0] give_up_reg;
  reg [TIME_W-1:0] factor_timeout_reg;
  reg [7:0] factor_limit_reg;
  reg multiply_reg;
  reg [7:0] multiplier_reg;
  reg [PRODUCT_W-1:0] multiplicand_reg;
  reg [PRODUCT_W-1:0] product_reg;

  // the give-up time is worked out by shift and add whenever either factor changes
  wire factors_changed = (probe_timeout_reg != factor_timeout_reg) ||
      (probe_limit_reg != factor_limit_reg);
  wire multiply_done = multiply_reg && (multiplier_reg == 8'd0);
  wire product_high = |product_reg[PRODUCT_W-1:TIME_W];

  localparam [TIME_W-1:0] GIVE_UP_MAX = {1'b1, {(TIME_W - 1) {1'b0}}};
  wire [TIME_W-1:0] short_timeout = (probe_timeout_reg < backoff_reg) ? probe_timeout_reg : backoff_reg;

  always @(posedge clk) begin
    if (rst) begin
      probe_timeout_reg  <= {TIME_W{1'b0}};
      backoff_reg        <= {TIME_W{1'b0}};
      probe_limit_reg    <= 8'd0;
      short_timeout_reg  <= {TIME_W{1'b0}};
      give_up_reg        <= {TIME_W{1'b0}};
      factor_timeout_reg <= {TIME_W{1'b0}};
      factor_limit_reg   <= 8'd0;
      multiply_reg       <= 1'b0;
    end else begin
      if (probe_timeout_reg != cfg_probe_timeout) probe_timeout_reg <= cfg_probe_timeout;
      if (backoff_reg != cfg_backoff) backoff_reg <= cfg_backoff;
      if (probe_limit_reg != cfg_probe_limit) probe_limit_reg <= cfg_probe_limit;
      if (short_timeout_reg != short_timeout) short_timeout_reg <= short_timeout;

      if (factors_changed) begin
        factor_timeout_reg <= probe_timeout_reg;
        factor_limit_reg   <= probe_limit_reg;
        multiply_reg       <= 1'b1;
      end else if (multiply_done) begin
        multiply_reg <= 1'b0;
        // saturate at 2^15, where an unsigned age checked at least every 2^15 ticks still finds it
        give_up_reg  <= (product_high || product_reg[TIME_W-1]) ? GIVE_UP_MAX : product_reg[TIME_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (factors_changed) begin
      multiplier_reg   <= probe_limit_reg;
      multiplicand_reg <= {8'd0, probe_timeout_reg};
      product_reg      <= {PRODUCT_W{1'b0}};
    end else if (multiply_reg && !multiply_done) begin
      if (multiplier_reg[0]) product_reg <= product_reg + multiplicand_reg;
      multiplier_reg   <= {1'b0, multiplier_reg[7:1]};
      multiplicand_reg <= {multiplicand_reg[PRODUCT_W-2:0], 1'b0};
    end
  end

  // Port readies and outputs come from flops, so no port path runs through the admission logic
  // or a queue's read multiplexer.

  reg ports_open_reg;

  always @(posedge clk) begin
    if (rst) ports_open_reg <= 1'b0;
    else ports_open_reg <= init_done;
  end

  wire ports_open = !rst && ports_open_reg;
  wire in_pctl_valid;
  wire in_pctl_ready;
  wire [`BLN_PCTL_W-1:0] in_pctl_data;
  wire in_sop_valid;
  wire in_sop_ready;
  wire [NOTE_W-1:0] in_sop_data;
  wire in_texp_valid;
  wire in_texp_ready;
  wire [SLOT_W-1:0] in_texp_slot;
  wire pctl_buffer_ready;
  wire sop_buffer_ready;
  wire texp_buffer_ready;

  assign s_pctl_ready = ports_open && pctl_buffer_ready;
  assign s_sop_ready  = ports_open && sop_buffer_ready;
  assign s_texp_ready = ports_open && texp_buffer_ready;

  // Peer control waits in a two-entry queue. Its output is a multiplexer on flops and taking it
  // moves only a pointer, so the admission decision drives no data enables.
  /* verilator lint_off PINCONNECTEMPTY */
  bln_fifo #(
      .WIDTH(`BLN_PCTL_W),
      .DEPTH(2)
  ) u_pctl_in (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_pctl_valid && s_pctl_ready),
      .s_ready(pctl_buffer_ready),
      .s_data (s_pctl_data),
      .m_valid(in_pctl_valid),
      .m_ready(in_pctl_ready),
      .m_data (in_pctl_data),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  bln_bypass_buffer #(
      .WIDTH(NOTE_W)
  ) u_sop_in (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_sop_valid && s_sop_ready),
      .s_ready(sop_buffer_ready),
      .s_data (s_sop_data),
      .m_valid(in_sop_valid),
      .m_ready(in_sop_ready),
      .m_data (in_sop_data)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  bln_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(2)
  ) u_texp_in (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_texp_valid && s_texp_ready),
      .s_ready(texp_buffer_ready),
      .s_data (s_texp_slot),
      .m_valid(in_texp_valid),
      .m_ready(in_texp_ready),
      .m_data (in_texp_slot),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  bln_outbound_live #(
      .NOTE_DEPTH  (NOTE_DEPTH),
      .CPL_DEPTH   (CPL_DEPTH),
      .CREQ_DEPTH  (CREQ_DEPTH),
      .SRES_DEPTH  (SRES_DEPTH),
      .TARM_DEPTH  (TARM_DEPTH),
      .RTX_DEPTH   (RTX_DEPTH),
      .RESEND_DEPTH(RESEND_DEPTH),
      .DATA_TRANSIT_DEPTH(DATA_TRANSIT_DEPTH),
      .RETX_TRANSIT_DEPTH(RETX_TRANSIT_DEPTH),
      .PROBE_TRANSIT_DEPTH(PROBE_TRANSIT_DEPTH)
  ) u_live (
      .clk                (clk),
      .rst                (rst),
      .enable             (fl_init_done),
      .cfg_unsched_bytes  (cfg_unsched_bytes),
      .cfg_backoff        (backoff_reg),
      .cfg_busy_limit     (cfg_busy_limit),
      .cfg_probe_timeout  (probe_timeout_reg),
      .cfg_short_timeout  (short_timeout_reg),
      .cfg_give_up        (give_up_reg),
      .now                (now),
      .cfg_incarnation    (cfg_incarnation),
      .rx_oldest          (rx_oldest),
      .pctl_tick          (pctl_tick),
      .init_done          (live_init_done),
      .s_pctl_valid       (in_pctl_valid),
      .s_pctl_ready       (in_pctl_ready),
      .s_pctl_data        (in_pctl_data),
      .s_sop_valid        (in_sop_valid),
      .s_sop_ready        (in_sop_ready),
      .s_sop_data         (in_sop_data),
      .s_texp_valid       (in_texp_valid),
      .s_texp_ready       (in_texp_ready),
      .s_texp_slot        (in_texp_slot),
      .retx_valid         (retx_valid),
      .retx_take          (retx_take),
      .retx_slot          (retx_slot),
      .retx_gen           (retx_gen),
      .retx_msn_low       (retx_msn_low),
      .retx_offset        (retx_offset),
      .retx_urgent        (retx_urgent),
      .hot_candidate_valid(hot_candidate_valid),
      .hot_candidate_slot (hot_candidate_slot),
      .hot_request        (hot_request),
      .hot_state          (hot_state),
      .hot_gen            (hot_gen),
      .hot_msn_low        (hot_msn_low),
      .hot_valid          (hot_valid),
      .hot_we             (hot_we),
      .hot_slot           (hot_slot),
      .hot_state_wdata    (hot_state_wdata),
      .hot_gen_wdata      (hot_gen_wdata),
      .hot_msn_low_wdata  (hot_msn_low_wdata),
      .desc_read          (desc_read),
      .desc_addr          (desc_addr),
      .desc_rdata         (desc_rdata),
      .cookie_read        (cookie_read),
      .cookie_addr        (cookie_addr),
      .cookie_rdata       (cookie_rdata),
      .free_push          (free_push),
      .free_slot          (free_slot),
      .note_count         ({1'b0, note_count_next}),
      .cpl_count          ({2'b00, cpl_count_next}),
      .creq_count         ({2'b00, creq_count_next}),
      .sres_count         ({2'b00, sres_count_next}),
      .tarm_count         ({2'b00, tarm_count_next}),
      .rtx_count          ({3'b000, rtx_count_next}),
      .resend_count       (resend_count),
      .data_transit_count ({1'b0, data_transit_count_next}),
      .retx_transit_count ({2'b00, retx_transit_count_next}),
      .probe_transit_count({1'b0, probe_transit_count_next}),
      .transit_lookup_slot(transit_lookup_slot),
      .transit_held       (transit_held),
      .transit_mark       (transit_mark),
      .transit_mark_slot  (transit_mark_slot),
      .intake_note_room   (intake_note_room),
      .note_push          (live_note_push),
      .note_data          (live_note_data),
      .cpl_push           (cpl_push),
      .cpl_data           (cpl_data),
      .cpl_handle         (cpl_handle),
      .creq_push          (creq_push),
      .creq_data          (creq_data),
      .sres_push          (sres_push),
      .sres_data          (sres_data),
      .tarm_push          (tarm_push),
      .tarm_slot          (tarm_slot),
      .tarm_deadline      (tarm_deadline),
      .rtx_push           (rtx_push),
      .rtx_data           (rtx_data),
      .resend_push        (resend_push),
      .resend_slot        (resend_slot),
      .resend_gen         (resend_gen),
      .resend_msn_low     (resend_msn_low),
      .resend_offset      (resend_offset),
      .resend_end         (resend_end),
      .resend_urgent      (resend_urgent),
      .busy               (live_busy),
      .ev_ctrl_dropped    (ev_ctrl_dropped)
  );

  // output queues; their ready is left open because room is checked before admission

  /* verilator lint_off PINCONNECTEMPTY */
  bln_output_queue #(
      .WIDTH(NOTE_W),
      .DEPTH(NOTE_DEPTH)
  ) u_note_fifo (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (live_note_push || notify_push),
      .s_ready   (),
      .s_data    (live_note_push ? live_note_data : notify_data),
      .m_valid   (m_note_valid),
      .m_ready   (m_note_ready),
      .m_data    (m_note_data),
      .count     (note_count),
      .count_next(note_count_next)
  );

  bln_output_queue #(
      .WIDTH(`BLN_CPL_W + 16),
      .DEPTH(CPL_DEPTH)
  ) u_cpl_fifo (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (cpl_push),
      .s_ready   (),
      .s_data    ({cpl_handle, cpl_data}),
      .m_valid   (cpl_queue_valid),
      .m_ready   (cpl_queue_ready),
      .m_data    ({cpl_queue_handle, cpl_queue_data}),
      .count     (cpl_count),
      .count_next(cpl_count_next)
  );

  bln_output_queue #(
      .WIDTH(`BLN_CREQ_W),
      .DEPTH(CREQ_DEPTH)
  ) u_creq_fifo (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (creq_push),
      .s_ready   (),
      .s_data    (creq_data),
      .m_valid   (m_creq_valid),
      .m_ready   (m_creq_ready),
      .m_data    (m_creq_data),
      .count     (creq_count),
      .count_next(creq_count_next)
  );

  bln_output_queue #(
      .WIDTH(SRES_W),
      .DEPTH(SRES_DEPTH)
  ) u_sres_fifo (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (sres_push),
      .s_ready   (),
      .s_data    (sres_data),
      .m_valid   (m_sres_valid),
      .m_ready   (m_sres_ready),
      .m_data    (m_sres_data),
      .count     (sres_count),
      .count_next(sres_count_next)
  );
  bln_output_queue #(
      .WIDTH(SRES_W),
      .DEPTH(RTX_DEPTH)
  ) u_rtx_fifo (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (rtx_push),
      .s_ready   (),
      .s_data    (rtx_data),
      .m_valid   (m_rtx_valid),
      .m_ready   (m_rtx_ready),
      .m_data    (m_rtx_data),
      .count     (rtx_count),
      .count_next(rtx_count_next)
  );

  bln_output_queue #(
      .WIDTH(SLOT_W + TIME_W),
      .DEPTH(TARM_DEPTH)
  ) u_tarm_fifo (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (tarm_push),
      .s_ready   (),
      .s_data    ({tarm_deadline, tarm_slot}),
      .m_valid   (m_tarm_valid),
      .m_ready   (m_tarm_ready),
      .m_data    ({m_tarm_deadline, m_tarm_slot}),
      .count     (tarm_count),
      .count_next(tarm_count_next)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // packets of the table still in the transmit path
  wire probe_push = creq_push && creq_data[`BLN_CREQ_FLAG_PROBE];
  wire [15:0] probe_handle = creq_data[`BLN_CREQ_HANDLE];

  assign transit_held = data_slot_hit || retx_slot_hit || probe_slot_hit;

  bln_outbound_transit #(
      .DEPTH    (DATA_TRANSIT_DEPTH),
      .WITH_DESC(1)
  ) u_data_transit (
      .clk             (clk),
      .rst             (rst),
      .push            (sres_push && !sres_data[`BLN_SRES_VOID]),
      .push_slot       (sres_data[`BLN_SRES_SLOT]),
      .push_gen        (sres_data[`BLN_SRES_GEN]),
      .header_left     (tx_left[`BLN_LEFT_DATA_HDR]),
      .desc_left       (tx_left[`BLN_LEFT_DATA_DESC]),
      .slot_lookup     (transit_lookup_slot),
      .slot_hit        (data_slot_hit),
      .mark            (transit_mark),
      .mark_slot       (transit_mark_slot),
      .head_lookup_slot(cpl_queue_handle[SLOT_W-1:0]),
      .head_lookup_gen (cpl_queue_handle[15:SLOT_W]),
      .head_hit        (data_head_hit),
      .hold_lookup_slot(cpl_hold_handle_reg[SLOT_W-1:0]),
      .hold_lookup_gen (cpl_hold_handle_reg[15:SLOT_W]),
      .hold_hit        (data_hold_hit),
      .park_lookup_slot(cpl_park_handle_reg[SLOT_W-1:0]),
      .park_lookup_gen (cpl_park_handle_reg[15:SLOT_W]),
      .park_hit        (data_park_hit),
      .count           (data_transit_count),
      .count_next      (data_transit_count_next)
  );

  bln_outbound_transit #(
      .DEPTH    (RETX_TRANSIT_DEPTH),
      .WITH_DESC(1)
  ) u_retx_transit (
      .clk             (clk),
      .rst             (rst),
      .push            (rtx_push),
      .push_slot       (rtx_data[`BLN_SRES_SLOT]),
      .push_gen        (rtx_data[`BLN_SRES_GEN]),
      .header_left     (tx_left[`BLN_LEFT_RETX_HDR]),
      .desc_left       (tx_left[`BLN_LEFT_RETX_DESC]),
      .slot_lookup     (transit_lookup_slot),
      .slot_hit        (retx_slot_hit),
      .mark            (transit_mark),
      .mark_slot       (transit_mark_slot),
      .head_lookup_slot(cpl_queue_handle[SLOT_W-1:0]),
      .head_lookup_gen (cpl_queue_handle[15:SLOT_W]),
      .head_hit        (retx_head_hit),
      .hold_lookup_slot(cpl_hold_handle_reg[SLOT_W-1:0]),
      .hold_lookup_gen (cpl_hold_handle_reg[15:SLOT_W]),
      .hold_hit        (retx_hold_hit),
      .park_lookup_slot(cpl_park_handle_reg[SLOT_W-1:0]),
      .park_lookup_gen (cpl_park_handle_reg[15:SLOT_W]),
      .park_hit        (retx_park_hit),
      .count           (retx_transit_count),
      .count_next      (retx_transit_count_next)
  );

  bln_outbound_transit #(
      .DEPTH    (PROBE_TRANSIT_DEPTH),
      .WITH_DESC(0)
  ) u_probe_transit (
      .clk             (clk),
      .rst             (rst),
      .push            (probe_push),
      .push_slot       (probe_handle[SLOT_W-1:0]),
      .push_gen        (probe_handle[15:SLOT_W]),
      .header_left     (tx_left[`BLN_LEFT_PROBE]),
      .desc_left       (1'b0),
      .slot_lookup     (transit_lookup_slot),
      .slot_hit        (probe_slot_hit),
      .mark            (transit_mark),
      .mark_slot       (transit_mark_slot),
      .head_lookup_slot(cpl_queue_handle[SLOT_W-1:0]),
      .head_lookup_gen (cpl_queue_handle[15:SLOT_W]),
      .head_hit        (unused_probe_head_hit),
      .hold_lookup_slot(cpl_hold_handle_reg[SLOT_W-1:0]),
      .hold_lookup_gen (cpl_hold_handle_reg[15:SLOT_W]),
      .hold_hit        (unused_probe_hold_hit),
      .park_lookup_slot(cpl_park_handle_reg[SLOT_W-1:0]),
      .park_lookup_gen (cpl_park_handle_reg[15:SLOT_W]),
      .park_hit        (unused_probe_park_hit),
      .count           (probe_transit_count),
      .count_next      (probe_transit_count_next)
  );

  // A completion leaves through a hold register, which offers it only once no DATA packet or
  // retransmission of its slot and generation is left in the transmit path. One that has to
  // wait moves to a park register, so that the completions behind it can pass. Nothing of a
  // finished generation is pushed again, so a wait ends for good once it has ended. The queue
  // head is looked up beside the hold register, so the ready input only picks between the two.
  reg cpl_hold_valid_reg;
  reg cpl_hold_clear_reg;
  reg [`BLN_CPL_W-1:0] cpl_hold_data_reg;
  reg cpl_park_valid_reg;
  reg cpl_park_clear_reg;
  reg [`BLN_CPL_W-1:0] cpl_park_data_reg;
  reg cpl_offer_hold_reg;
  reg cpl_offer_park_reg;

  wire cpl_head_in_transit = data_head_hit || retx_head_hit;
  wire cpl_in_transit = data_hold_hit || retx_hold_hit;
  wire cpl_park_in_transit = data_park_hit || retx_park_hit;

  // an offer stays until it is taken
  wire cpl_park_ready = cpl_park_valid_reg && cpl_park_clear_reg;
  wire cpl_hold_ready = cpl_hold_valid_reg && cpl_hold_clear_reg;
  wire cpl_offer_park = cpl_offer_park_reg || (!cpl_offer_hold_reg && cpl_park_ready);
  wire cpl_offer_hold = cpl_offer_hold_reg ||
      (!cpl_offer_park_reg && !cpl_park_ready && cpl_hold_ready);
  wire cpl_taken = m_cpl_valid && m_cpl_ready;

  wire cpl_to_park = cpl_hold_valid_reg && !cpl_hold_clear_reg && !cpl_park_valid_reg;
  wire cpl_hold_free = !cpl_hold_valid_reg || (cpl_taken && cpl_offer_hold) || cpl_to_park;
  assign cpl_queue_ready = cpl_hold_free;
  wire cpl_load = cpl_queue_valid && cpl_hold_free;

  always @(posedge clk) begin
    if (rst) begin
      cpl_hold_valid_reg <= 1'b0;
      cpl_hold_clear_reg <= 1'b0;
      cpl_park_valid_reg <= 1'b0;
      cpl_park_clear_reg <= 1'b0;
      cpl_offer_hold_reg <= 1'b0;
      cpl_offer_park_reg <= 1'b0;
    end else begin
      if (cpl_hold_free) cpl_hold_valid_reg <= cpl_queue_valid;
      cpl_hold_clear_reg <= cpl_load ? !cpl_head_in_transit : cpl_hold_clear_reg || !cpl_in_transit;

      if (cpl_to_park) cpl_park_valid_reg <= 1'b1;
      else if (cpl_taken && cpl_offer_park) cpl_park_valid_reg <= 1'b0;
      cpl_park_clear_reg <= cpl_to_park ? !cpl_in_transit :
          cpl_park_clear_reg || !cpl_park_in_transit;

      cpl_offer_hold_reg <= cpl_offer_hold && !m_cpl_ready;
      cpl_offer_park_reg <= cpl_offer_park && !m_cpl_ready;
    end
  end

  always @(posedge clk) begin
    if (cpl_load) begin
      cpl_hold_handle_reg <= cpl_queue_handle;
      cpl_hold_data_reg   <= cpl_queue_data;
    end
    if (cpl_to_park) begin
      cpl_park_handle_reg <= cpl_hold_handle_reg;
      cpl_park_data_reg   <= cpl_hold_data_reg;
    end
  end

  assign m_cpl_valid = cpl_offer_hold || cpl_offer_park;
  assign m_cpl_data  = cpl_offer_park ? cpl_park_data_reg : cpl_hold_data_reg;

  // packets in transit, kept in one flop for the busy output
  reg transit_busy_reg;

  always @(posedge clk) begin
    if (rst) transit_busy_reg <= 1'b0;
    else
      transit_busy_reg <= (data_transit_count_next != 5'd0) || (retx_transit_count_next != 4'd0) ||
          (probe_transit_count_next != 5'd0);
  end

  // take ticks of the headers still in the receive path
  bln_receive_age u_receive_age (
      .clk            (clk),
      .rst            (rst),
      .now            (now),
      .rx_taken       (rx_taken),
      .rx_exit        (rx_exit),
      .rx_exit_control(rx_exit_control),
      .lane_take      (in_pctl_valid && in_pctl_ready),
      .oldest         (rx_oldest),
      .lane_tick      (pctl_tick)
  );

  assign init_done = fl_init_done && live_init_done;
  assign busy = desc_pending || cookie_pending || notify_pending || live_busy ||
      in_pctl_valid || !sop_buffer_ready || in_texp_valid || m_note_valid ||
      cpl_queue_valid || cpl_hold_valid_reg || cpl_park_valid_reg || m_creq_valid || m_sres_valid || m_tarm_valid ||
      m_rtx_valid || resend_busy || transit_busy_reg;

endmodule
