`include "bln_defs.vh"

module bln_rx_classifier (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       cfg_enable,
    input  wire [   `BLN_EP_ID_W-1:0] cfg_local_id,
    input  wire [     `BLN_INC_W-1:0] cfg_incarnation,
    input  wire [ `BLN_MSG_LEN_W-1:0] cfg_unsched_bytes,
    input  wire [               10:0] cfg_inbound_limit,
    input  wire                       sched_room,
    input  wire [    `BLN_TIME_W-1:0] cfg_hole_timeout,
    input  wire [    `BLN_TIME_W-1:0] now,
    // header bits 511:264 are reserved and ignored, tuser 31:29 carry nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `BLN_HDR_W-1:0] s_axis_rx_hdr_tdata,
    input  wire [`BLN_RX_TUSER_W-1:0] s_axis_rx_hdr_tuser,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       s_axis_rx_hdr_tvalid,
    output wire                       s_axis_rx_hdr_tready,
    output wire                       m_iop_valid,
    input  wire                       m_iop_ready,
    output wire [     `BLN_IOP_W-1:0] m_iop_data,
    input  wire                       s_rel_valid,
    output wire                       s_rel_ready,
    // the msn of a release is not needed, location and slot name the entry
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `BLN_REL_W-1:0] s_rel_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       m_pctl_valid,
    input  wire                       m_pctl_ready,
    output wire [    `BLN_PCTL_W-1:0] m_pctl_data,
    output wire                       m_creq_valid,
    input  wire                       m_creq_ready,
    output wire [    `BLN_CREQ_W-1:0] m_creq_data,
    output wire                       m_rxd_valid,
    input  wire                       m_rxd_ready,
    output wire [     `BLN_RXD_W-1:0] m_rxd_data,
    output wire                       m_cpl_valid,
    input  wire                       m_cpl_ready,
    output wire [     `BLN_CPL_W-1:0] m_cpl_data,
    output wire                       init_done,
    output wire                       busy,
    output wire [               10:0] live_count,
    output wire [    `BLN_MALF_N-1:0] ev_malformed,
    output wire                       ev_inc_mismatch,
    output wire                       ev_stale_inc,
    output wire                       ev_busy_sent,
    output wire                       ev_ctrl_dropped,
    output wire                       ev_data_dropped,
    output wire                       ev_rx_header,
    output wire                       rx_exit,
    output wire                       rx_exit_control
);

  localparam HDR_KEEP = 264;
  localparam TUSER_KEEP = 29;
  localparam HOLD_W = HDR_KEEP + TUSER_KEEP;
  localparam STAGES = 4;
  localparam MSN_W = `BLN_MSN_W;
  localparam INC_W = `BLN_INC_W;
  localparam KEY_W = `BLN_KEY_W;
  localparam SLOT_W = `BLN_SLOT_W;
  localparam LOC_W = `BLN_LOC_W;
  localparam SRC_W = `BLN_EP_ID_W;
  localparam INDEX_W = 9;
  localparam CAM_ENTRIES = 16;
  localparam ENTRY_W = 1 + KEY_W + MSN_W + INC_W + SLOT_W;
  localparam FIFO_DEPTH = 16;
  localparam COUNT_W = 5;
  localparam [COUNT_W-1:0] FIFO_LIMIT = FIFO_DEPTH;
  localparam [`BLN_MSG_LEN_W-1:0] SINGLE_LIMIT = `BLN_MTU;
  localparam TUSER_LO = HDR_KEEP;
  localparam SRC_LO = 16;
  localparam WORD_LO = 86;
  localparam WORD_INDEX_W = `BLN_WINDOW_LOG2 - 6;

  integer stage;

  // input
  wire [HOLD_W-1:0] skid_data;
  wire skid_valid;
  wire skid_ready;
  wire skid_s_ready;
  reg hdr_ready_reg;
  wire hdr_take = s_axis_rx_hdr_tvalid && s_axis_rx_hdr_tready;

  bln_skid_buffer #(
      .WIDTH(HOLD_W)
  ) u_input (
      .clk    (clk),
      .rst    (rst),
      .s_valid(hdr_take),
      .s_ready(skid_s_ready),
      .s_data ({s_axis_rx_hdr_tuser[TUSER_KEEP-1:0], s_axis_rx_hdr_tdata[HDR_KEEP-1:0]}),
      .m_valid(skid_valid),
      .m_ready(skid_ready),
      .m_data (skid_data)
  );

  // The ready is decided a cycle ahead from the init flag and the skid buffer's next state, so
  // only the enable register and reset gate it at the port. The skid buffer is empty whenever
  // the ready is high, so a taken beat always has a place.
  wire skid_full_next = skid_valid && !skid_ready && (!skid_s_ready || hdr_take);

  always @(posedge clk) begin
    if (rst) hdr_ready_reg <= 1'b0;
    else hdr_ready_reg <= init_done && !skid_full_next;
  end

  assign s_axis_rx_hdr_tready = hdr_ready_reg && cfg_enable && !rst;

  reg ev_rx_header_reg;
  always @(posedge clk) begin
    if (rst) ev_rx_header_reg <= 1'b0;
    else ev_rx_header_reg <= s_axis_rx_hdr_tvalid && s_axis_rx_hdr_tready;
  end
  assign ev_rx_header = ev_rx_header_reg;

  // pipeline registers, stage k at [(k-1)*W +: W]
  reg [STAGES:1] valid_reg;
  reg [STAGES:1] release_reg;
  reg [STAGES:1] peer_op_reg;
  reg [STAGES:1] lookup_op_reg;
  reg [STAGES:1] insert_op_reg;
  reg [STAGES:1] single_reg;
  reg [STAGES*HOLD_W-1:0] hold_reg;
  reg [STAGES*SLOT_W-1:0] rel_slot_reg;
  reg [STAGES*LOC_W-1:0] rel_loc_reg;
  reg [STAGES*INDEX_W-1:0] index0_reg;
  reg [STAGES*INDEX_W-1:0] index1_reg;
  reg [STAGES*INC_W-1:0] lookup_inc_reg;

  // each stage reads only the fields it needs from the held header
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HOLD_W-1:0] hold1 = hold_reg[0*HOLD_W+:HOLD_W];
  wire [HOLD_W-1:0] hold2 = hold_reg[1*HOLD_W+:HOLD_W];
  wire [HOLD_W-1:0] hold3 = hold_reg[2*HOLD_W+:HOLD_W];
  wire [HOLD_W-1:0] hold4 = hold_reg[3*HOLD_W+:HOLD_W];
  wire [TUSER_KEEP-1:0] tuser1 = hold1[TUSER_LO+:TUSER_KEEP];
  wire [TUSER_KEEP-1:0] tuser3 = hold3[TUSER_LO+:TUSER_KEEP];
  wire [TUSER_KEEP-1:0] tuser4 = hold4[TUSER_LO+:TUSER_KEEP];
  /* verilator lint_on UNUSEDSIGNAL */

  wire [SRC_W-1:0] src1 = hold1[SRC_LO+:SRC_W];
  wire [SRC_W-1:0] src2 = hold2[SRC_LO+:SRC_W];
  wire [SRC_W-1:0] src3 = hold3[SRC_LO+:SRC_W];
  wire [SRC_W-1:0] src4 = hold4[SRC_LO+:SRC_W];
  wire [WORD_INDEX_W-1:0] word1 = hold1[WORD_LO+:WORD_INDEX_W];
  wire [WORD_INDEX_W-1:0] word2 = hold2[WORD_LO+:WORD_INDEX_W];
  wire [WORD_INDEX_W-1:0] word3 = hold3[WORD_LO+:WORD_INDEX_W];
  wire [MSN_W-1:0] msn2 = hold2[`BLN_HDR_MSN];
  wire [MSN_W-1:0] msn3 = hold3[`BLN_HDR_MSN];
  wire [MSN_W-1:0] msn4 = hold4[`BLN_HDR_MSN];
  wire [INC_W-1:0] inc2 = hold2[`BLN_HDR_SRC_INC];
  wire [INC_W-1:0] inc3 = hold3[`BLN_HDR_SRC_INC];
  wire [INC_W-1:0] inc4 = hold4[`BLN_HDR_SRC_INC];

  // admission
  wire [HOLD_W-1:0] head = skid_data;
  wire [3:0] head_type = head[`BLN_HDR_TYPE];
  wire [7:0] head_code = head[`BLN_HDR_CODE];
  wire head_receiver = head[`BLN_HDR_FLAG_RECEIVER];
  wire head_data = (head_type == `BLN_TYPE_DATA);
  wire head_single = head_data && (head[`BLN_HDR_OFFSET] == 0) &&
                     (head[`BLN_HDR_MSG_LEN] <= {{(32 - `BLN_MSG_LEN_W) {1'b0}}, SINGLE_LIMIT});
  wire head_sender_ack = (head_type == `BLN_TYPE_ACK) && !head_receiver;
  wire head_unknown = head_sender_ack && (head_code == `BLN_ACK_UNKNOWN);
  wire head_peer_op = head_data || (head_sender_ack && head_code == `BLN_ACK_ABORTED);
  wire head_insert_op = head_data && !head_single;
  wire head_lookup_op = head_insert_op || (head_sender_ack && (head_code == `BLN_ACK_ABORTED || head_unknown)) ||
                        ((head_type == `BLN_TYPE_BUSY) && !head_receiver && head_code == `BLN_BUSY_NOT_SENT);
  // a sender's unknown answer names the message by the incarnation it was numbered under
  wire [INC_W-1:0] head_lookup_inc = head_unknown ? head[`BLN_HDR_ECHO_INC] : head[`BLN_HDR_SRC_INC];
  wire [SRC_W-1:0] head_src = head[SRC_LO+:SRC_W];
  wire [9:0] head_msn = head[80+:10];
  wire [INDEX_W-1:0] head_src_reversed = {
    head_src[0], head_src[1], head_src[2], head_src[3], head_src[4], head_src[5], head_src[6], head_src[7], head_src[8]
  };
  wire [INDEX_W-1:0] head_msn_reversed = {
    head_msn[0], head_msn[1], head_msn[2], head_msn[3], head_msn[4], head_msn[5], head_msn[6], head_msn[7], head_msn[8]
  };
  // bank 0 spreads consecutive src ids, bank 1 ids at a power-of-two stride, over the bits that low msns leave
  wire [INDEX_W-1:0] head_index0 = head_msn[8:0] ^ {head_src_reversed[7:0], head_src_reversed[8]} ^
                                   {head_src_reversed[3:0], head_src_reversed[8:4]} ^
                                   {head_src[9], head_msn[9], 7'd0};
  wire [INDEX_W-1:0] head_index1 = head_msn_reversed ^ {head_src[6:0], head_src[8:7]} ^ {head_src[2:0], head_src[8:3]} ^
                                   {4'd0, head_msn[9], 3'd0, head_src[9]};

  // The table writes at stage 4 are posted and drain in cycles without a read. An operation that may write
  // enters only while each buffer has room for the writes of all operations ahead of it and its own, so a
  // buffer never overflows, and a refused header leaves the free cycle that drains it. Operations count by
  // kind rather than decision, and the room is decided a cycle ahead from the next buffer and stage state,
  // to keep both off the ready paths.
  wire [`BLN_POSTED_COUNT_W-1:0] row_held_next;
  wire [`BLN_POSTED_COUNT_W-1:0] word_held_next;
  wire [4*`BLN_POSTED_COUNT_W-1:0] way_held_next;
  wire [STAGES-1:1] peer_may_write = valid_reg[STAGES-1:1] & peer_op_reg[STAGES-1:1];
  wire [STAGES-1:1] lookup_may_write = valid_reg[STAGES-1:1] & (release_reg[STAGES-1:1] | insert_op_reg[STAGES-1:1]);
  wire peer_writer_taken;
  wire lookup_writer_taken;
  wire [2:0] peer_writers_next = {2'd0, peer_may_write[1]} + {2'd0, peer_may_write[2]} +
                                 {2'd0, peer_may_write[3]} + {2'd0, peer_writer_taken};
  wire [2:0] lookup_writers_next = {2'd0, lookup_may_write[1]} + {2'd0, lookup_may_write[2]} +
                                   {2'd0, lookup_may_write[3]} + {2'd0, lookup_writer_taken};

  function buffer_room;
    input [`BLN_POSTED_COUNT_W-1:0] held;
    input [2:0] writers;
    begin
      buffer_room = ({1'b0, held} + {1'b0, writers}) < `BLN_POSTED_ENTRIES;
    end
  endfunction

  reg peer_room_reg;
  reg lookup_room_reg;
  always @(posedge clk) begin
    if (rst) begin
      peer_room_reg   <= 1'b0;
      lookup_room_reg <= 1'b0;
    end else begin
      peer_room_reg <= buffer_room(row_held_next, peer_writers_next) && buffer_room(word_held_next, peer_writers_next);
      lookup_room_reg <= buffer_room(
          way_held_next[0+:`BLN_POSTED_COUNT_W], lookup_writers_next
      ) && buffer_room(
          way_held_next[1*`BLN_POSTED_COUNT_W+:`BLN_POSTED_COUNT_W], lookup_writers_next
      ) && buffer_room(
          way_held_next[2*`BLN_POSTED_COUNT_W+:`BLN_POSTED_COUNT_W], lookup_writers_next
      ) && buffer_room(
          way_held_next[3*`BLN_POSTED_COUNT_W+:`BLN_POSTED_COUNT_W], lookup_writers_next
      );
    end
  end

  // every header in flight may push once to every queue
  reg [2:0] headers_in_flight;
  always @(*) begin
    headers_in_flight = 3'd0;
    for (stage = 1; stage <= STAGES; stage = stage + 1)
    headers_in_flight = headers_in_flight + {2'd0, valid_reg[stage] && !release_reg[stage]};
  end
  wire [COUNT_W-1:0] iop_count;
  wire [COUNT_W-1:0] pctl_count;
  wire [COUNT_W-1:0] creq_count;
  wire [COUNT_W-1:0] rxd_count;
  wire [COUNT_W-1:0] cpl_count;
  wire [COUNT_W:0] flight_wide = {3'd0, headers_in_flight};
  wire queues_have_room = ({1'b0, iop_count} + flight_wide < {1'b0, FIFO_LIMIT}) &&
                          ({1'b0, pctl_count} + flight_wide < {1'b0, FIFO_LIMIT}) &&
                          ({1'b0, creq_count} + flight_wide < {1'b0, FIFO_LIMIT}) &&
                          ({1'b0, rxd_count} + flight_wide < {1'b0, FIFO_LIMIT});

  wire head_ports_free = !(head_peer_op && !peer_room_reg) && !(head_insert_op && !lookup_room_reg);
  wire release_take = s_rel_valid && init_done && lookup_room_reg;
  wire head_take = skid_valid && init_done && !s_rel_valid && queues_have_room && head_ports_free;
  wire take = release_take || head_take;

  // the timebase as a header enters, so that the hole age starts from a flop of this unit and not from a
  // port. Loading it only with a header keeps it still while the block is idle.
  reg [`BLN_TIME_W-1:0] now_reg;

  always @(posedge clk) begin
    if (rst) now_reg <= {`BLN_TIME_W{1'b0}};
    else if (head_take && (now_reg != now)) now_reg <= now;
  end

  assign peer_writer_taken = head_take && head_peer_op;
  assign lookup_writer_taken = release_take || (head_take && head_insert_op);

  assign s_rel_ready = release_take;
  assign skid_ready = head_take;

  // stage shift
  always @(posedge clk) begin
    if (rst) valid_reg <= {STAGES{1'b0}};
    else valid_reg <= {valid_reg[STAGES-1:1], take};
  end

  always @(posedge clk) begin
    if (take) begin
      release_reg[1]           <= release_take;
      peer_op_reg[1]           <= !release_take && head_peer_op;
      lookup_op_reg[1]         <= !release_take && head_lookup_op;
      insert_op_reg[1]         <= !release_take && head_insert_op;
      single_reg[1]            <= head_single;
      hold_reg[0+:HOLD_W]      <= head;
      rel_slot_reg[0+:SLOT_W]  <= s_rel_data[`BLN_REL_SLOT];
      rel_loc_reg[0+:LOC_W]    <= s_rel_data[`BLN_REL_LOC];
      index0_reg[0+:INDEX_W]   <= head_index0;
      index1_reg[0+:INDEX_W]   <= head_index1;
      lookup_inc_reg[0+:INC_W] <= head_lookup_inc;
    end
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      if (valid_reg[stage-1]) begin
        release_reg[stage]                     <= release_reg[stage-1];
        peer_op_reg[stage]                     <= peer_op_reg[stage-1];
        lookup_op_reg[stage]                   <= lookup_op_reg[stage-1];
        insert_op_reg[stage]                   <= insert_op_reg[stage-1];
        single_reg[stage]                      <= single_reg[stage-1];
        hold_reg[(stage-1)*HOLD_W+:HOLD_W]     <= hold_reg[(stage-2)*HOLD_W+:HOLD_W];
        rel_slot_reg[(stage-1)*SLOT_W+:SLOT_W] <= rel_slot_reg[(stage-2)*SLOT_W+:SLOT_W];
        rel_loc_reg[(stage-1)*LOC_W+:LOC_W]    <= rel_loc_reg[(stage-2)*LOC_W+:LOC_W];
        index0_reg[(stage-1)*INDEX_W+:INDEX_W] <= index0_reg[(stage-2)*INDEX_W+:INDEX_W];
        index1_reg[(stage-1)*INDEX_W+:INDEX_W] <= index1_reg[(stage-2)*INDEX_W+:INDEX_W];
        lookup_inc_reg[(stage-1)*INC_W+:INC_W] <= lookup_inc_reg[(stage-2)*INC_W+:INC_W];
      end
    end
  end

  wire peer_read = valid_reg[1] && peer_op_reg[1];
  wire peer_decide = valid_reg[3] && peer_op_reg[3];
  wire [3:1] lookup_valid = valid_reg[3:1] & lookup_op_reg[3:1];
  wire [3:1] release_valid = valid_reg[3:1] & release_reg[3:1];

  // the same peer and seen word one and two stages ahead, compared a stage early
  reg s2_same_peer4_reg;
  reg s2_same_word4_reg;
  always @(posedge clk) begin
    if (valid_reg[1]) begin
      s2_same_peer4_reg <= (src1 == src3);
      s2_same_word4_reg <= (src1 == src3) && (word1 == word3);
    end
  end
  wire s2_same_peer3 = (src2 == src3);
  wire s2_same_word3 = s2_same_peer3 && (word2 == word3);

  // the lookup key of an operation against the entry that the operation two stages ahead may
  // insert, so that the merge of its write a stage later needs no wide compare
  wire [MSN_W-1:0] msn1 = hold1[`BLN_HDR_MSN];
  reg s2_key_match_reg;
  reg s3_key_match_reg;
  always @(posedge clk) begin
    if (valid_reg[1]) s2_key_match_reg <= (src1 == src3) && (msn1 == msn3) && (lookup_inc_reg[0+:INC_W] == inc3);
    if (valid_reg[2]) s3_key_match_reg <= (src2 == src3) && (msn2 == msn3) && (lookup_inc_reg[1*INC_W+:INC_W] == inc3);
  end

  // header checks
  wire parse_malformed;
  wire [3:0] parse_reason;

  bln_rx_parse u_parse (
      .clk          (clk),
      .rst          (rst),
      .cfg_local_id (cfg_local_id),
      .in_valid     (valid_reg[1] && !release_reg[1]),
      .in_header    (hold1[255:0]),
      .in_payload   (tuser1[`BLN_RX_TUSER_PAYLOAD]),
      .out_malformed(parse_malformed),
      .out_reason   (parse_reason)
  );

  reg s3_mismatch_reg;
  always @(posedge clk) begin
    if (valid_reg[2]) s3_mismatch_reg <= (hold2[`BLN_HDR_DST_INC] != cfg_incarnation);
  end

  // peer rows and seen words
  wire peer_init_done;
  wire s3_older;
  wire s3_behind;
  wire s3_in_window;
  wire s3_seen;
  wire s3_timeout;
  wire s3_in_window_after_skip;
  wire d_window;
  wire d_mark;
  wire d_skip;

  bln_peer_window u_peer (
      .clk                    (clk),
      .rst                    (rst),
      .now                    (now_reg),
      .cfg_hole_timeout       (cfg_hole_timeout),
      .init_done              (peer_init_done),
      .s1_read                (peer_read),
      .s1_src                 (src1),
      .s1_word_index          (word1),
      .s2_valid               (valid_reg[2]),
      .s2_word_number         (msn2[MSN_W-1:6]),
      .s2_src_inc             (inc2),
      .s2_same_peer4          (s2_same_peer4_reg),
      .s2_same_word4          (s2_same_word4_reg),
      .s2_same_peer3          (s2_same_peer3),
      .s2_same_word3          (s2_same_word3),
      .s3_src_inc             (inc3),
      .s3_valid               (valid_reg[3]),
      .s3_msn                 (msn3[13:0]),
      .s3_older               (s3_older),
      .s3_behind              (s3_behind),
      .s3_in_window           (s3_in_window),
      .s3_seen                (s3_seen),
      .s3_timeout             (s3_timeout),
      .s3_in_window_after_skip(s3_in_window_after_skip),
      .s3_active              (peer_decide && d_window),
      .s3_mark                (d_mark),
      .s3_skip                (d_skip),
      .s3_src                 (src3),
      .row_held_next          (row_held_next),
      .word_held_next         (word_held_next)
  );

  // lookup banks and cam
  wire [3:0] way_valid;
  wire [3:0] way_match;
  wire [4*SLOT_W-1:0] way_slot;
  wire [CAM_ENTRIES-1:0] cam_valid;
  wire [CAM_ENTRIES-1:0] cam_match;
  wire [CAM_ENTRIES*SLOT_W-1:0] cam_slot;
  wire lookup_init_done;
  reg s4_lookup_write_reg;
  reg s4_insert_reg;
  reg [LOC_W-1:0] s4_loc_reg;
  reg [SLOT_W-1:0] s4_slot_reg;
  wire lookup_writer = valid_reg[4] && s4_lookup_write_reg;
  wire [ENTRY_W-1:0] s4_entry = {s4_slot_reg, inc4, msn4, src4, msn4[9:0], s4_insert_reg};

  bln_lookup #(
      .INDEX_W    (INDEX_W),
      .CAM_ENTRIES(CAM_ENTRIES)
  ) u_lookup (
      .clk          (clk),
      .rst          (rst),
      .init_done    (lookup_init_done),
      .read_lookup  (lookup_valid[1]),
      .read_release (release_valid[1]),
      .read_index0  (index0_reg[0+:INDEX_W]),
      .read_index1  (index1_reg[0+:INDEX_W]),
      .read_loc     (rel_loc_reg[0+:LOC_W]),
      .compare_key  ({src2, msn2[9:0]}),
      .compare_msn  (msn2),
      .compare_inc  (lookup_inc_reg[1*INC_W+:INC_W]),
      .way_valid    (way_valid),
      .way_match    (way_match),
      .way_slot     (way_slot),
      .cam_valid    (cam_valid),
      .cam_match    (cam_match),
      .cam_slot     (cam_slot),
      .write_valid  (lookup_writer),
      .write_loc    (s4_loc_reg),
      .write_entry  (s4_entry),
      .way_held_next(way_held_next)
  );

  wire hit3;
  wire [LOC_W-1:0] hit_loc3;
  wire [SLOT_W-1:0] hit_slot3;
  wire [3:0] occupied3;
  wire release_ok3;

  bln_rx_forward #(
      .INDEX_W    (INDEX_W),
      .CAM_ENTRIES(CAM_ENTRIES)
  ) u_forward (
      .clk          (clk),
      .s2_valid     (valid_reg[2]),
      .s2_lookup    (lookup_valid[2]),
      .s2_release   (release_valid[2]),
      .s2_key_match (s2_key_match_reg),
      .s2_index0    (index0_reg[1*INDEX_W+:INDEX_W]),
      .s2_index1    (index1_reg[1*INDEX_W+:INDEX_W]),
      .s2_rel_loc   (rel_loc_reg[1*LOC_W+:LOC_W]),
      .s2_rel_slot  (rel_slot_reg[1*SLOT_W+:SLOT_W]),
      .way_valid    (way_valid),
      .way_match    (way_match),
      .way_slot     (way_slot),
      .cam_valid    (cam_valid),
      .cam_match    (cam_match),
      .cam_slot     (cam_slot),
      .s3_lookup    (lookup_valid[3]),
      .s3_release   (release_valid[3]),
      .s3_key_match (s3_key_match_reg),
      .s3_index0    (index0_reg[2*INDEX_W+:INDEX_W]),
      .s3_index1    (index1_reg[2*INDEX_W+:INDEX_W]),
      .s3_rel_loc   (rel_loc_reg[2*LOC_W+:LOC_W]),
      .s3_rel_slot  (rel_slot_reg[2*SLOT_W+:SLOT_W]),
      .writer       (lookup_writer),
      .writer_insert(s4_insert_reg),
      .writer_loc   (s4_loc_reg),
      .writer_slot  (s4_slot_reg),
      .hit          (hit3),
      .hit_loc      (hit_loc3),
      .hit_slot     (hit_slot3),
      .occupied     (occupied3),
      .release_ok   (release_ok3)
  );

  // free list and live slots
  wire free_init_done;
  wire free_avail;
  wire [SLOT_W-1:0] free_slot;
  wire decide_alloc;
  wire release_done = valid_reg[4] && release_reg[4];

  bln_free_list u_free (
      .clk      (clk),
      .rst      (rst),
      .init_done(free_init_done),
      .pop      (decide_alloc),
      .avail    (free_avail),
      .slot     (free_slot),
      .push     (release_done),
      .push_slot(rel_slot_reg[3*SLOT_W+:SLOT_W])
  );

  reg  [10:0] live_count_reg;
  wire [10:0] live_up = live_count_reg + 1'b1;
  wire [10:0] live_down = live_count_reg - 1'b1;
  always @(posedge clk) begin
    if (rst) live_count_reg <= 11'd0;
    else if (decide_alloc && !release_done) live_count_reg <= live_up;
    else if (release_done && !decide_alloc) live_count_reg <= live_down;
  end
  assign live_count = live_count_reg;

  assign init_done  = peer_init_done && lookup_init_done && free_init_done;

  // decision at stage 3
  reg cpl_room_reg;
  wire d_iop;
  wire [3:0] d_iop_kind;
  wire [SLOT_W-1:0] d_iop_slot;
  wire [LOC_W-1:0] d_iop_loc;
  wire d_pctl;
  wire d_creq;
  wire [3:0] d_creq_type;
  wire [7:0] d_creq_code;
  wire d_creq_receiver;
  wire d_rxd;
  wire [3:0] d_rxd_kind;
  wire d_cpl;
  wire [`BLN_MALF_N-1:0] d_ev_malformed;
  wire d_ev_mismatch;
  wire d_ev_stale;
  wire d_ev_busy;
  wire d_ev_ctrl_dropped;
  wire d_ev_data_dropped;
  wire d_lookup_write;
  wire d_insert;
  wire [LOC_W-1:0] d_loc;
  wire [SLOT_W-1:0] d_slot;

  bln_rx_decide #(
      .INDEX_W    (INDEX_W),
      .CAM_ENTRIES(CAM_ENTRIES)
  ) u_decide (
      .valid               (valid_reg[3]),
      .is_release          (release_reg[3]),
      .single              (single_reg[3]),
      .malformed           (parse_malformed),
      .reason              (parse_reason),
      .mismatch            (s3_mismatch_reg),
      .header              (hold3[255:0]),
      .payload_present     (tuser3[`BLN_RX_TUSER_PAYLOAD] != 0),
      .rel_loc             (rel_loc_reg[2*LOC_W+:LOC_W]),
      .rel_slot            (rel_slot_reg[2*SLOT_W+:SLOT_W]),
      .index0              (index0_reg[2*INDEX_W+:INDEX_W]),
      .index1              (index1_reg[2*INDEX_W+:INDEX_W]),
      .cfg_inbound_limit   (cfg_inbound_limit),
      .cfg_unsched_bytes   (cfg_unsched_bytes),
      .sched_room          (sched_room),
      .older               (s3_older),
      .behind              (s3_behind),
      .in_window           (s3_in_window),
      .seen                (s3_seen),
      .timeout             (s3_timeout),
      .in_window_after_skip(s3_in_window_after_skip),
      .hit                 (hit3),
      .hit_loc             (hit_loc3),
      .hit_slot            (hit_slot3),
      .occupied            (occupied3),
      .release_ok          (release_ok3),
      .cam_valid           (cam_valid),
      .lookup_writer       (lookup_writer),
      .writer_insert       (s4_insert_reg),
      .writer_cam          (s4_loc_reg[`BLN_LOC_CAM]),
      .writer_cam_index    (s4_loc_reg[3:0]),
      .free_avail          (free_avail),
      .free_slot           (free_slot),
      .live_count          (live_count_reg),
      .releasing           (release_done),
      .cpl_room            (cpl_room_reg),
      .d_iop               (d_iop),
      .d_iop_kind          (d_iop_kind),
      .d_iop_slot          (d_iop_slot),
      .d_iop_loc           (d_iop_loc),
      .d_pctl              (d_pctl),
      .d_creq              (d_creq),
      .d_creq_type         (d_creq_type),
      .d_creq_code         (d_creq_code),
      .d_creq_receiver     (d_creq_receiver),
      .d_rxd               (d_rxd),
      .d_rxd_kind          (d_rxd_kind),
      .d_cpl               (d_cpl),
      .d_ev_malformed      (d_ev_malformed),
      .d_ev_mismatch       (d_ev_mismatch),
      .d_ev_stale          (d_ev_stale),
      .d_ev_busy           (d_ev_busy),
      .d_ev_ctrl_dropped   (d_ev_ctrl_dropped),
      .d_ev_data_dropped   (d_ev_data_dropped),
      .d_window            (d_window),
      .d_mark              (d_mark),
      .d_skip              (d_skip),
      .d_lookup_write      (d_lookup_write),
      .d_insert            (d_insert),
      .d_loc               (d_loc),
      .d_slot              (d_slot),
      .decide_alloc        (decide_alloc)
  );

  // stage 4 registers
  reg s4_iop_reg;
  reg [3:0] s4_iop_kind_reg;
  reg [SLOT_W-1:0] s4_iop_slot_reg;
  reg [LOC_W-1:0] s4_iop_loc_reg;
  reg s4_pctl_reg;
  reg s4_creq_reg;
  reg [3:0] s4_creq_type_reg;
  reg [7:0] s4_creq_code_reg;
  reg s4_creq_receiver_reg;
  reg s4_rxd_reg;
  reg [3:0] s4_rxd_kind_reg;
  reg s4_cpl_reg;
  reg s4_malformed_reg;
  reg [`BLN_MALF_N-1:0] s4_ev_malformed_reg;
  reg s4_ev_mismatch_reg;
  reg s4_ev_stale_reg;
  reg s4_ev_busy_reg;
  reg s4_ev_ctrl_dropped_reg;
  reg s4_ev_data_dropped_reg;

  always @(posedge clk) begin
    if (rst) begin
      s4_iop_reg <= 1'b0;
      s4_pctl_reg <= 1'b0;
      s4_creq_reg <= 1'b0;
      s4_rxd_reg <= 1'b0;
      s4_cpl_reg <= 1'b0;
      s4_ev_malformed_reg <= {`BLN_MALF_N{1'b0}};
      s4_ev_mismatch_reg <= 1'b0;
      s4_ev_stale_reg <= 1'b0;
      s4_ev_busy_reg <= 1'b0;
      s4_ev_ctrl_dropped_reg <= 1'b0;
      s4_ev_data_dropped_reg <= 1'b0;
      s4_lookup_write_reg <= 1'b0;
    end else begin
      s4_iop_reg <= d_iop;
      s4_pctl_reg <= d_pctl;
      s4_creq_reg <= d_creq;
      s4_rxd_reg <= d_rxd;
      s4_cpl_reg <= d_cpl;
      s4_ev_malformed_reg <= d_ev_malformed;
      s4_ev_mismatch_reg <= d_ev_mismatch;
      s4_ev_stale_reg <= d_ev_stale;
      s4_ev_busy_reg <= d_ev_busy;
      s4_ev_ctrl_dropped_reg <= d_ev_ctrl_dropped;
      s4_ev_data_dropped_reg <= d_ev_data_dropped;
      s4_lookup_write_reg <= d_lookup_write;
    end
  end

  always @(posedge clk) begin
    if (valid_reg[3]) begin
      s4_iop_kind_reg <= d_iop_kind;
      s4_iop_slot_reg <= d_iop_slot;
      s4_iop_loc_reg <= d_iop_loc;
      s4_creq_type_reg <= d_creq_type;
      s4_creq_code_reg <= d_creq_code;
      s4_creq_receiver_reg <= d_creq_receiver;
      s4_rxd_kind_reg <= d_rxd_kind;
      s4_malformed_reg <= parse_malformed;
      s4_insert_reg <= d_insert;
      s4_loc_reg <= d_loc;
      s4_slot_reg <= d_slot;
    end
  end

  // The completion queue does not gate the take. The room for a push decided at stage 3 is summed
  // a cycle early into a flop, over the queue, the push at stage 4 and any single-packet DATA at
  // stage 3 whether it pushes or not. Pops are left out, so the flag can only be low too early.
  wire cpl_push_now = valid_reg[4] && s4_cpl_reg;
  wire cpl_push_next = valid_reg[3] && single_reg[3] && !release_reg[3];
  wire [COUNT_W:0] cpl_booked = {1'b0, cpl_count} + {{COUNT_W{1'b0}}, cpl_push_now} +
                                {{COUNT_W{1'b0}}, cpl_push_next};

  always @(posedge clk) begin
    if (rst) cpl_room_reg <= 1'b0;
    else cpl_room_reg <= (cpl_booked < {1'b0, FIFO_LIMIT});
  end

  // a received header leaves the last stage, and whether it went to the peer-control queue
  assign rx_exit = valid_reg[4] && !release_reg[4];
  assign rx_exit_control = valid_reg[4] && s4_pctl_reg;

  // output records and queues

  bln_rx_output #(
      .FIFO_DEPTH(FIFO_DEPTH),
      .COUNT_W   (COUNT_W)
  ) u_output (
      .clk              (clk),
      .rst              (rst),
      .cfg_unsched_bytes(cfg_unsched_bytes),
      .iop_push         (valid_reg[4] && s4_iop_reg),
      .pctl_push        (valid_reg[4] && s4_pctl_reg),
      .creq_push        (valid_reg[4] && s4_creq_reg),
      .rxd_push         (valid_reg[4] && s4_rxd_reg),
      .cpl_push         (valid_reg[4] && s4_cpl_reg),
      .iop_kind         (s4_iop_kind_reg),
      .iop_slot         (s4_iop_slot_reg),
      .iop_loc          (s4_iop_loc_reg),
      .creq_type        (s4_creq_type_reg),
      .creq_code        (s4_creq_code_reg),
      .creq_receiver    (s4_creq_receiver_reg),
      .single           (single_reg[4]),
      .rxd_kind         (s4_rxd_kind_reg),
      .malformed        (s4_malformed_reg),
      .header           (hold4[HDR_KEEP-1:0]),
      .tuser            (tuser4),
      .m_iop_valid      (m_iop_valid),
      .m_iop_ready      (m_iop_ready),
      .m_iop_data       (m_iop_data),
      .m_pctl_valid     (m_pctl_valid),
      .m_pctl_ready     (m_pctl_ready),
      .m_pctl_data      (m_pctl_data),
      .m_creq_valid     (m_creq_valid),
      .m_creq_ready     (m_creq_ready),
      .m_creq_data      (m_creq_data),
      .m_rxd_valid      (m_rxd_valid),
      .m_rxd_ready      (m_rxd_ready),
      .m_rxd_data       (m_rxd_data),
      .m_cpl_valid      (m_cpl_valid),
      .m_cpl_ready      (m_cpl_ready),
      .m_cpl_data       (m_cpl_data),
      .iop_count        (iop_count),
      .pctl_count       (pctl_count),
      .creq_count       (creq_count),
      .rxd_count        (rxd_count),
      .cpl_count        (cpl_count)
  );

  // events and status
  assign ev_malformed = valid_reg[4] ? s4_ev_malformed_reg : {`BLN_MALF_N{1'b0}};
  assign ev_inc_mismatch = valid_reg[4] && s4_ev_mismatch_reg;
  assign ev_stale_inc = valid_reg[4] && s4_ev_stale_reg;
  assign ev_busy_sent = valid_reg[4] && s4_ev_busy_reg;
  assign ev_ctrl_dropped = valid_reg[4] && s4_ev_ctrl_dropped_reg;
  assign ev_data_dropped = valid_reg[4] && s4_ev_data_dropped_reg;

  // a copy of the stage valid bits, because those drive every stage register enable
  reg in_flight_reg;
  always @(posedge clk) begin
    if (rst) in_flight_reg <= 1'b0;
    else in_flight_reg <= take || (|valid_reg[STAGES-1:1]);
  end

  assign busy = in_flight_reg || skid_valid || m_iop_valid || m_pctl_valid || m_creq_valid || (|creq_count) ||
                m_rxd_valid || m_cpl_valid;

endmodule
