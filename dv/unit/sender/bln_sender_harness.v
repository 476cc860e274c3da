`include "bln_defs.vh"
module bln_sender_harness #(
    parameter HEAP_LEVELS = 11,
    parameter PCTL_QUEUE  = 0
) (
    input wire clk,
    input wire rst,
    input wire [20:0] cfg_unsched_bytes,
    input wire [7:0] cfg_busy_limit,
    input wire [15:0] cfg_tick_cycles,
    input wire [15:0] cfg_backoff,
    input wire [15:0] cfg_probe_timeout,
    input wire [7:0] cfg_probe_limit,
    output wire [15:0] now,
    output wire ev_retransmitted,
    output wire timer_busy,
    input wire [9:0] cfg_local_id,
    input wire [15:0] cfg_incarnation,
    input wire [2:0] cfg_prio_split,
    input wire [146:0] cfg_cutoff,
    input wire [3:0] cfg_data_gap,
    input wire s_cmd_valid,
    output wire s_cmd_ready,
    input wire [255:0] s_cmd_data,
    input wire s_xreq_valid,
    output wire s_xreq_ready,
    input wire [`BLN_CREQ_W-1:0] s_xreq_data,
    input wire s_pctl_valid,
    output wire s_pctl_ready,
    input wire [`BLN_PCTL_W-1:0] s_pctl_data,
    input wire rx_hold,
    input wire creq_hold,
    output wire m_cpl_valid,
    input wire m_cpl_ready,
    output wire [255:0] m_cpl_data,
    output wire [511:0] m_axis_tx_hdr_tdata,
    output wire [16:0] m_axis_tx_hdr_tuser,
    output wire m_axis_tx_hdr_tvalid,
    input wire m_axis_tx_hdr_tready,
    output wire [127:0] m_axis_tx_desc_tdata,
    output wire m_axis_tx_desc_tvalid,
    input wire m_axis_tx_desc_tready,
    output wire init_done,
    output wire busy,
    output wire [10:0] live_count,
    output wire ev_ctrl_dropped,
    output wire ev_tx_header
);
  wire creq_valid, creq_ready;
  wire [`BLN_CREQ_W-1:0] creq_data;
  wire tcreq_valid, tcreq_ready;
  wire [`BLN_CREQ_W-1:0] tcreq_data;
  // creq_hold stops the table's control requests ahead of the merge
  wire merge_tcreq_ready;
  assign tcreq_ready = merge_tcreq_ready && !creq_hold;
  bln_stream_merge #(
      .N(2),
      .WIDTH(`BLN_CREQ_W)
  ) u_merge (
      .clk(clk),
      .rst(rst),
      .s_valid({s_xreq_valid, tcreq_valid && !creq_hold}),
      .s_ready({s_xreq_ready, merge_tcreq_ready}),
      .s_data({s_xreq_data, tcreq_data}),
      .m_valid(creq_valid),
      .m_ready(creq_ready),
      .m_data(creq_data)
  );
  wire note_valid, note_ready;
  wire [61:0] note_data;
  wire sop_valid, sop_ready;
  wire [61:0] sop_data;
  wire sres_valid, sres_ready;
  wire [`BLN_SRES_W-1:0] sres_data;
  wire heap_room, ob_init, ts_init, ob_busy, ts_busy, tw_init;
  wire rtx_valid, rtx_ready;
  wire [`BLN_SRES_W-1:0] rtx_data;
  wire tarm_valid, tarm_ready;
  wire [ 9:0] tarm_slot;
  wire [15:0] tarm_deadline;
  wire texp_valid, texp_ready, texp_owner;
  wire [ 9:0] texp_slot;
  wire [15:0] texp_time;
  assign init_done = ob_init && ts_init && tw_init;
  bln_timer_wheel u_wheel (
      .clk(clk),
      .rst(rst),
      .cfg_tick_cycles(cfg_tick_cycles),
      .now(now),
      .s_arm_valid(tarm_valid),
      .s_arm_ready(tarm_ready),
      .s_arm_owner(1'b1),
      .s_arm_slot(tarm_slot),
      .s_arm_deadline(tarm_deadline),
      .m_exp_valid(texp_valid),
      .m_exp_ready(texp_ready),
      .m_exp_owner(texp_owner),
      .m_exp_slot(texp_slot),
      .m_exp_time(texp_time),
      .init_done(tw_init),
      .busy(timer_busy)
  );
  assign busy = ob_busy || ts_busy;
  // A control word counts as taken at the receive input on its handshake here and leaves the
  // classifier a cycle later. With PCTL_QUEUE it then waits in a queue as deep as the
  // classifier's peer-control queue, otherwise it goes straight to the table.
  wire [`BLN_LEFT_W-1:0] tx_left;
  wire pctl_in_valid;
  wire pctl_in_ready;
  wire pctl_taken = pctl_in_valid && pctl_in_ready;
  reg pctl_exit_reg;
  always @(posedge clk) begin
    if (rst) pctl_exit_reg <= 1'b0;
    else pctl_exit_reg <= pctl_taken;
  end

  // A stalled classifier. The receive path takes a header that is not control when rx_hold
  // rises and keeps it until rx_hold falls. The input is not ready meanwhile, so no control word
  // passes the kept header.
  reg rx_kept_reg;
  wire rx_keep_take = rx_hold && !rx_kept_reg;
  wire rx_keep_exit = !rx_hold && rx_kept_reg;
  wire rx_open = !rx_hold && !rx_kept_reg;
  always @(posedge clk) begin
    if (rst) rx_kept_reg <= 1'b0;
    else if (rx_keep_take) rx_kept_reg <= 1'b1;
    else if (rx_keep_exit) rx_kept_reg <= 1'b0;
  end
  assign pctl_in_valid = s_pctl_valid && rx_open;
  assign s_pctl_ready  = pctl_in_ready && rx_open;

  wire table_pctl_valid;
  wire table_pctl_ready;
  wire [`BLN_PCTL_W-1:0] table_pctl_data;
  generate
    if (PCTL_QUEUE != 0) begin : g_pctl_queue
      /* verilator lint_off PINCONNECTEMPTY */
      bln_fifo #(
          .WIDTH(`BLN_PCTL_W),
          .DEPTH(16)
      ) u_pctl_queue (
          .clk(clk),
          .rst(rst),
          .s_valid(pctl_in_valid),
          .s_ready(pctl_in_ready),
          .s_data(s_pctl_data),
          .m_valid(table_pctl_valid),
          .m_ready(table_pctl_ready),
          .m_data(table_pctl_data),
          .count()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end else begin : g_pctl_direct
      assign table_pctl_valid = pctl_in_valid;
      assign pctl_in_ready = table_pctl_ready;
      assign table_pctl_data = s_pctl_data;
    end
  endgenerate
  bln_outbound_table u_table (
      .clk(clk),
      .rst(rst),
      .cfg_unsched_bytes(cfg_unsched_bytes),
      .cfg_backoff(cfg_backoff),
      .cfg_busy_limit(cfg_busy_limit),
      .cfg_probe_timeout(cfg_probe_timeout),
      .cfg_probe_limit(cfg_probe_limit),
      .now(now),
      .cfg_incarnation(cfg_incarnation),
      .m_rtx_valid(rtx_valid),
      .m_rtx_ready(rtx_ready),
      .m_rtx_data(rtx_data),
      .m_tarm_valid(tarm_valid),
      .m_tarm_ready(tarm_ready),
      .m_tarm_slot(tarm_slot),
      .m_tarm_deadline(tarm_deadline),
      .s_texp_valid(texp_valid && texp_owner),
      .s_texp_ready(texp_ready),
      .s_texp_slot(texp_slot),
      .s_texp_time(texp_time),
      .s_cmd_valid(s_cmd_valid),
      .s_cmd_ready(s_cmd_ready),
      .s_cmd_data(s_cmd_data),
      .s_pctl_valid(table_pctl_valid),
      .s_pctl_ready(table_pctl_ready),
      .s_pctl_data(table_pctl_data),
      .m_cpl_valid(m_cpl_valid),
      .m_cpl_ready(m_cpl_ready),
      .m_cpl_data(m_cpl_data),
      .m_creq_valid(tcreq_valid),
      .m_creq_ready(tcreq_ready),
      .m_creq_data(tcreq_data),
      .m_note_valid(note_valid),
      .m_note_ready(note_ready),
      .m_note_data(note_data),
      .s_sop_valid(sop_valid),
      .s_sop_ready(sop_ready),
      .s_sop_data(sop_data),
      .m_sres_valid(sres_valid),
      .m_sres_ready(sres_ready),
      .m_sres_data(sres_data),
      .heap_room(heap_room),
      .tx_left(tx_left),
      .rx_taken(pctl_taken || rx_keep_take),
      .rx_exit(pctl_exit_reg || rx_keep_exit),
      .rx_exit_control(pctl_exit_reg),
      .init_done(ob_init),
      .busy(ob_busy),
      .live_count(live_count),
      .ev_ctrl_dropped(ev_ctrl_dropped)
  );
  bln_tx_scheduler #(
      .LEVELS(HEAP_LEVELS)
  ) u_sched (
      .clk(clk),
      .rst(rst),
      .cfg_local_id(cfg_local_id),
      .cfg_incarnation(cfg_incarnation),
      .cfg_unsched_bytes(cfg_unsched_bytes),
      .cfg_prio_split(cfg_prio_split),
      .cfg_cutoff(cfg_cutoff),
      .cfg_data_gap(cfg_data_gap),
      .s_creq_valid(creq_valid),
      .s_creq_ready(creq_ready),
      .s_creq_data(creq_data),
      .m_axis_tx_hdr_tdata(m_axis_tx_hdr_tdata),
      .m_axis_tx_hdr_tuser(m_axis_tx_hdr_tuser),
      .m_axis_tx_hdr_tvalid(m_axis_tx_hdr_tvalid),
      .m_axis_tx_hdr_tready(m_axis_tx_hdr_tready),
      .m_axis_tx_desc_tdata(m_axis_tx_desc_tdata),
      .m_axis_tx_desc_tvalid(m_axis_tx_desc_tvalid),
      .m_axis_tx_desc_tready(m_axis_tx_desc_tready),
      .s_note_valid(note_valid),
      .s_note_ready(note_ready),
      .s_note_data(note_data),
      .m_sop_valid(sop_valid),
      .m_sop_ready(sop_ready),
      .m_sop_data(sop_data),
      .s_sres_valid(sres_valid),
      .s_sres_ready(sres_ready),
      .s_sres_data(sres_data),
      .s_rtx_valid(rtx_valid),
      .s_rtx_ready(rtx_ready),
      .s_rtx_data(rtx_data),
      .heap_room(heap_room),
      .tx_left(tx_left),
      .init_done(ts_init),
      .busy(ts_busy),
      .ev_tx_header(ev_tx_header),
      .ev_retransmitted(ev_retransmitted)
  );
endmodule
