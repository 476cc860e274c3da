`include "bln_defs.vh"

module bln_host_cpl_write #(
    parameter DATA_DEPTH  = 16,
    parameter BURST_DEPTH = 32
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   accept_enable,
    input  wire [`BLN_ADDR_W-1:0] cpl_base,
    input  wire [            4:0] cpl_size,
    input  wire [           16:0] cpl_cons,
    input  wire                   s_cpl_valid,
    output wire                   s_cpl_ready,
    input  wire [ `BLN_CPL_W-1:0] s_cpl_data,
    input  wire                   s_bad_valid,
    output wire                   s_bad_ready,
    input  wire [ `BLN_CPL_W-1:0] s_bad_data,
    output wire [            3:0] m_axi_awid,
    output wire [`BLN_ADDR_W-1:0] m_axi_awaddr,
    output wire [            7:0] m_axi_awlen,
    output wire [            2:0] m_axi_awsize,
    output wire [            1:0] m_axi_awburst,
    output wire                   m_axi_awlock,
    output wire [            3:0] m_axi_awcache,
    output wire [            2:0] m_axi_awprot,
    output wire                   m_axi_awvalid,
    input  wire                   m_axi_awready,
    output wire [ `BLN_CPL_W-1:0] m_axi_wdata,
    output wire [           31:0] m_axi_wstrb,
    output wire                   m_axi_wlast,
    output wire                   m_axi_wvalid,
    input  wire                   m_axi_wready,
    input  wire [            1:0] m_axi_bresp,
    input  wire                   m_axi_bvalid,
    output wire                   m_axi_bready,
    output wire [            3:0] ev_cpl_written,
    output wire                   ev_write_error,
    output wire                   ev_rx_delivered,
    output wire                   ev_tx_completed,
    output wire                   busy
);

  localparam PTR_W = 17;
  localparam LOW_W = 21;
  localparam ENTRY_SHIFT = 5;
  localparam DATA_COUNT_W = $clog2(DATA_DEPTH + 1);
  localparam BURST_COUNT_W = $clog2(BURST_DEPTH + 1);
  localparam [3:0] BURST_MAX = 4'd8;
  localparam [7:0] PAGE_ENTRIES = 8'd128;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam W_QUEUE_DEPTH = 4;

  // fixed write attributes
  assign m_axi_awid    = 4'd0;
  assign m_axi_awsize  = 3'd5;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b010;
  assign m_axi_wstrb   = {32{1'b1}};

  function [3:0] at_most_eight;
    input [PTR_W-1:0] value;
    begin
      at_most_eight = (value >= {{(PTR_W - 4) {1'b0}}, BURST_MAX}) ? BURST_MAX : value[3:0];
    end
  endfunction

  // merge of engine completions and refused commands
  wire                  merged_valid;
  wire                  merged_ready;
  wire [`BLN_CPL_W-1:0] merged_data;
  wire [           1:0] merge_ready;

  bln_stream_merge #(
      .N    (2),
      .WIDTH(`BLN_CPL_W)
  ) u_merge (
      .clk    (clk),
      .rst    (rst),
      .s_valid({s_bad_valid && accept_enable, s_cpl_valid && accept_enable}),
      .s_ready(merge_ready),
      .s_data ({s_bad_data, s_cpl_data}),
      .m_valid(merged_valid),
      .m_ready(merged_ready),
      .m_data (merged_data)
  );

  assign s_cpl_ready = merge_ready[0];
  assign s_bad_ready = merge_ready[1];

  // ring room, written or not
  reg [PTR_W-1:0] taken_ptr_reg;
  reg [PTR_W-1:0] used_reg;
  reg took_last_reg;

  wire [PTR_W-1:0] ring_entries = {{(PTR_W - 1) {1'b0}}, 1'b1} << cpl_size;
  wire ring_full = (used_reg >= ring_entries) || (took_last_reg && (used_reg == ring_entries - 1'b1));
  wire data_ready;
  wire take = merged_valid && merged_ready;

  assign merged_ready = data_ready && !ring_full && accept_enable;

  always @(posedge clk) begin
    if (rst) begin
      taken_ptr_reg <= {PTR_W{1'b0}};
      used_reg      <= {PTR_W{1'b0}};
      took_last_reg <= 1'b0;
    end else begin
      if (take) taken_ptr_reg <= taken_ptr_reg + 1'b1;
      used_reg      <= taken_ptr_reg - cpl_cons;
      took_last_reg <= take;
    end
  end

  reg [`BLN_CPL_W-1:0] entry;

  always @(*) begin
    entry                 = merged_data;
    entry[`BLN_CPL_PHASE] = !(|(taken_ptr_reg & ring_entries));
  end

  assign ev_rx_delivered = take && (merged_data[`BLN_CPL_KIND] == `BLN_CPL_KIND_RX) &&
                           (merged_data[`BLN_CPL_STATUS] == {4'd0, `BLN_ST_OK});
  assign ev_tx_completed = take && (merged_data[`BLN_CPL_KIND] == `BLN_CPL_KIND_TX);

  // entries waiting for the write channel
  wire                    data_valid;
  wire                    data_pop;
  wire [  `BLN_CPL_W-1:0] data_head;
  wire [DATA_COUNT_W-1:0] data_count;

  bln_fifo #(
      .WIDTH(`BLN_CPL_W),
      .DEPTH(DATA_DEPTH)
  ) u_data (
      .clk    (clk),
      .rst    (rst),
      .s_valid(take),
      .s_ready(data_ready),
      .s_data (entry),
      .m_valid(data_valid),
      .m_ready(data_pop),
      .m_data (data_head),
      .count  (data_count)
  );

  // burst plan
  reg [PTR_W-1:0] write_ptr_reg;
  reg [DATA_COUNT_W-1:0] unassigned_reg;
  reg plan_valid_reg;
  reg [3:0] plan_count_reg;
  reg [LOW_W-1:0] plan_low_reg;
  reg plan_carry_reg;
  reg aw_valid_reg;
  reg [`BLN_ADDR_W-1:0] aw_addr_reg;
  reg [7:0] aw_len_reg;

  wire w_queue_ready;
  wire b_queue_ready;
  wire [PTR_W-1:0] ring_mask = ring_entries - 1'b1;
  wire [PTR_W-1:0] ring_index = write_ptr_reg & ring_mask;
  wire [PTR_W-1:0] to_ring_end = ring_entries - ring_index;
  wire [      LOW_W:0] low_sum = {1'b0, cpl_base[LOW_W-1:0]} + {1'b0, ring_index[PTR_W-2:0], {ENTRY_SHIFT{1'b0}}};
  wire                 plan_start = (unassigned_reg != {DATA_COUNT_W{1'b0}}) && !plan_valid_reg &&
                                    !aw_valid_reg && w_queue_ready && b_queue_ready;

  always @(posedge clk) begin
    if (rst) plan_valid_reg <= 1'b0;
    else plan_valid_reg <= plan_start;
  end

  always @(posedge clk) begin
    if (plan_start) begin
      plan_count_reg <= at_most_eight(to_ring_end);
      plan_low_reg   <= low_sum[LOW_W-1:0];
      plan_carry_reg <= low_sum[LOW_W];
    end
  end

  // burst issue
  wire [7:0] to_page_end = PAGE_ENTRIES - {1'b0, plan_low_reg[11:ENTRY_SHIFT]};
  wire [3:0] page_count = (to_page_end >= {4'd0, BURST_MAX}) ? BURST_MAX : to_page_end[3:0];
  wire [3:0] waiting_count = (unassigned_reg >= {{(DATA_COUNT_W - 4) {1'b0}}, BURST_MAX}) ? BURST_MAX : unassigned_reg[3:0];
  wire [3:0] limit_count = (plan_count_reg < page_count) ? plan_count_reg : page_count;
  wire [3:0] burst = (waiting_count < limit_count) ? waiting_count : limit_count;
  wire issue = plan_valid_reg && (burst != 4'd0);
  wire [`BLN_ADDR_W-LOW_W-1:0] base_high = cpl_base[`BLN_ADDR_W-1:LOW_W];

  always @(posedge clk) begin
    if (rst) begin
      write_ptr_reg  <= {PTR_W{1'b0}};
      unassigned_reg <= {DATA_COUNT_W{1'b0}};
      aw_valid_reg   <= 1'b0;
    end else begin
      if (issue) write_ptr_reg <= write_ptr_reg + {{(PTR_W - 4) {1'b0}}, burst};
      if (take || issue)
        unassigned_reg <= unassigned_reg + {{(DATA_COUNT_W - 1) {1'b0}}, take} -
                          (issue ? {{(DATA_COUNT_W - 4) {1'b0}}, burst} : {DATA_COUNT_W{1'b0}});
      if (issue) aw_valid_reg <= 1'b1;
      else if (m_axi_awready) aw_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      aw_addr_reg <= {plan_carry_reg ? base_high + 1'b1 : base_high, plan_low_reg};
      aw_len_reg  <= {4'd0, burst - 4'd1};
    end
  end

  assign m_axi_awvalid = aw_valid_reg && !rst;
  assign m_axi_awaddr  = aw_addr_reg;
  assign m_axi_awlen   = aw_len_reg;

  // write beats follow the bursts in issue order
  wire       w_burst_valid;
  wire [3:0] w_burst;
  reg  [3:0] w_beat_reg;
  wire       w_last = (w_beat_reg == w_burst - 4'd1);
  wire       w_out_ready;
  wire       w_out_valid;
  wire       w_beat_valid = w_burst_valid && data_valid;
  wire       w_take = w_beat_valid && w_out_ready;

  // the burst queue for beats needs no count
  /* verilator lint_off PINCONNECTEMPTY */
  bln_fifo #(
      .WIDTH(4),
      .DEPTH(W_QUEUE_DEPTH)
  ) u_w_bursts (
      .clk    (clk),
      .rst    (rst),
      .s_valid(issue),
      .s_ready(w_queue_ready),
      .s_data (burst),
      .m_valid(w_burst_valid),
      .m_ready(w_take && w_last),
      .m_data (w_burst),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin
    if (rst) w_beat_reg <= 4'd0;
    else if (w_take) w_beat_reg <= w_last ? 4'd0 : w_beat_reg + 4'd1;
  end

  assign data_pop = w_take;
  assign m_axi_wvalid = w_out_valid && !rst;

  // The beat leaves through a skid buffer, because the FIFO read mux and the beat compare
  // may not drive the AXI outputs directly. wlast goes through a second one in lockstep whose data
  // is reset, so that the port is known from the first cycle after reset.
  bln_skid_buffer #(
      .WIDTH(`BLN_CPL_W)
  ) u_w_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(w_beat_valid),
      .s_ready(w_out_ready),
      .s_data (data_head),
      .m_valid(w_out_valid),
      .m_ready(m_axi_wready),
      .m_data (m_axi_wdata)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  bln_skid_buffer #(
      .WIDTH     (1),
      .RESET_DATA(1)
  ) u_w_last (
      .clk    (clk),
      .rst    (rst),
      .s_valid(w_beat_valid),
      .s_ready(),
      .s_data (w_last),
      .m_valid(),
      .m_ready(m_axi_wready),
      .m_data (m_axi_wlast)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // responses retire bursts in order
  wire                     b_burst_valid;
  wire [              3:0] b_burst;
  wire [BURST_COUNT_W-1:0] b_count;
  wire                     b_take = m_axi_bvalid && m_axi_bready;

  bln_fifo #(
      .WIDTH(4),
      .DEPTH(BURST_DEPTH)
  ) u_b_bursts (
      .clk    (clk),
      .rst    (rst),
      .s_valid(issue),
      .s_ready(b_queue_ready),
      .s_data (burst),
      .m_valid(b_burst_valid),
      .m_ready(b_take),
      .m_data (b_burst),
      .count  (b_count)
  );

  reg b_ready_reg;

  always @(posedge clk) begin
    if (rst) b_ready_reg <= 1'b0;
    else b_ready_reg <= 1'b1;
  end

  assign m_axi_bready = b_ready_reg && !rst;
  assign ev_cpl_written = (b_take && b_burst_valid) ? b_burst : 4'd0;
  assign ev_write_error = b_take && (m_axi_bresp != RESP_OKAY);

  assign busy = merged_valid || (data_count != {DATA_COUNT_W{1'b0}}) || (b_count != {BURST_COUNT_W{1'b0}}) || plan_valid_reg ||
                aw_valid_reg;

endmodule
