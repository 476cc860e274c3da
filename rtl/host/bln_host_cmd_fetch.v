`include "bln_defs.vh"

module bln_host_cmd_fetch #(
    parameter BUFFER_DEPTH = 128
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   fetch_enable,
    input  wire [`BLN_ADDR_W-1:0] cmd_base,
    input  wire [            4:0] cmd_size,
    input  wire [           16:0] cmd_prod,
    input  wire                   cmd_read_err,
    output wire [            3:0] m_axi_arid,
    output wire [`BLN_ADDR_W-1:0] m_axi_araddr,
    output wire [            7:0] m_axi_arlen,
    output wire [            2:0] m_axi_arsize,
    output wire [            1:0] m_axi_arburst,
    output wire                   m_axi_arlock,
    output wire [            3:0] m_axi_arcache,
    output wire [            2:0] m_axi_arprot,
    output wire                   m_axi_arvalid,
    input  wire                   m_axi_arready,
    input  wire [ `BLN_CMD_W-1:0] m_axi_rdata,
    input  wire [            1:0] m_axi_rresp,
    input  wire                   m_axi_rvalid,
    output wire                   m_axi_rready,
    output wire                   m_cmd_valid,
    input  wire                   m_cmd_ready,
    output wire [ `BLN_CMD_W-1:0] m_cmd_data,
    output wire                   m_bad_valid,
    input  wire                   m_bad_ready,
    output wire [ `BLN_CPL_W-1:0] m_bad_data,
    output wire                   ev_cmd_consumed,
    output wire                   ev_read_error,
    output wire                   ev_bad_command,
    output wire                   busy
);

  localparam PTR_W = 17;
  localparam INDEX_W = $clog2(BUFFER_DEPTH);
  localparam CREDIT_W = INDEX_W + 1;
  localparam [CREDIT_W-1:0] CREDIT_FULL = BUFFER_DEPTH;
  localparam OUT_DEPTH = 4;
  localparam [3:0] OUT_LIMIT = OUT_DEPTH;
  localparam OUT_W = `BLN_CMD_W + 1;
  localparam LOW_W = 21;
  localparam ENTRY_SHIFT = 5;
  localparam [3:0] BURST_MAX = 4'd8;
  localparam [7:0] PAGE_ENTRIES = 8'd128;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [31:0] MSG_LEN_MAX = `BLN_MAX_MSG_BYTES;

  // every read uses id 0 so that data returns in ring order
  assign m_axi_arid    = 4'd0;
  assign m_axi_arsize  = 3'd5;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b010;

  function [3:0] at_most_eight;
    input [PTR_W-1:0] value;
    begin
      at_most_eight = (value >= {{(PTR_W - 4) {1'b0}}, BURST_MAX}) ? BURST_MAX : value[3:0];
    end
  endfunction

  reg [PTR_W-1:0] fetch_ptr_reg;
  reg [CREDIT_W-1:0] credit_reg;
  reg ar_valid_reg;
  reg [`BLN_ADDR_W-1:0] ar_addr_reg;
  reg [7:0] ar_len_reg;

  reg plan_valid_reg;
  reg [3:0] plan_count_reg;
  reg [LOW_W-1:0] plan_low_reg;
  reg plan_carry_reg;

  // read responses
  // beats that follow a failed one belong to entries that will be read again, so they are dropped
  reg [PTR_W-1:0] take_ptr_reg;
  reg [CREDIT_W-1:0] outstanding_reg;
  reg [CREDIT_W-1:0] discard_reg;
  reg stop_reg;

  wire beat = m_axi_rvalid && m_axi_rready;
  wire discarding = (discard_reg != {CREDIT_W{1'b0}});
  wire beat_good = beat && !discarding && (m_axi_rresp == RESP_OKAY);
  wire beat_fail = beat && !discarding && (m_axi_rresp != RESP_OKAY);
  wire beat_discard = beat && discarding;
  wire beat_dropped = beat_fail || beat_discard;
  wire halted = stop_reg || cmd_read_err;

  // burst plan
  wire [PTR_W-1:0] ring_entries = {{(PTR_W - 1) {1'b0}}, 1'b1} << cmd_size;
  wire [PTR_W-1:0] ring_mask = ring_entries - 1'b1;
  wire [PTR_W-1:0] ring_index = fetch_ptr_reg & ring_mask;
  wire [PTR_W-1:0] posted = cmd_prod - fetch_ptr_reg;
  wire posted_sane = (posted <= ring_entries);
  wire [PTR_W-1:0] to_ring_end = ring_entries - ring_index;
  wire [     LOW_W:0] low_sum = {1'b0, cmd_base[LOW_W-1:0]} + {{(LOW_W + 1 - PTR_W - ENTRY_SHIFT + 1) {1'b0}}, ring_index[PTR_W-2:0], {ENTRY_SHIFT{1'b0}}};
  wire [3:0] posted_count = posted_sane ? at_most_eight(posted) : 4'd0;
  wire [3:0] ring_count = at_most_eight(to_ring_end);
  wire work = fetch_enable && (cmd_prod != fetch_ptr_reg);
  wire plan_start = work && !plan_valid_reg && !ar_valid_reg && !halted;

  always @(posedge clk) begin
    if (rst) plan_valid_reg <= 1'b0;
    else plan_valid_reg <= plan_start;
  end

  always @(posedge clk) begin
    if (plan_start) begin
      plan_count_reg <= (posted_count < ring_count) ? posted_count : ring_count;
      plan_low_reg   <= low_sum[LOW_W-1:0];
      plan_carry_reg <= low_sum[LOW_W];
    end
  end

  // burst issue
  wire [7:0] to_page_end = PAGE_ENTRIES - {1'b0, plan_low_reg[11:ENTRY_SHIFT]};
  wire [3:0] page_count = (to_page_end >= {4'd0, BURST_MAX}) ? BURST_MAX : to_page_end[3:0];
  wire [3:0] burst = (plan_count_reg < page_count) ? plan_count_reg : page_count;
  wire [`BLN_ADDR_W-LOW_W-1:0] base_high = cmd_base[`BLN_ADDR_W-1:LOW_W];
  wire issue = plan_valid_reg && fetch_enable && !halted && (burst != 4'd0) &&
               (credit_reg >= {{(CREDIT_W - 4) {1'b0}}, burst});

  always @(posedge clk) begin
    if (rst) begin
      ar_valid_reg  <= 1'b0;
      fetch_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      if (issue) begin
        ar_valid_reg  <= 1'b1;
        fetch_ptr_reg <= fetch_ptr_reg + {{(PTR_W - 4) {1'b0}}, burst};
      end else if (m_axi_arready) begin
        ar_valid_reg <= 1'b0;
      end

      // a failed entry is read again once the error is cleared
      if (beat_fail) fetch_ptr_reg <= take_ptr_reg;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      ar_addr_reg <= {plan_carry_reg ? base_high + 1'b1 : base_high, plan_low_reg};
      ar_len_reg  <= {4'd0, burst - 4'd1};
    end
  end

  assign m_axi_arvalid = ar_valid_reg && !rst;
  assign m_axi_araddr  = ar_addr_reg;
  assign m_axi_arlen   = ar_len_reg;

  // command buffer
  // rready stays high because each beat had its entry reserved when the burst was issued
  reg [INDEX_W-1:0] write_index_reg;
  reg [INDEX_W-1:0] read_index_reg;
  reg [CREDIT_W-1:0] stored_reg;
  reg read_pending_reg;

  wire [2:0] out_count;
  wire out_has_room = ({1'b0, out_count} + {3'd0, read_pending_reg}) < OUT_LIMIT;
  wire buffer_read = !beat_good && (stored_reg != {CREDIT_W{1'b0}}) && out_has_room;
  wire [`BLN_CMD_W-1:0] buffer_rdata;

  reg r_ready_reg;

  always @(posedge clk) begin
    if (rst) r_ready_reg <= 1'b0;
    else r_ready_reg <= 1'b1;
  end

  assign m_axi_rready = r_ready_reg && !rst;

  bln_ram_sp #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(`BLN_CMD_W)
  ) u_buffer (
      .clk  (clk),
      .en   (beat_good || buffer_read),
      .we   (beat_good),
      .addr (beat_good ? write_index_reg : read_index_reg),
      .wdata(m_axi_rdata),
      .rdata(buffer_rdata)
  );

  wire [CREDIT_W-1:0] credit_taken = issue ? {{(CREDIT_W - 4) {1'b0}}, burst} : {CREDIT_W{1'b0}};
  wire [CREDIT_W-1:0] credit_back = {{(CREDIT_W - 1) {1'b0}}, buffer_read} +
                                    {{(CREDIT_W - 1) {1'b0}}, beat_dropped};

  always @(posedge clk) begin
    if (rst) begin
      write_index_reg  <= {INDEX_W{1'b0}};
      read_index_reg   <= {INDEX_W{1'b0}};
      stored_reg       <= {CREDIT_W{1'b0}};
      credit_reg       <= CREDIT_FULL;
      read_pending_reg <= 1'b0;
    end else begin
      if (beat_good) write_index_reg <= write_index_reg + 1'b1;
      if (buffer_read) read_index_reg <= read_index_reg + 1'b1;
      if (beat_good != buffer_read) stored_reg <= beat_good ? stored_reg + 1'b1 : stored_reg - 1'b1;
      if (issue || buffer_read || beat_dropped)
        credit_reg <= credit_reg - credit_taken + credit_back;
      read_pending_reg <= buffer_read;
    end
  end

  // entries taken, beats in flight and the stop after a failed read
  // the stop holds fetching until the register file shows ERROR.CMD_READ_ERR, which lags by two cycles
  wire [CREDIT_W-1:0] outstanding_next = outstanding_reg + credit_taken - {{(CREDIT_W - 1) {1'b0}}, beat};

  always @(posedge clk) begin
    if (rst) begin
      take_ptr_reg    <= {PTR_W{1'b0}};
      outstanding_reg <= {CREDIT_W{1'b0}};
      discard_reg     <= {CREDIT_W{1'b0}};
      stop_reg        <= 1'b0;
    end else begin
      if (beat_good) take_ptr_reg <= take_ptr_reg + 1'b1;
      if (issue || beat) outstanding_reg <= outstanding_next;
      if (beat_fail) discard_reg <= outstanding_next;
      else if (beat_discard) discard_reg <= discard_reg - 1'b1;
      if (beat_fail) stop_reg <= 1'b1;
      else if (cmd_read_err) stop_reg <= 1'b0;
    end
  end

  // check each command on its way out
  wire [31:0] entry_length = buffer_rdata[`BLN_CMD_LENGTH];
  wire [15:0] entry_dst = buffer_rdata[`BLN_CMD_DST_ID];
  wire entry_bad = (entry_length == 32'd0) || (entry_length > MSG_LEN_MAX) || (entry_dst >= `BLN_N_EP);

  wire out_valid;
  wire out_ready;
  wire [OUT_W-1:0] out_data;

  // reads are issued only with room counted, so the buffer's ready is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  bln_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(read_pending_reg),
      .s_ready(),
      .s_data ({entry_bad, buffer_rdata}),
      .m_valid(out_valid),
      .m_ready(out_ready),
      .m_data (out_data),
      .count  (out_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire out_bad = out_data[OUT_W-1];
  wire [`BLN_CMD_W-1:0] out_entry = out_data[`BLN_CMD_W-1:0];

  assign m_cmd_valid = out_valid && !out_bad;
  assign m_cmd_data  = out_entry;
  assign m_bad_valid = out_valid && out_bad;
  assign out_ready   = out_bad ? m_bad_ready : m_cmd_ready;

  reg [`BLN_CPL_W-1:0] bad_record;

  always @(*) begin
    bad_record                   = {`BLN_CPL_W{1'b0}};
    bad_record[`BLN_CPL_COOKIE]  = out_entry[`BLN_CMD_COOKIE];
    bad_record[`BLN_CPL_PEER_ID] = out_entry[`BLN_CMD_DST_ID];
    bad_record[`BLN_CPL_MSG_LEN] = out_entry[`BLN_CMD_LENGTH];
    bad_record[`BLN_CPL_KIND]    = `BLN_CPL_KIND_TX;
    bad_record[`BLN_CPL_STATUS]  = {4'd0, `BLN_ST_BAD_COMMAND};
  end

  assign m_bad_data = bad_record;

  assign ev_cmd_consumed = beat_good;
  assign ev_read_error = beat_fail;
  assign ev_bad_command = m_bad_valid && m_bad_ready;

  assign busy = ar_valid_reg || plan_valid_reg || work || (credit_reg != CREDIT_FULL) || out_valid ||
                read_pending_reg;

endmodule
