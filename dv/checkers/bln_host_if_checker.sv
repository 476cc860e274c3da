`include "bln_defs.vh"

module bln_host_if_checker (
    input logic         clk,
    input logic         rst,
    input logic         init_done,
    input logic         cfg_enable,
    input logic         s_axil_awready,
    input logic         s_axil_wready,
    input logic         s_axil_arready,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic [ 31:0] s_axil_rdata,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [ 63:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic         m_axi_wlast,
    input logic [255:0] m_axi_wdata,
    input logic         m_axi_rready,
    input logic         m_axi_bready,
    input logic         m_cmd_valid,
    input logic         m_cmd_ready,
    input logic [255:0] m_cmd_data,
    input logic         s_cpl_valid,
    input logic         s_cpl_ready,
    input logic [255:0] s_cpl_data,
    input logic         irq
);

  wire [12:0] read_end = {1'b0, m_axi_araddr[11:0]} + {m_axi_arlen, 5'd0} + 13'd32;
  wire [12:0] write_end = {1'b0, m_axi_awaddr[11:0]} + {m_axi_awlen, 5'd0} + 13'd32;

  // handshakes held until taken
  a_axil_b_held :
  assert property (@(posedge clk) disable iff (rst)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_axil_r_held :
  assert property (@(posedge clk) disable iff (rst)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));
  a_ar_held :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_araddr, m_axi_arlen}
  ));
  a_aw_held :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen}
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wlast}
  ));
  a_cmd_held :
  assert property (@(posedge clk) disable iff (rst)
      m_cmd_valid && !m_cmd_ready |=> m_cmd_valid && $stable(
      m_cmd_data
  ));
  a_cpl_input_held :
  assert property (@(posedge clk) disable iff (rst)
      s_cpl_valid && !s_cpl_ready |=> s_cpl_valid && $stable(
      s_cpl_data
  ));

  // burst shape
  a_read_burst :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid |-> m_axi_arlen < 8 && m_axi_araddr[4:0] == 5'd0 && read_end <= 13'd4096);
  a_write_burst :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid |-> m_axi_awlen < 8 && m_axi_awaddr[4:0] == 5'd0 && write_end <= 13'd4096);

  // nothing moves in reset or before init
  a_quiet_in_reset :
  assert property (@(posedge clk)
      rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !m_axi_rready && !m_axi_bready &&
              !s_cpl_ready && !s_axil_bvalid && !s_axil_rvalid && !m_axi_arvalid && !m_axi_awvalid &&
              !m_axi_wvalid && !irq);
  a_no_fetch_before_init :
  assert property (@(posedge clk) disable iff (rst) $rose(
      m_axi_arvalid
  ) |-> $past(
      init_done && cfg_enable
  ));
  a_no_completion_before_init :
  assert property (@(posedge clk) disable iff (rst) s_cpl_ready |-> init_done);

endmodule

module bln_host_cmd_fetch_checker #(
    parameter CREDIT_W = 8,
    parameter BUFFER_DEPTH = 128,
    parameter PTR_W = 17
) (
    input logic                clk,
    input logic                rst,
    input logic [CREDIT_W-1:0] credit_reg,
    input logic [CREDIT_W-1:0] stored_reg,
    input logic [         2:0] out_count,
    input logic                read_pending_reg,
    input logic                beat_good,
    input logic                beat_fail,
    input logic                buffer_read,
    input logic                issue,
    input logic                halted,
    input logic                stop_reg,
    input logic                cmd_read_err,
    input logic [CREDIT_W-1:0] outstanding_reg,
    input logic [CREDIT_W-1:0] discard_reg,
    input logic [   PTR_W-1:0] fetch_ptr_reg,
    input logic [   PTR_W-1:0] take_ptr_reg
);

  wire [PTR_W-1:0] fetched_ahead = fetch_ptr_reg - take_ptr_reg;
  wire [PTR_W-1:0] beats_to_take = {{(PTR_W - CREDIT_W) {1'b0}}, outstanding_reg - discard_reg};

  a_credit_bound :
  assert property (@(posedge clk) disable iff (rst) credit_reg <= BUFFER_DEPTH);
  a_stored_within_credit :
  assert property (@(posedge clk) disable iff (rst) stored_reg + credit_reg <= BUFFER_DEPTH);
  a_out_room :
  assert property (@(posedge clk) disable iff (rst) out_count + read_pending_reg <= 4);
  a_port_once :
  assert property (@(posedge clk) disable iff (rst) !(beat_good && buffer_read));

  // every buffer place is free, in flight or stored
  a_places_counted :
  assert property (@(posedge clk) disable iff (rst)
      outstanding_reg + credit_reg + stored_reg == BUFFER_DEPTH);

  // after a failed read
  a_discard_in_flight :
  assert property (@(posedge clk) disable iff (rst) discard_reg <= outstanding_reg);
  a_taken_in_order :
  assert property (@(posedge clk) disable iff (rst) fetched_ahead == beats_to_take);
  a_rewind_to_failed :
  assert property (@(posedge clk) disable iff (rst)
      beat_fail |=> stop_reg && fetch_ptr_reg == $past(
      take_ptr_reg
  ));
  a_no_read_while_halted :
  assert property (@(posedge clk) disable iff (rst) halted |-> !issue);
  a_release_after_error_shown :
  assert property (@(posedge clk) disable iff (rst) $fell(stop_reg) |-> $past(cmd_read_err));

endmodule

module bln_host_cpl_write_checker #(
    parameter COUNT_W = 5
) (
    input logic               clk,
    input logic               rst,
    input logic [COUNT_W-1:0] unassigned_reg,
    input logic [COUNT_W-1:0] data_count
);

  a_unassigned_held :
  assert property (@(posedge clk) disable iff (rst) unassigned_reg <= data_count);

endmodule

bind bln_host_if bln_host_if_checker u_host_if_checker (
    .clk           (clk),
    .rst           (rst),
    .init_done     (init_done),
    .cfg_enable    (cfg_enable),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_rready  (m_axi_rready),
    .m_axi_bready  (m_axi_bready),
    .m_cmd_valid   (m_cmd_valid),
    .m_cmd_ready   (m_cmd_ready),
    .m_cmd_data    (m_cmd_data),
    .s_cpl_valid   (s_cpl_valid),
    .s_cpl_ready   (s_cpl_ready),
    .s_cpl_data    (s_cpl_data),
    .irq           (irq)
);

bind bln_host_cmd_fetch bln_host_cmd_fetch_checker #(
    .CREDIT_W    (CREDIT_W),
    .BUFFER_DEPTH(BUFFER_DEPTH),
    .PTR_W       (PTR_W)
) u_cmd_fetch_checker (
    .clk             (clk),
    .rst             (rst),
    .credit_reg      (credit_reg),
    .stored_reg      (stored_reg),
    .out_count       (out_count),
    .read_pending_reg(read_pending_reg),
    .beat_good       (beat_good),
    .beat_fail       (beat_fail),
    .buffer_read     (buffer_read),
    .issue           (issue),
    .halted          (halted),
    .stop_reg        (stop_reg),
    .cmd_read_err    (cmd_read_err),
    .outstanding_reg (outstanding_reg),
    .discard_reg     (discard_reg),
    .fetch_ptr_reg   (fetch_ptr_reg),
    .take_ptr_reg    (take_ptr_reg)
);

bind bln_host_cpl_write bln_host_cpl_write_checker #(
    .COUNT_W(DATA_COUNT_W)
) u_cpl_write_checker (
    .clk           (clk),
    .rst           (rst),
    .unassigned_reg(unassigned_reg),
    .data_count    (data_count)
);

module bln_host_cmd_fetch_cover (
    input logic                   clk,
    input logic                   rst,
    input logic [`BLN_ADDR_W-1:0] cmd_base,
    input logic [            4:0] cmd_size,
    input logic [           16:0] cmd_prod,
    input logic                   m_axi_arvalid,
    input logic                   m_axi_arready,
    input logic [`BLN_ADDR_W-1:0] m_axi_araddr,
    input logic [            7:0] m_axi_arlen,
    input logic                   m_axi_rvalid,
    input logic                   m_axi_rready,
    input logic [            1:0] m_axi_rresp,
    input logic                   ev_cmd_consumed
);

  // CMD_SIZE is 0 after reset and 4 to 16 once software sets the ring up
  wire set_up = cmd_size >= 5'd4;
  wire [16:0] entries = 17'd1 << cmd_size;
  wire [`BLN_ADDR_W-1:0] ring_end = cmd_base + ({{(`BLN_ADDR_W - 17) {1'b0}}, entries} << 5);
  wire [`BLN_ADDR_W-1:0] burst_end = m_axi_araddr + ({{(`BLN_ADDR_W - 8) {1'b0}}, m_axi_arlen} + 1) * 32;
  wire read = m_axi_arvalid && m_axi_arready;

  // entries taken, as CMD_CONS counts them
  logic [16:0] consumed_reg;
  logic end_read_reg;
  always_ff @(posedge clk) begin
    if (rst) begin
      consumed_reg <= '0;
      end_read_reg <= 1'b0;
    end else begin
      if (ev_cmd_consumed) consumed_reg <= consumed_reg + 1'b1;
      if (read) end_read_reg <= (burst_end == ring_end);
    end
  end

  // the read after the one that ended at the last entry starts at the base
  c_ring_cmd_wrap :
  cover property (@(posedge clk) disable iff (rst) set_up && read && end_read_reg && m_axi_araddr == cmd_base);
  c_ring_cmd_empty :
  cover property (@(posedge clk) disable iff (rst) ev_cmd_consumed && consumed_reg + 1'b1 == cmd_prod);
  c_ring_cmd_full :
  cover property (@(posedge clk) disable iff (rst) set_up && cmd_prod - consumed_reg == entries);
  c_ring_cmd_read_error :
  cover property (@(posedge clk) disable iff (rst) m_axi_rvalid && m_axi_rready && m_axi_rresp != 2'b00);

endmodule

bind bln_host_cmd_fetch bln_host_cmd_fetch_cover u_cmd_fetch_cover (
    .clk            (clk),
    .rst            (rst),
    .cmd_base       (cmd_base),
    .cmd_size       (cmd_size),
    .cmd_prod       (cmd_prod),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready),
    .m_axi_rresp    (m_axi_rresp),
    .ev_cmd_consumed(ev_cmd_consumed)
);

module bln_host_cpl_write_cover (
    input logic                  clk,
    input logic                  rst,
    input logic [           4:0] cpl_size,
    input logic [          16:0] cpl_cons,
    input logic                  s_cpl_valid,
    input logic                  s_cpl_ready,
    input logic [`BLN_CPL_W-1:0] s_cpl_data,
    input logic                  s_bad_valid,
    input logic                  s_bad_ready,
    input logic [`BLN_CPL_W-1:0] s_bad_data,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [`BLN_CPL_W-1:0] m_axi_wdata,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [           1:0] m_axi_bresp
);

  // as for the command ring
  wire set_up = cpl_size >= 5'd4;
  wire [16:0] entries = 17'd1 << cpl_size;
  wire beat = m_axi_wvalid && m_axi_wready;

  // entries written, one beat each
  logic [16:0] written_reg;
  logic [16:0] cons_reg;
  always_ff @(posedge clk) begin
    if (rst) begin
      written_reg <= '0;
      cons_reg    <= '0;
    end else begin
      if (beat) written_reg <= written_reg + 1'b1;
      cons_reg <= cpl_cons;
    end
  end

  // completion ring
  c_ring_cpl_wrap :
  cover property (@(posedge clk) disable iff (rst) beat && !m_axi_wdata[`BLN_CPL_PHASE]);
  c_ring_cpl_empty :
  cover property (@(posedge clk) disable iff (rst) cpl_cons != cons_reg && cpl_cons == written_reg);
  c_ring_cpl_full :
  cover property (@(posedge clk) disable iff (rst) set_up && written_reg - cpl_cons == entries);
  c_ring_cpl_write_error :
  cover property (@(posedge clk) disable iff (rst) m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00);

  // rx completion status and refused commands
  // the outbound table's cover counts the other tx statuses where they are made, so that the sender
  // testbench counts them as well
  wire engine = s_cpl_valid && s_cpl_ready;
  wire rx = engine && s_cpl_data[`BLN_CPL_KIND] == `BLN_CPL_KIND_RX;
  wire [7:0] status = s_cpl_data[`BLN_CPL_STATUS];

  c_cpl_rx_ok :
  cover property (@(posedge clk) disable iff (rst) rx && status == {4'd0, `BLN_ST_OK});
  c_cpl_rx_timeout :
  cover property (@(posedge clk) disable iff (rst) rx && status == {4'd0, `BLN_ST_TIMEOUT});
  c_cpl_rx_peer_aborted :
  cover property (@(posedge clk) disable iff (rst) rx && status == {4'd0, `BLN_ST_PEER_ABORTED});
  c_cpl_tx_bad_command :
  cover property (@(posedge clk) disable iff (rst)
      s_bad_valid && s_bad_ready && s_bad_data[`BLN_CPL_KIND] == `BLN_CPL_KIND_TX &&
      s_bad_data[`BLN_CPL_STATUS] == {4'd0, `BLN_ST_BAD_COMMAND});

endmodule

bind bln_host_cpl_write bln_host_cpl_write_cover u_cpl_write_cover (
    .clk         (clk),
    .rst         (rst),
    .cpl_size    (cpl_size),
    .cpl_cons    (cpl_cons),
    .s_cpl_valid (s_cpl_valid),
    .s_cpl_ready (s_cpl_ready),
    .s_cpl_data  (s_cpl_data),
    .s_bad_valid (s_bad_valid),
    .s_bad_ready (s_bad_ready),
    .s_bad_data  (s_bad_data),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_wdata (m_axi_wdata),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bresp (m_axi_bresp)
);
