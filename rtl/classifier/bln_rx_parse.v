`include "bln_defs.vh"

module bln_rx_parse (
    input  wire                          clk,
    input  wire                          rst,
    input  wire [      `BLN_EP_ID_W-1:0] cfg_local_id,
    input  wire                          in_valid,
    // reserved bits and unchecked fields are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                 255:0] in_header,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`BLN_PAYLOAD_LEN_W-1:0] in_payload,
    output reg                           out_malformed,
    output reg  [                   3:0] out_reason
);

  localparam LEN_W = `BLN_MSG_LEN_W;
  localparam [31:0] MAX_MSG = `BLN_MAX_MSG_BYTES;
  localparam [LEN_W-1:0] MTU = `BLN_MTU;

  wire [3:0] version = in_header[`BLN_HDR_VERSION];
  wire [3:0] pkt_type = in_header[`BLN_HDR_TYPE];
  wire retransmit = in_header[`BLN_HDR_FLAG_RETRANSMIT];
  wire probe = in_header[`BLN_HDR_FLAG_PROBE];
  wire receiver = in_header[`BLN_HDR_FLAG_RECEIVER];
  wire urgent = in_header[`BLN_HDR_FLAG_URGENT];
  wire flags_rsvd = in_header[`BLN_HDR_FLAGS_RSVD];
  wire [15:0] dst_id = in_header[`BLN_HDR_DST_ID];
  wire [15:0] src_inc = in_header[`BLN_HDR_SRC_INC];
  wire [31:0] msg_len = in_header[`BLN_HDR_MSG_LEN];
  wire [31:0] offset = in_header[`BLN_HDR_OFFSET];
  wire [31:0] length = in_header[`BLN_HDR_LENGTH];
  wire [7:0] code = in_header[`BLN_HDR_CODE];

  wire is_data = (pkt_type == `BLN_TYPE_DATA);
  wire is_grant = (pkt_type == `BLN_TYPE_GRANT);
  wire is_resend = (pkt_type == `BLN_TYPE_RESEND);
  wire is_ack = (pkt_type == `BLN_TYPE_ACK);
  wire is_busy = (pkt_type == `BLN_TYPE_BUSY);

  // field checks
  wire version_bad = (version != `BLN_VERSION);
  wire type_bad = !(is_data || is_grant || is_resend || is_ack || is_busy);
  wire [15:0] src_id_field = in_header[`BLN_HDR_SRC_ID];
  wire endpoint_bad = (src_id_field >= `BLN_N_EP) ||
                      (dst_id != {{(16 - `BLN_EP_ID_W) {1'b0}}, cfg_local_id}) || (src_inc == 0);
  wire msg_len_bad = (msg_len == 0) || (msg_len > MAX_MSG);

  reg receiver_expected;
  reg receiver_free;
  always @(*) begin
    receiver_expected = 1'b0;
    receiver_free = 1'b1;
    if (is_data) begin
      receiver_free = 1'b0;
    end else if (is_grant || is_resend) begin
      receiver_expected = 1'b1;
      receiver_free = 1'b0;
    end else if (is_ack && code == `BLN_ACK_OK) begin
      receiver_expected = 1'b1;
      receiver_free = 1'b0;
    end else if (is_busy && code <= `BLN_BUSY_WAITING) begin
      receiver_expected = 1'b1;
      receiver_free = 1'b0;
    end else if (is_busy && code == `BLN_BUSY_NOT_SENT) begin
      receiver_free = 1'b0;
    end
  end

  wire flags_bad = flags_rsvd || (urgent && !is_resend) || ((probe || retransmit) && !is_data) || (probe && retransmit) ||
                   (!receiver_free && receiver != receiver_expected);
  wire code_bad = ((is_data || is_grant) && code != 0) || (is_resend && code > `BLN_RESEND_LOST) ||
                  (is_ack && code > `BLN_ACK_UNKNOWN) || (is_busy && code > `BLN_BUSY_NOT_SENT);

  // a length past 1 MiB already failed MSG_LEN, so 21 bits suffice
  wire offset_high = (offset[31:LEN_W] != 0);
  wire length_high = (length[31:LEN_W] != 0);
  wire offset_ge_len = offset_high || (offset[LEN_W-1:0] >= msg_len[LEN_W-1:0]);
  wire offset_gt_len = offset_high || (offset[LEN_W-1:0] > msg_len[LEN_W-1:0]);
  wire [LEN_W-1:0] remaining = msg_len[LEN_W-1:0] - offset[LEN_W-1:0];
  wire [LEN_W:0] range_end = {1'b0, offset[LEN_W-1:0]} + {1'b0, length[LEN_W-1:0]};
  wire offset_aligned = (offset[`BLN_MTU_LOG2-1:0] == 0);

  // stage 2
  reg s2_valid_reg;
  reg s2_version_bad_reg;
  reg s2_type_bad_reg;
  reg s2_endpoint_bad_reg;
  reg s2_msg_len_bad_reg;
  reg s2_flags_bad_reg;
  reg s2_code_bad_reg;
  reg s2_is_data_reg;
  reg s2_is_grant_reg;
  reg s2_is_resend_reg;
  reg s2_probe_reg;
  reg s2_offset_ge_len_reg;
  reg s2_offset_gt_len_reg;
  reg s2_offset_aligned_reg;
  reg s2_offset_zero_reg;
  reg s2_offset_eq_len_reg;
  reg s2_length_high_reg;
  reg [LEN_W-1:0] s2_remaining_reg;
  reg [LEN_W-1:0] s2_length_reg;
  reg [LEN_W:0] s2_range_end_reg;
  reg [LEN_W-1:0] s2_msg_len_reg;
  reg [`BLN_PAYLOAD_LEN_W-1:0] s2_payload_reg;

  always @(posedge clk) begin
    if (rst) s2_valid_reg <= 1'b0;
    else s2_valid_reg <= in_valid;
  end

  always @(posedge clk) begin
    if (in_valid) begin
      s2_version_bad_reg    <= version_bad;
      s2_type_bad_reg       <= type_bad;
      s2_endpoint_bad_reg   <= endpoint_bad;
      s2_msg_len_bad_reg    <= msg_len_bad;
      s2_flags_bad_reg      <= flags_bad;
      s2_code_bad_reg       <= code_bad;
      s2_is_data_reg        <= is_data;
      s2_is_grant_reg       <= is_grant;
      s2_is_resend_reg      <= is_resend;
      s2_probe_reg          <= probe;
      s2_offset_ge_len_reg  <= offset_ge_len;
      s2_offset_gt_len_reg  <= offset_gt_len;
      s2_offset_aligned_reg <= offset_aligned;
      s2_offset_zero_reg    <= (offset == 0);
      s2_offset_eq_len_reg  <= !offset_high && (offset[LEN_W-1:0] == msg_len[LEN_W-1:0]);
      s2_length_high_reg    <= length_high;
      s2_remaining_reg      <= remaining;
      s2_length_reg         <= length[LEN_W-1:0];
      s2_range_end_reg      <= range_end;
      s2_msg_len_reg        <= msg_len[LEN_W-1:0];
      s2_payload_reg        <= in_payload;
    end
  end

  // length and range checks
  wire [LEN_W-1:0] expected_length = (s2_remaining_reg > MTU) ? MTU : s2_remaining_reg;
  wire length_zero = !s2_length_high_reg && (s2_length_reg == 0);
  wire length_matches_payload = !s2_length_high_reg &&
                                (s2_length_reg == {{(LEN_W - `BLN_PAYLOAD_LEN_W) {1'b0}}, s2_payload_reg});
  wire payload_zero = (s2_payload_reg == 0);

  wire offset_bad = s2_is_data_reg && (!s2_offset_aligned_reg || s2_offset_ge_len_reg);
  wire payload_bad = s2_is_data_reg ?
      (s2_probe_reg ? (!length_zero || !payload_zero) :
                      (s2_length_high_reg || s2_length_reg != expected_length || !length_matches_payload)) :
      !payload_zero;
  wire grant_bad = s2_is_grant_reg &&
                   (s2_offset_zero_reg || s2_offset_gt_len_reg || (!s2_offset_aligned_reg && !s2_offset_eq_len_reg));
  wire range_end_aligned = (s2_range_end_reg[`BLN_MTU_LOG2-1:0] == 0);
  wire range_end_is_len = (s2_range_end_reg == {1'b0, s2_msg_len_reg});
  wire range_bad = s2_is_resend_reg &&
                   (length_zero || s2_length_high_reg || !s2_offset_aligned_reg || s2_offset_gt_len_reg ||
                    (s2_range_end_reg > {1'b0, s2_msg_len_reg}) || (!range_end_aligned && !range_end_is_len));

  // first failing reason
  reg malformed;
  reg [3:0] reason;
  always @(*) begin
    malformed = 1'b1;
    reason = 4'd0;
    if (s2_version_bad_reg) reason = `BLN_MALF_VERSION;
    else if (s2_type_bad_reg) reason = `BLN_MALF_TYPE;
    else if (s2_endpoint_bad_reg) reason = `BLN_MALF_ENDPOINT;
    else if (s2_msg_len_bad_reg) reason = `BLN_MALF_MSG_LEN;
    else if (s2_flags_bad_reg) reason = `BLN_MALF_FLAGS;
    else if (s2_code_bad_reg) reason = `BLN_MALF_CODE;
    else if (offset_bad) reason = `BLN_MALF_OFFSET;
    else if (payload_bad) reason = `BLN_MALF_PAYLOAD_LEN;
    else if (grant_bad) reason = `BLN_MALF_GRANT;
    else if (range_bad) reason = `BLN_MALF_RANGE;
    else malformed = 1'b0;
  end

  always @(posedge clk) begin
    if (rst) begin
      out_malformed <= 1'b0;
      out_reason    <= 4'd0;
    end else if (s2_valid_reg) begin
      out_malformed <= malformed;
      out_reason    <= reason;
    end
  end

endmodule
