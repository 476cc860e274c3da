`include "bln_defs.vh"

module bln_rx_decide #(
    parameter INDEX_W     = 9,
    parameter CAM_ENTRIES = 16
) (
    input  wire                      valid,
    input  wire                      is_release,
    input  wire                      single,
    input  wire                      malformed,
    input  wire [               3:0] reason,
    input  wire                      mismatch,
    // only type, flags, code, length and priorities are decided on
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             255:0] header,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      payload_present,
    input  wire [    `BLN_LOC_W-1:0] rel_loc,
    input  wire [   `BLN_SLOT_W-1:0] rel_slot,
    input  wire [       INDEX_W-1:0] index0,
    input  wire [       INDEX_W-1:0] index1,
    input  wire [              10:0] cfg_inbound_limit,
    input  wire [`BLN_MSG_LEN_W-1:0] cfg_unsched_bytes,
    input  wire                      sched_room,
    // peer window
    input  wire                      older,
    input  wire                      behind,
    input  wire                      in_window,
    input  wire                      seen,
    input  wire                      timeout,
    input  wire                      in_window_after_skip,
    // lookup
    input  wire                      hit,
    input  wire [    `BLN_LOC_W-1:0] hit_loc,
    input  wire [   `BLN_SLOT_W-1:0] hit_slot,
    input  wire [               3:0] occupied,
    input  wire                      release_ok,
    input  wire [   CAM_ENTRIES-1:0] cam_valid,
    input  wire                      lookup_writer,
    input  wire                      writer_insert,
    input  wire                      writer_cam,
    input  wire [               3:0] writer_cam_index,
    // slots
    input  wire                      free_avail,
    input  wire [   `BLN_SLOT_W-1:0] free_slot,
    input  wire [              10:0] live_count,
    input  wire                      releasing,
    input  wire                      cpl_room,
    output reg                       d_iop,
    output reg  [               3:0] d_iop_kind,
    output reg  [   `BLN_SLOT_W-1:0] d_iop_slot,
    output reg  [    `BLN_LOC_W-1:0] d_iop_loc,
    output reg                       d_pctl,
    output reg                       d_creq,
    output reg  [               3:0] d_creq_type,
    output reg  [               7:0] d_creq_code,
    output reg                       d_creq_receiver,
    output reg                       d_rxd,
    output reg  [               3:0] d_rxd_kind,
    output reg                       d_cpl,
    output reg  [   `BLN_MALF_N-1:0] d_ev_malformed,
    output reg                       d_ev_mismatch,
    output reg                       d_ev_stale,
    output reg                       d_ev_busy,
    output reg                       d_ev_ctrl_dropped,
    output reg                       d_ev_data_dropped,
    output reg                       d_window,
    output reg                       d_mark,
    output reg                       d_skip,
    output reg                       d_lookup_write,
    output reg                       d_insert,
    output reg  [    `BLN_LOC_W-1:0] d_loc,
    output reg  [   `BLN_SLOT_W-1:0] d_slot,
    output reg                       decide_alloc
);

  localparam LOC_W = `BLN_LOC_W;

  wire [3:0] pkt_type = header[`BLN_HDR_TYPE];
  wire [7:0] code = header[`BLN_HDR_CODE];
  wire probe = header[`BLN_HDR_FLAG_PROBE];
  // a PROBE at the level of its message's unscheduled data cannot have overtaken them
  wire in_line = (header[`BLN_HDR_PRIO] == header[`BLN_HDR_GRANT_PRIO]);
  wire receiver = header[`BLN_HDR_FLAG_RECEIVER];

  // cam occupancy with the write in flight
  reg [CAM_ENTRIES-1:0] cam_taken;
  reg cam_free_found;
  reg [3:0] cam_free_index;
  integer entry;
  always @(*) begin
    cam_taken = cam_valid;
    if (lookup_writer && writer_cam) cam_taken[writer_cam_index] = writer_insert;
    cam_free_found = 1'b0;
    cam_free_index = 4'd0;
    for (entry = CAM_ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (!cam_taken[entry]) begin
        cam_free_found = 1'b1;
        cam_free_index = entry[3:0];
      end
    end
  end

  wire room_in_table = !occupied[0] || !occupied[1] || !occupied[2] || !occupied[3] || cam_free_found;
  // a message beyond the allowance also needs a place in the grant scheduler's heap
  wire scheduled = (header[`BLN_HDR_MSG_LEN] > {{(32 - `BLN_MSG_LEN_W) {1'b0}}, cfg_unsched_bytes});
  // the release at stage 4 lands in this cycle and counts as done
  wire [10:0] live_after = live_count - {10'd0, releasing};
  wire room = free_avail && (live_after < cfg_inbound_limit) && room_in_table && (sched_room || !scheduled);
  reg [LOC_W-1:0] insert_loc;
  always @(*) begin
    if (!occupied[0]) insert_loc = {3'b000, index0};
    else if (!occupied[1]) insert_loc = {3'b001, index0};
    else if (!occupied[2]) insert_loc = {3'b010, index1};
    else if (!occupied[3]) insert_loc = {3'b011, index1};
    else insert_loc = {1'b1, 7'd0, cam_free_index};
  end

  // window position after the hole rule
  wire ahead = !behind && !in_window;
  wire skip = ahead && timeout;
  wire landed = in_window || (skip && in_window_after_skip);
  wire known = behind || (in_window && seen);

  always @(*) begin
    d_iop = 1'b0;
    d_iop_kind = `BLN_IOP_DATA;
    d_iop_slot = hit_slot;
    d_iop_loc = hit_loc;
    d_pctl = 1'b0;
    d_creq = 1'b0;
    d_creq_type = `BLN_TYPE_ACK;
    d_creq_code = `BLN_ACK_OK;
    d_creq_receiver = 1'b1;
    d_rxd = 1'b0;
    d_rxd_kind = `BLN_RXD_DROP;
    d_cpl = 1'b0;
    d_ev_malformed = {`BLN_MALF_N{1'b0}};
    d_ev_mismatch = 1'b0;
    d_ev_stale = 1'b0;
    d_ev_busy = 1'b0;
    d_ev_ctrl_dropped = 1'b0;
    d_ev_data_dropped = 1'b0;
    d_window = 1'b0;
    d_mark = 1'b0;
    d_skip = 1'b0;
    d_lookup_write = 1'b0;
    d_insert = 1'b0;
    d_loc = insert_loc;
    d_slot = free_slot;
    decide_alloc = 1'b0;

    if (valid && is_release) begin
      d_lookup_write = release_ok;
      d_loc = rel_loc;
      d_slot = rel_slot;
    end else if (valid) begin
      if (malformed) begin
        d_ev_malformed[reason] = 1'b1;
        d_rxd = payload_present;
      end else if (mismatch) begin
        d_ev_mismatch = 1'b1;
        if (pkt_type == `BLN_TYPE_DATA) begin
          d_rxd = payload_present;
          d_creq = 1'b1;
          d_creq_code = `BLN_ACK_UNKNOWN;
        end else if (pkt_type == `BLN_TYPE_GRANT || pkt_type == `BLN_TYPE_RESEND) begin
          d_creq = 1'b1;
          d_creq_code = `BLN_ACK_UNKNOWN;
          d_creq_receiver = 1'b0;
        end
      end else if (receiver) begin
        d_pctl = 1'b1;
      end else if (pkt_type == `BLN_TYPE_ACK && code == `BLN_ACK_ABORTED) begin
        // the lookup compares the incarnation exactly, so a hit is an abort whatever the row holds
        d_iop = hit;
        d_iop_kind = `BLN_IOP_PEER_ABORT;
        if (older) begin
          d_ev_stale = 1'b1;
        end else begin
          // the sender gave the message up, so its msn is marked like a delivery
          d_window = 1'b1;
          d_skip = skip;
          d_mark = landed && !known;
          d_ev_ctrl_dropped = !hit && !landed && !behind;
        end
      end else if (pkt_type == `BLN_TYPE_ACK) begin
        d_iop = hit;
        d_iop_kind = `BLN_IOP_PEER_UNKNOWN;
        d_ev_ctrl_dropped = !hit;
      end else if (pkt_type == `BLN_TYPE_BUSY) begin
        d_iop = hit;
        d_iop_kind = `BLN_IOP_NOT_SENT;
        d_ev_ctrl_dropped = !hit;
      end else if (older) begin
        d_ev_stale = 1'b1;
        d_rxd = payload_present;
      end else if (!single && hit) begin
        d_window = 1'b1;
        d_iop = 1'b1;
        d_iop_kind = probe ? `BLN_IOP_PROBE : `BLN_IOP_DATA;
      end else begin
        d_window = 1'b1;
        d_skip   = skip;
        if (known) begin
          d_rxd  = payload_present;
          d_creq = 1'b1;
        end else if (landed && probe) begin
          d_creq = 1'b1;
          d_creq_type = `BLN_TYPE_RESEND;
          d_creq_code = in_line ? `BLN_RESEND_LOST : `BLN_RESEND_UNSEEN;
        end else if (landed && single) begin
          // Without completion room the DATA is dropped unanswered and left unseen, so the sender's
          // probe recovers it. The room flag only gates the outputs, to keep it off the window path.
          d_rxd = 1'b1;
          d_rxd_kind = cpl_room ? `BLN_RXD_STORE_END : `BLN_RXD_DROP;
          d_cpl = cpl_room;
          d_creq = cpl_room;
          d_mark = cpl_room;
          d_ev_data_dropped = !cpl_room;
        end else if (landed && room) begin
          d_iop = 1'b1;
          d_iop_kind = `BLN_IOP_NEW;
          d_iop_slot = free_slot;
          d_iop_loc = insert_loc;
          d_mark = 1'b1;
          d_lookup_write = 1'b1;
          d_insert = 1'b1;
          decide_alloc = 1'b1;
        end else begin
          d_rxd = payload_present;
          d_creq = 1'b1;
          d_creq_type = `BLN_TYPE_BUSY;
          d_creq_code = landed ? `BLN_BUSY_NO_ROOM : `BLN_BUSY_WINDOW;
          d_ev_busy = 1'b1;
        end
      end
    end
  end

endmodule
