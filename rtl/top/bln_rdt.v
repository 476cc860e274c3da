`include "bln_defs.vh"

module bln_rdt (
    input  wire                       clk,
    input  wire                       rst,
    input  wire [     `BLN_HDR_W-1:0] s_axis_rx_hdr_tdata,
    input  wire [`BLN_RX_TUSER_W-1:0] s_axis_rx_hdr_tuser,
    input  wire                       s_axis_rx_hdr_tvalid,
    output wire                       s_axis_rx_hdr_tready,
    output wire [     `BLN_RXD_W-1:0] m_axis_rx_desc_tdata,
    output wire                       m_axis_rx_desc_tvalid,
    input  wire                       m_axis_rx_desc_tready,
    output wire [     `BLN_HDR_W-1:0] m_axis_tx_hdr_tdata,
    output wire [`BLN_TX_TUSER_W-1:0] m_axis_tx_hdr_tuser,
    output wire                       m_axis_tx_hdr_tvalid,
    input  wire                       m_axis_tx_hdr_tready,
    output wire [     `BLN_TXD_W-1:0] m_axis_tx_desc_tdata,
    output wire                       m_axis_tx_desc_tvalid,
    input  wire                       m_axis_tx_desc_tready,
    input  wire [               11:0] s_axil_awaddr,
    input  wire [                2:0] s_axil_awprot,
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [               31:0] s_axil_wdata,
    input  wire [                3:0] s_axil_wstrb,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    output wire [                1:0] s_axil_bresp,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    input  wire [               11:0] s_axil_araddr,
    input  wire [                2:0] s_axil_arprot,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    output wire [               31:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,
    output wire [                3:0] m_axi_awid,
    output wire [               63:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_awlock,
    output wire [                3:0] m_axi_awcache,
    output wire [                2:0] m_axi_awprot,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [              255:0] m_axi_wdata,
    output wire [               31:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [                3:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    output wire [                3:0] m_axi_arid,
    output wire [               63:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire                       m_axi_arlock,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [                3:0] m_axi_rid,
    input  wire [              255:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    output wire                       irq
);

  localparam CUTOFF_W = 7 * `BLN_MSG_LEN_W;

  // configuration
  wire                      cfg_enable;
  wire [  `BLN_EP_ID_W-1:0] cfg_local_id;
  wire [    `BLN_INC_W-1:0] cfg_incarnation;
  wire [`BLN_MSG_LEN_W-1:0] cfg_unsched_bytes;
  wire [`BLN_MSG_LEN_W-1:0] cfg_grant_window;
  wire [`BLN_MSG_LEN_W-1:0] cfg_grant_quantum;
  wire [               2:0] cfg_prio_split;
  wire [      CUTOFF_W-1:0] cfg_cutoff;
  wire [              10:0] cfg_inbound_limit;
  wire [               3:0] cfg_data_gap;
  wire [              15:0] cfg_tick_cycles;
  wire [   `BLN_TIME_W-1:0] cfg_resend_timeout;
  wire [               7:0] cfg_resend_rounds;
  wire [   `BLN_TIME_W-1:0] cfg_probe_timeout;
  wire [               7:0] cfg_probe_limit;
  wire [   `BLN_TIME_W-1:0] cfg_backoff;
  wire [               7:0] cfg_busy_limit;
  wire [   `BLN_TIME_W-1:0] cfg_tombstone;
  wire [   `BLN_TIME_W-1:0] cfg_hole_timeout;
  wire [   `BLN_TIME_W-1:0] now;
  wire [               7:0] drained;

  // unit status
  wire                      classifier_init_done;
  wire                      inbound_init_done;
  wire                      outbound_init_done;
  wire                      txsched_init_done;
  wire                      timer_init_done;
  wire                      classifier_busy;
  wire                      inbound_busy;
  wire                      outbound_busy;
  wire                      txsched_busy;
  wire                      timer_busy;
  wire                      host_busy;
  wire [              10:0] inbound_live_count;
  wire [              10:0] outbound_live_count;
  wire                      merge_busy;
  wire                      init_done;
  wire                      idle;

  // counter events
  wire [   `BLN_MALF_N-1:0] ev_malformed;
  wire                      ev_inc_mismatch;
  wire                      ev_stale_inc;
  wire                      ev_classifier_busy_sent;
  wire                      ev_inbound_busy_sent;
  wire                      ev_classifier_ctrl_dropped;
  wire                      ev_outbound_ctrl_dropped;
  wire                      ev_inbound_ctrl_dropped;
  wire                      ev_rx_header;
  wire                      ev_inbound_data_dropped;
  wire                      ev_classifier_data_dropped;
  wire                      ev_tx_header;
  wire                      ev_retransmitted;

  // stream handshakes before the reset gating
  wire                      rx_hdr_ready;
  wire                      rx_desc_valid;
  wire                      tx_hdr_valid;
  wire                      tx_desc_valid;

  // classifier and inbound state
  wire                      iop_valid;
  wire                      iop_ready;
  wire [    `BLN_IOP_W-1:0] iop_data;
  wire                      rel_valid;
  wire                      rel_ready;
  wire [    `BLN_REL_W-1:0] rel_data;
  wire                      pctl_valid;
  wire                      pctl_ready;
  wire [   `BLN_PCTL_W-1:0] pctl_data;

  // merged queues
  wire [               2:0] creq_valid;
  wire [               2:0] creq_ready;
  wire [ 3*`BLN_CREQ_W-1:0] creq_data;
  wire                      creq_merged_valid;
  wire [   `BLN_LEFT_W-1:0] tx_left;
  wire                      rx_taken;
  wire                      rx_exit;
  wire                      rx_exit_control;
  wire                      creq_merged_ready;
  wire [   `BLN_CREQ_W-1:0] creq_merged_data;
  wire [               1:0] rxd_valid;
  wire [               1:0] rxd_ready;
  wire [  2*`BLN_RXD_W-1:0] rxd_data;
  wire [               2:0] cpl_valid;
  wire [               2:0] cpl_ready;
  wire [  3*`BLN_CPL_W-1:0] cpl_data;
  wire                      cpl_merged_valid;
  wire                      cpl_merged_ready;
  wire [    `BLN_CPL_W-1:0] cpl_merged_data;

  // grant scheduler and inbound state
  wire                      gev_valid;
  wire                      gev_ready;
  wire [    `BLN_GEV_W-1:0] gev_data;
  wire                      prom_valid;
  wire                      prom_ready;
  wire [    `BLN_GEV_W-1:0] prom_data;
  wire                      gop_valid;
  wire                      gop_ready;
  wire [    `BLN_GOP_W-1:0] gop_data;
  wire                      sched_room;
  wire                      grant_init_done;
  wire                      grant_busy;

  // command intake
  wire                      cmd_valid;
  wire                      cmd_ready;
  wire [    `BLN_CMD_W-1:0] cmd_data;

  // outbound table and transmit scheduler
  wire                      note_valid;
  wire                      note_ready;
  wire [   `BLN_NOTE_W-1:0] note_data;
  wire                      sop_valid;
  wire                      sop_ready;
  wire [   `BLN_NOTE_W-1:0] sop_data;
  wire                      sres_valid;
  wire                      sres_ready;
  wire [   `BLN_SRES_W-1:0] sres_data;
  wire                      heap_room;
  wire                      rtx_valid;
  wire                      rtx_ready;
  wire [   `BLN_SRES_W-1:0] rtx_data;

  // timer wheel
  wire                      outbound_tarm_valid;
  wire                      outbound_tarm_ready;
  wire [   `BLN_SLOT_W-1:0] outbound_tarm_slot;
  wire [   `BLN_TIME_W-1:0] outbound_tarm_deadline;
  wire                      outbound_texp_ready;
  wire                      inbound_tarm_valid;
  wire                      inbound_tarm_ready;
  wire [   `BLN_SLOT_W-1:0] inbound_tarm_slot;
  wire [   `BLN_TIME_W-1:0] inbound_tarm_deadline;
  wire                      inbound_texp_ready;
  wire                      timer_arm_valid;
  wire                      timer_arm_ready;
  wire                      timer_arm_owner;
  wire [   `BLN_SLOT_W-1:0] timer_arm_slot;
  wire [   `BLN_TIME_W-1:0] timer_arm_deadline;
  wire                      timer_exp_valid;
  wire                      timer_exp_ready;
  wire                      timer_exp_owner;
  wire [   `BLN_SLOT_W-1:0] timer_exp_slot;
  wire [   `BLN_TIME_W-1:0] timer_exp_time;

  assign init_done = classifier_init_done && inbound_init_done && outbound_init_done &&
      txsched_init_done && timer_init_done && grant_init_done;

  assign merge_busy = (|creq_valid) || creq_merged_valid || (|rxd_valid) || rx_desc_valid ||
      (|cpl_valid) || cpl_merged_valid || timer_arm_valid;

  assign idle = init_done && !classifier_busy && !inbound_busy && !outbound_busy && !txsched_busy &&
      !timer_busy && !grant_busy && !host_busy && !merge_busy && (inbound_live_count == 11'd0) && (outbound_live_count == 11'd0);

  // no header is taken until every unit has finished its init, and nothing is offered in reset
  assign s_axis_rx_hdr_tready = rx_hdr_ready && init_done && !rst;
  assign rx_taken = s_axis_rx_hdr_tvalid && s_axis_rx_hdr_tready;
  assign m_axis_rx_desc_tvalid = rx_desc_valid && !rst;
  assign m_axis_tx_hdr_tvalid = tx_hdr_valid && !rst;
  assign m_axis_tx_desc_tvalid = tx_desc_valid && !rst;

  bln_host_if u_host (
      .clk               (clk),
      .rst               (rst),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .irq               (irq),
      .cfg_enable        (cfg_enable),
      .cfg_local_id      (cfg_local_id),
      .cfg_incarnation   (cfg_incarnation),
      .cfg_unsched_bytes (cfg_unsched_bytes),
      .cfg_grant_window  (cfg_grant_window),
      .cfg_grant_quantum (cfg_grant_quantum),
      .cfg_prio_split    (cfg_prio_split),
      .cfg_cutoff        (cfg_cutoff),
      .cfg_inbound_limit (cfg_inbound_limit),
      .cfg_data_gap      (cfg_data_gap),
      .cfg_tick_cycles   (cfg_tick_cycles),
      .cfg_resend_timeout(cfg_resend_timeout),
      .cfg_resend_rounds (cfg_resend_rounds),
      .cfg_probe_timeout (cfg_probe_timeout),
      .cfg_probe_limit   (cfg_probe_limit),
      .cfg_backoff       (cfg_backoff),
      .cfg_busy_limit    (cfg_busy_limit),
      .cfg_tombstone     (cfg_tombstone),
      .cfg_hole_timeout  (cfg_hole_timeout),
      .init_done         (init_done),
      .idle              (idle),
      .m_cmd_valid       (cmd_valid),
      .m_cmd_ready       (cmd_ready),
      .m_cmd_data        (cmd_data),
      .s_cpl_valid       (cpl_merged_valid),
      .s_cpl_ready       (cpl_merged_ready),
      .s_cpl_data        (cpl_merged_data),
      .ev_rx_header      (ev_rx_header),
      .ev_tx_header      (ev_tx_header),
      .ev_busy_sent      ({ev_inbound_busy_sent, ev_classifier_busy_sent}),
      .ev_data_dropped   ({ev_inbound_data_dropped, ev_classifier_data_dropped}),
      .ev_ctrl_dropped   ({ev_inbound_ctrl_dropped, ev_outbound_ctrl_dropped, ev_classifier_ctrl_dropped}),
      .ev_retransmitted  (ev_retransmitted),
      .ev_inc_mismatch   (ev_inc_mismatch),
      .ev_stale_inc      (ev_stale_inc),
      .ev_malformed      (ev_malformed),
      .busy              (host_busy)
  );

  // timers: owner 0 is the inbound state, 1 the outbound table
  assign timer_exp_ready = timer_exp_owner ? outbound_texp_ready : inbound_texp_ready;

  bln_stream_merge #(
      .N    (2),
      .WIDTH(1 + `BLN_SLOT_W + `BLN_TIME_W)
  ) u_arm_merge (
      .clk(clk),
      .rst(rst),
      .s_valid({outbound_tarm_valid, inbound_tarm_valid}),
      .s_ready({outbound_tarm_ready, inbound_tarm_ready}),
      .s_data({
        1'b1,
        outbound_tarm_slot,
        outbound_tarm_deadline,
        1'b0,
        inbound_tarm_slot,
        inbound_tarm_deadline
      }),
      .m_valid(timer_arm_valid),
      .m_ready(timer_arm_ready),
      .m_data({timer_arm_owner, timer_arm_slot, timer_arm_deadline})
  );

  bln_timer_wheel u_timer (
      .clk            (clk),
      .rst            (rst),
      .cfg_tick_cycles(cfg_tick_cycles),
      .now            (now),
      .s_arm_valid    (timer_arm_valid),
      .s_arm_ready    (timer_arm_ready),
      .s_arm_owner    (timer_arm_owner),
      .s_arm_slot     (timer_arm_slot),
      .s_arm_deadline (timer_arm_deadline),
      .m_exp_valid    (timer_exp_valid),
      .m_exp_ready    (timer_exp_ready),
      .m_exp_owner    (timer_exp_owner),
      .m_exp_slot     (timer_exp_slot),
      .m_exp_time     (timer_exp_time),
      .init_done      (timer_init_done),
      .busy           (timer_busy)
  );

  bln_rx_classifier u_classifier (
      .clk                 (clk),
      .rst                 (rst),
      .cfg_enable          (cfg_enable),
      .cfg_local_id        (cfg_local_id),
      .cfg_incarnation     (cfg_incarnation),
      .cfg_unsched_bytes   (cfg_unsched_bytes),
      .cfg_inbound_limit   (cfg_inbound_limit),
      .sched_room          (sched_room),
      .cfg_hole_timeout    (cfg_hole_timeout),
      .now                 (now),
      .s_axis_rx_hdr_tdata (s_axis_rx_hdr_tdata),
      .s_axis_rx_hdr_tuser (s_axis_rx_hdr_tuser),
      .s_axis_rx_hdr_tvalid(s_axis_rx_hdr_tvalid && init_done && !rst),
      .s_axis_rx_hdr_tready(rx_hdr_ready),
      .m_iop_valid         (iop_valid),
      .m_iop_ready         (iop_ready),
      .m_iop_data          (iop_data),
      .s_rel_valid         (rel_valid),
      .s_rel_ready         (rel_ready),
      .s_rel_data          (rel_data),
      .m_pctl_valid        (pctl_valid),
      .m_pctl_ready        (pctl_ready),
      .m_pctl_data         (pctl_data),
      .m_creq_valid        (creq_valid[0]),
      .m_creq_ready        (creq_ready[0]),
      .m_creq_data         (creq_data[0*`BLN_CREQ_W+:`BLN_CREQ_W]),
      .m_rxd_valid         (rxd_valid[0]),
      .m_rxd_ready         (rxd_ready[0]),
      .m_rxd_data          (rxd_data[0*`BLN_RXD_W+:`BLN_RXD_W]),
      .m_cpl_valid         (cpl_valid[0]),
      .m_cpl_ready         (cpl_ready[0]),
      .m_cpl_data          (cpl_data[0*`BLN_CPL_W+:`BLN_CPL_W]),
      .init_done           (classifier_init_done),
      .busy                (classifier_busy),
      .live_count          (inbound_live_count),
      .ev_malformed        (ev_malformed),
      .ev_inc_mismatch     (ev_inc_mismatch),
      .ev_stale_inc        (ev_stale_inc),
      .ev_busy_sent        (ev_classifier_busy_sent),
      .ev_ctrl_dropped     (ev_classifier_ctrl_dropped),
      .ev_data_dropped     (ev_classifier_data_dropped),
      .ev_rx_header        (ev_rx_header),
      .rx_exit             (rx_exit),
      .rx_exit_control     (rx_exit_control)
  );

  bln_drain_monitor u_drain (
      .clk                 (clk),
      .rst                 (rst),
      .now                 (now),
      .s_axis_rx_hdr_tdata (s_axis_rx_hdr_tdata),
      .s_axis_rx_hdr_tvalid(s_axis_rx_hdr_tvalid),
      .s_axis_rx_hdr_tready(s_axis_rx_hdr_tready),
      .drained             (drained)
  );

  bln_inbound_state #(
      .GEV_W(`BLN_GEV_W),
      .GOP_W(`BLN_GOP_W)
  ) u_inbound (
      .clk               (clk),
      .rst               (rst),
      .cfg_unsched_bytes (cfg_unsched_bytes),
      .cfg_resend_timeout(cfg_resend_timeout),
      .cfg_resend_rounds (cfg_resend_rounds),
      .cfg_tombstone     (cfg_tombstone),
      .now               (now),
      .drained           (drained),
      .s_iop_valid       (iop_valid),
      .s_iop_ready       (iop_ready),
      .s_iop_data        (iop_data),
      .s_gop_valid       (gop_valid),
      .s_gop_ready       (gop_ready),
      .s_gop_data        (gop_data),
      .m_gev_valid       (gev_valid),
      .m_gev_ready       (gev_ready),
      .m_gev_data        (gev_data),
      .m_prom_valid      (prom_valid),
      .m_prom_ready      (prom_ready),
      .m_prom_data       (prom_data),
      .m_rel_valid       (rel_valid),
      .m_rel_ready       (rel_ready),
      .m_rel_data        (rel_data),
      .m_creq_valid      (creq_valid[1]),
      .m_creq_ready      (creq_ready[1]),
      .m_creq_data       (creq_data[1*`BLN_CREQ_W+:`BLN_CREQ_W]),
      .m_rxd_valid       (rxd_valid[1]),
      .m_rxd_ready       (rxd_ready[1]),
      .m_rxd_data        (rxd_data[1*`BLN_RXD_W+:`BLN_RXD_W]),
      .m_cpl_valid       (cpl_valid[1]),
      .m_cpl_ready       (cpl_ready[1]),
      .m_cpl_data        (cpl_data[1*`BLN_CPL_W+:`BLN_CPL_W]),
      .m_tarm_valid      (inbound_tarm_valid),
      .m_tarm_ready      (inbound_tarm_ready),
      .m_tarm_slot       (inbound_tarm_slot),
      .m_tarm_deadline   (inbound_tarm_deadline),
      .s_texp_valid      (timer_exp_valid && !timer_exp_owner),
      .s_texp_ready      (inbound_texp_ready),
      .s_texp_slot       (timer_exp_slot),
      .s_texp_time       (timer_exp_time),
      .init_done         (inbound_init_done),
      .busy              (inbound_busy),
      .ev_data_dropped   (ev_inbound_data_dropped),
      .ev_ctrl_dropped   (ev_inbound_ctrl_dropped),
      .ev_busy_sent      (ev_inbound_busy_sent)
  );

  bln_grant_scheduler #(
      .GEV_W(`BLN_GEV_W),
      .GOP_W(`BLN_GOP_W)
  ) u_grant (
      .clk              (clk),
      .rst              (rst),
      .cfg_grant_window (cfg_grant_window),
      .cfg_grant_quantum(cfg_grant_quantum),
      .cfg_prio_split   (cfg_prio_split),
      .s_gev_valid      (gev_valid),
      .s_gev_ready      (gev_ready),
      .s_gev_data       (gev_data),
      .s_prom_valid     (prom_valid),
      .s_prom_ready     (prom_ready),
      .s_prom_data      (prom_data),
      .m_gop_valid      (gop_valid),
      .m_gop_ready      (gop_ready),
      .m_gop_data       (gop_data),
      .sched_room       (sched_room),
      .init_done        (grant_init_done),
      .busy             (grant_busy)
  );

  bln_outbound_table u_outbound (
      .clk              (clk),
      .rst              (rst),
      .cfg_unsched_bytes(cfg_unsched_bytes),
      .cfg_backoff      (cfg_backoff),
      .cfg_busy_limit   (cfg_busy_limit),
      .cfg_probe_timeout(cfg_probe_timeout),
      .cfg_probe_limit  (cfg_probe_limit),
      .now              (now),
      .cfg_incarnation  (cfg_incarnation),
      .s_cmd_valid      (cmd_valid),
      .s_cmd_ready      (cmd_ready),
      .s_cmd_data       (cmd_data),
      .s_pctl_valid     (pctl_valid),
      .s_pctl_ready     (pctl_ready),
      .s_pctl_data      (pctl_data),
      .m_cpl_valid      (cpl_valid[2]),
      .m_cpl_ready      (cpl_ready[2]),
      .m_cpl_data       (cpl_data[2*`BLN_CPL_W+:`BLN_CPL_W]),
      .m_creq_valid     (creq_valid[2]),
      .m_creq_ready     (creq_ready[2]),
      .m_creq_data      (creq_data[2*`BLN_CREQ_W+:`BLN_CREQ_W]),
      .m_note_valid     (note_valid),
      .m_note_ready     (note_ready),
      .m_note_data      (note_data),
      .s_sop_valid      (sop_valid),
      .s_sop_ready      (sop_ready),
      .s_sop_data       (sop_data),
      .m_sres_valid     (sres_valid),
      .m_sres_ready     (sres_ready),
      .m_sres_data      (sres_data),
      .heap_room        (heap_room),
      .tx_left          (tx_left),
      .rx_taken         (rx_taken),
      .rx_exit          (rx_exit),
      .rx_exit_control  (rx_exit_control),
      .m_rtx_valid      (rtx_valid),
      .m_rtx_ready      (rtx_ready),
      .m_rtx_data       (rtx_data),
      .m_tarm_valid     (outbound_tarm_valid),
      .m_tarm_ready     (outbound_tarm_ready),
      .m_tarm_slot      (outbound_tarm_slot),
      .m_tarm_deadline  (outbound_tarm_deadline),
      .s_texp_valid     (timer_exp_valid && timer_exp_owner),
      .s_texp_ready     (outbound_texp_ready),
      .s_texp_slot      (timer_exp_slot),
      .s_texp_time      (timer_exp_time),
      .init_done        (outbound_init_done),
      .busy             (outbound_busy),
      .live_count       (outbound_live_count),
      .ev_ctrl_dropped  (ev_outbound_ctrl_dropped)
  );

  bln_tx_scheduler u_txsched (
      .clk                  (clk),
      .rst                  (rst),
      .cfg_local_id         (cfg_local_id),
      .cfg_incarnation      (cfg_incarnation),
      .cfg_unsched_bytes    (cfg_unsched_bytes),
      .cfg_prio_split       (cfg_prio_split),
      .cfg_cutoff           (cfg_cutoff),
      .cfg_data_gap         (cfg_data_gap),
      .s_creq_valid         (creq_merged_valid),
      .s_creq_ready         (creq_merged_ready),
      .s_creq_data          (creq_merged_data),
      .m_axis_tx_hdr_tdata  (m_axis_tx_hdr_tdata),
      .m_axis_tx_hdr_tuser  (m_axis_tx_hdr_tuser),
      .m_axis_tx_hdr_tvalid (tx_hdr_valid),
      .m_axis_tx_hdr_tready (m_axis_tx_hdr_tready),
      .m_axis_tx_desc_tdata (m_axis_tx_desc_tdata),
      .m_axis_tx_desc_tvalid(tx_desc_valid),
      .m_axis_tx_desc_tready(m_axis_tx_desc_tready),
      .s_note_valid         (note_valid),
      .s_note_ready         (note_ready),
      .s_note_data          (note_data),
      .m_sop_valid          (sop_valid),
      .m_sop_ready          (sop_ready),
      .m_sop_data           (sop_data),
      .s_sres_valid         (sres_valid),
      .s_sres_ready         (sres_ready),
      .s_sres_data          (sres_data),
      .heap_room            (heap_room),
      .tx_left              (tx_left),
      .s_rtx_valid          (rtx_valid),
      .s_rtx_ready          (rtx_ready),
      .s_rtx_data           (rtx_data),
      .init_done            (txsched_init_done),
      .busy                 (txsched_busy),
      .ev_tx_header         (ev_tx_header),
      .ev_retransmitted     (ev_retransmitted)
  );

  // control requests to the transmit arbiter
  bln_stream_merge #(
      .N    (3),
      .WIDTH(`BLN_CREQ_W)
  ) u_creq_merge (
      .clk    (clk),
      .rst    (rst),
      .s_valid(creq_valid),
      .s_ready(creq_ready),
      .s_data (creq_data),
      .m_valid(creq_merged_valid),
      .m_ready(creq_merged_ready),
      .m_data (creq_merged_data)
  );

  // receive descriptors
  bln_stream_merge #(
      .N    (2),
      .WIDTH(`BLN_RXD_W)
  ) u_rxd_merge (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rxd_valid),
      .s_ready(rxd_ready),
      .s_data (rxd_data),
      .m_valid(rx_desc_valid),
      .m_ready(m_axis_rx_desc_tready),
      .m_data (m_axis_rx_desc_tdata)
  );

  // completion records
  bln_stream_merge #(
      .N    (3),
      .WIDTH(`BLN_CPL_W)
  ) u_cpl_merge (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cpl_valid),
      .s_ready(cpl_ready),
      .s_data (cpl_data),
      .m_valid(cpl_merged_valid),
      .m_ready(cpl_merged_ready),
      .m_data (cpl_merged_data)
  );

endmodule
